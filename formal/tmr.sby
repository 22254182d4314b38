# =============================================================================
# tmr.sby  Voter and triplicated register proof
# =============================================================================
# Unbounded proof (abc pdr) at a width of 4, from any value of the copies.
# A wrong copy never reaches the output of the voter or of pag_tmr_reg
# (RAD_HARD=1), and one edge without a write makes the copies equal again.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -f rtl/common/pag_common.f rtl/common/pag_tmr_assert.sv formal/tmr_env.sv --top tmr_env
prep -top tmr_env
async2sync

[files]
rtl
formal/tmr_env.sv formal/tmr_env.sv
