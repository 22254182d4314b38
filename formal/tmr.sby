# =============================================================================
# tmr.sby  Voter and triplicated register proof
# =============================================================================
# Unbounded proofs (abc pdr) at a width of 4, from any value of the copies.
# Task vote: a wrong copy never reaches the output of the voter or of
# pag_tmr_reg (RAD_HARD=1), and one edge without a write makes the copies
# equal again. Task feedback: with the feedback voter of copy 1 cut free, the
# output and copies 0 and 2 still hold or take the written value. The cut is
# made before prep, whose sharing would merge the four voters into one.
# Task loop: pag_tmr_loop, whose copies compute their own next state, takes
# the next state of its output in every copy and never passes one wrong copy
# to the output. Task loop_feedback: with the feedback voter of copy 1 cut
# free, so that copy 1's next-state logic reads any value, the output and
# copies 0 and 2 still take the next state of the output.

[tasks]
vote
feedback
loop
loop_feedback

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
loop: read_slang -DFORMAL -f rtl/common/pag_common.f rtl/common/pag_tmr_loop_assert.sv formal/tmr_loop_env.sv --top tmr_loop_env
loop_feedback: read_slang -DFORMAL -DFREE_FEEDBACK1 -f rtl/common/pag_common.f formal/tmr_loop_env.sv --top tmr_loop_env
loop_feedback: hierarchy -top tmr_loop_env
loop_feedback: flatten
loop_feedback: cutpoint w:u_reg.g_tmr.feedback1
vote: prep -top tmr_env
feedback: prep -top tmr_env
loop: prep -top tmr_loop_env
loop_feedback: prep -top tmr_loop_env
async2sync

[files]
rtl
formal/tmr_env.sv formal/tmr_env.sv
formal/tmr_loop_env.sv formal/tmr_loop_env.sv
