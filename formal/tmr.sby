# =============================================================================
# tmr.sby  Voter and triplicated register proof
# =============================================================================
# Unbounded proofs (abc pdr) at a width of 4, from any value of the copies.
# Task vote: a wrong copy never reaches the output of the voter or of
# pag_tmr_reg (RAD_HARD=1), and one edge without a write makes the copies
# equal again. Task feedback: with the feedback voter of copy 1 cut free, the
# output and copies 0 and 2 still hold or take the written value. The cut is
# made before prep, whose sharing would merge the four voters into one.

[tasks]
vote
feedback

[options]
mode prove

[engines]
abc pdr

[script]
vote: read_slang -DFORMAL -f rtl/common/pag_common.f rtl/common/pag_tmr_assert.sv formal/tmr_env.sv --top tmr_env
feedback: read_slang -DFORMAL -DFREE_FEEDBACK1 -f rtl/common/pag_common.f formal/tmr_env.sv --top tmr_env
feedback: hierarchy -top tmr_env
feedback: flatten
feedback: cutpoint w:u_reg.g_tmr.feedback1
prep -top tmr_env
async2sync

[files]
rtl
formal/tmr_env.sv formal/tmr_env.sv
