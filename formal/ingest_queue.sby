# =============================================================================
# ingest_queue.sby  Row queue order proof
# =============================================================================
# Unbounded proof by k-induction (depth 2) for RAD_HARD=1 and RAD_HARD=0
# that the row queue between the row stage and the sequencer neither loses
# nor duplicates an event: its count and head follow a model queue fed by
# the same pushes. The queue's pointers and held entries equal the model's
# as helping invariants. Task rh1 merges the three copies of every
# triplicated register first. With no upset every copy has the same reset
# and the same next state, so the merge is exact, and tmr.sby proves the
# triplication itself.

[tasks]
rh1
rh0

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
rh1: read_slang -DFORMAL rtl/pag_pkg.sv -f rtl/common/pag_common.f rtl/ingest/pag_ingest_pkg.sv rtl/ingest/pag_ingest_queue.sv formal/ingest_queue_env.sv --top ingest_queue_env -G RAD_HARD=1
rh0: read_slang -DFORMAL rtl/pag_pkg.sv -f rtl/common/pag_common.f rtl/ingest/pag_ingest_pkg.sv rtl/ingest/pag_ingest_queue.sv formal/ingest_queue_env.sv --top ingest_queue_env -G RAD_HARD=0
rh1: hierarchy -top ingest_queue_env
rh1: flatten
rh1: setattr -unset keep
rh1: setattr -mod -unset keep_hierarchy
rh1: opt_clean
rh1: opt_merge -share_all
rh1: opt_merge -share_all
rh1: opt_merge -share_all
prep -top ingest_queue_env
async2sync

[files]
rtl
formal/ingest_queue_env.sv formal/ingest_queue_env.sv
