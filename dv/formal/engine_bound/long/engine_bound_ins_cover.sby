# Insert engine cover points: a route of several copies is placed and
# completes, a failed copy is rolled back to copy 0, and the progress limits
# of the proofs are met exactly. A cover run to depth 50, which holds every
# trace found (the deepest is a rollback completing at step 49).

[options]
mode cover
depth 50

[engines]
smtbmc yices

[script]
read_slang -I . wtn_eng_seq.v wtn_ins_class.v wtn_ins_pick.v wtn_ins_walk.v wtn_acl_class.v wtn_acl_pack.v wtn_ins.v engine_bound_ins_harness.sv -G PROPERTIES=8 --top engine_bound_ins_harness
prep -flatten -top engine_bound_ins_harness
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
rtl/wtn_ins_walk.v
rtl/wtn_acl_class.v
rtl/wtn_acl_pack.v
rtl/wtn_ins.v
dv/formal/engine_bound/engine_bound_ins_harness.sv
dv/formal/engine_bound/engine_bound_env.vh
