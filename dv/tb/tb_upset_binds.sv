// ============================================================================
// tb_upset_binds.sv : upset injectors bound into the design
// ============================================================================

// The injectors roughly double the size of the compiled testbench, so only the
// upset tests build them in.
`ifdef PAG_UPSET_INJECTORS
`ifndef PAG_NETLIST

bind pag_tmr_reg tb_upset_tmr #(
    .WIDTH   (WIDTH),
    .RAD_HARD(RAD_HARD)
) u_upset ();

bind pag_tmr_loop tb_upset_tmr_loop #(
    .WIDTH   (WIDTH),
    .RAD_HARD(RAD_HARD)
) u_upset ();

bind pag_rst_sync tb_upset_rst_sync #(
    .STAGES  (STAGES),
    .RAD_HARD(RAD_HARD)
) u_upset ();

bind pag_ram_sp tb_upset_ram_sp #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_upset (
    .clk   (clk),
    .en_i  (en_i),
    .we_i  (we_i),
    .addr_i(addr_i)
);

bind pag_ram_tp tb_upset_ram_tp #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_upset (
    .clk    (clk),
    .we_i   (we_i),
    .waddr_i(waddr_i)
);

`endif
`endif
