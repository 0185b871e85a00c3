# Insert engine transaction limits by kind: at most 9 reads, 18 operations
# without the raise of the pending register, 10 for a copy that ends in a NOP,
# and nothing but an overflow write after a PENDING that opens a transaction.
# The scheduler grants within GRANT_WAIT cycles of an offer and the response
# data is free. Unbounded proof with abc pdr.
#
# The walk's victim choice (the LFSR and the bank, set and way of each path
# buffer entry) is cut to free values. These only decide which victim is
# taken, never how many, and free values include every choice the RTL makes.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . wtn_eng_seq.v wtn_ins_class.v wtn_ins_pick.v wtn_ins_walk.v wtn_acl_class.v wtn_acl_pack.v wtn_ins.v engine_bound_ins_harness.sv -G PROPERTIES=16 --top engine_bound_ins_harness
prep -flatten -top engine_bound_ins_harness
cutpoint w:u_ins.u_walk.lfsr_reg w:u_ins.u_walk.stack_bank_reg w:u_ins.u_walk.stack_set_reg w:u_ins.u_walk.stack_way_reg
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
