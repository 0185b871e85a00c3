# The delete engine's proof of engine_bound_del at four banks, where a
# transaction may take 2 x 4 + 1 = 9 operations. Sets, ways and addresses stay
# at the reduced size. Unbounded proof with abc pdr, outside CI.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . wtn_eng_seq.v wtn_ins_class.v wtn_ins_pick.v wtn_acl_class.v wtn_del.v engine_bound_del_harness.sv -G NUM_BANKS=4 --top engine_bound_del_harness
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
