// ============================================================================
// pag_binds.sv : checker modules bound into the design
// ============================================================================

// The netlist keeps no unit modules to bind into.
`ifndef PAG_NETLIST

bind pag_ingest pag_ingest_assert u_assert (.*);
bind pag_blockscan pag_blockscan_assert u_assert (.*);
bind pag_seq pag_seq_assert u_assert (.*);
bind pag_refstore pag_refstore_assert u_assert (.*);
bind pag_mode pag_mode_assert #(.LATENT(LATENT)) u_assert (.*);
bind pag_bcode pag_bcode_assert u_assert (.*);
bind pag_link pag_link_assert u_assert (.*);
bind pag_wstore pag_wstore_assert #(
    .LATENT  (LATENT),
    .RAD_HARD(RAD_HARD)
) u_assert (.*);
bind pag_mon pag_mon_assert u_assert (.*);
bind pag_enc pag_enc_assert u_assert (.*);
bind pag_dec pag_dec_assert u_assert (.*);

// Bound with the register's own parameters, since the checker reads the
// copies by upward name. It triples the simulation time, so only the tests
// that define PAG_VOTER_CHECKERS carry it.
`ifdef PAG_VOTER_CHECKERS
bind pag_tmr_reg pag_tmr_assert #(
    .WIDTH   (WIDTH),
    .RAD_HARD(RAD_HARD)
) u_assert (.*);

bind pag_tmr_loop pag_tmr_loop_assert #(
    .WIDTH   (WIDTH),
    .RAD_HARD(RAD_HARD)
) u_assert (.*);
`endif

`endif
