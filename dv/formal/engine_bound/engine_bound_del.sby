# Delete engine progress, transactions and copies: the next operation or the
# completion always follows within a few cycles, every transaction ends
# within 2 x NUM_BANKS + 1 operations and before the completion, and DELETE and
# MODIFY take one transaction per copy, in order. The scheduler grants within
# GRANT_WAIT cycles of an offer and the response data is free. Unbounded proof
# with abc pdr.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . wtn_eng_seq.v wtn_ins_class.v wtn_ins_pick.v wtn_acl_class.v wtn_del.v engine_bound_del_harness.sv --top engine_bound_del_harness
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
