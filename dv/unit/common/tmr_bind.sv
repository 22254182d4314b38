// ============================================================================
// tmr_bind.sv : voter checker bound into the TMR register
// ============================================================================

bind pag_tmr_reg pag_tmr_assert #(
    .WIDTH   (WIDTH),
    .RAD_HARD(RAD_HARD)
) u_assert (.*);
