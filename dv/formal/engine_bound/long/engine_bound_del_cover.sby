# Delete engine cover points: a route of several copies completes, a
# transaction reaches 2 x NUM_BANKS + 1 operations, a flush writes a row, and
# the progress limits of the proofs are met exactly. A cover run to depth 32,
# which holds every trace found (the deepest ends at step 30).

[options]
mode cover
depth 32

[engines]
smtbmc yices

[script]
read_slang -I . wtn_eng_seq.v wtn_ins_class.v wtn_ins_pick.v wtn_acl_class.v wtn_del.v engine_bound_del_harness.sv -G PROPERTIES=8 --top engine_bound_del_harness
prep -flatten -top engine_bound_del_harness
memory_map
opt
techmap
opt -fast
setundef -undriven -anyseq
setundef -zero

[files]
rtl/wtn_defs.vh
rtl/wtn_eng_seq.v
rtl/wtn_ins_class.v
rtl/wtn_ins_pick.v
rtl/wtn_acl_class.v
rtl/wtn_del.v
dv/formal/engine_bound/engine_bound_del_harness.sv
dv/formal/engine_bound/engine_bound_env.vh
