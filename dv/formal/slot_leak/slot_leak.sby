# No slot leaks and no missing copy, from empty banks: a symbolic slot never
# holds a copy of a symbolic route R that is neither committed nor being
# inserted or deleted, and a committed R has every copy in one of its
# candidate rows, or its entry in the overflow store, unless its own DELETE or
# MODIFY is in flight.
#
# Bounded, depth 28, on wtn_top with the register block, wtn_ecc and the
# searches cut and the SECDED code passed through unchanged. Class 0 (IPv4
# /4 to /8, index end 5) owns both banks, which start empty. Commands are
# INSERT, DELETE and MODIFY of any IPv4 route, with free completion
# backpressure. An INSERT completes OK by cycle 27 and is checked committed
# from then on, and the next command is received and started.

[options]
mode bmc
depth 28

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -I . slot_leak_harness.sv wtn_fifo.v wtn_len_pick.v wtn_ovf_level.v wtn_ram_sp.v slot_leak_secded_enc.v slot_leak_secded_dec.v wtn_arb.v wtn_bank.v wtn_cmd.v wtn_cmp_entry.v wtn_cmp_bank.v wtn_popcount.v wtn_acl_match.v wtn_acl_unpack.v wtn_cmp_acl.v wtn_cmp.v wtn_csr_check.v wtn_csr.v wtn_ins_class.v wtn_ins_pick.v wtn_ins_walk.v wtn_eng_seq.v wtn_acl_class.v wtn_del.v wtn_ecc_fault.v wtn_ecc_queue.v wtn_ecc_stuck.v wtn_ecc.v wtn_first_set.v wtn_acl_pack.v wtn_ins.v wtn_skew.v wtn_acl_mask.v wtn_acl_range.v wtn_acl_hash.v wtn_key.v wtn_ovf_entry.v wtn_ovf.v wtn_prio_pick.v wtn_prio_level.v wtn_prefix_care.v wtn_acl_ovf_entry.v wtn_acl_ovf.v wtn_sched.v wtn_slot_pipe.v wtn_top.v --top slot_leak_harness
prep -top slot_leak_harness
cutpoint w:u_top.class_cfg w:u_top.bank_owner w:u_top.enabled w:u_top.clear_req w:u_top.scrub_rate w:u_top.fault_pop w:u_top.csr_mq_valid w:u_top.csr_mq_last w:u_top.csr_mq_data w:u_top.init_done w:u_top.sweeping w:u_top.ecc_mq_valid w:u_top.ecc_mq_last w:u_top.ecc_mq_data
opt_clean
memory_map
opt -fast
techmap
opt -fast
setundef -undriven -anyseq
setundef -zero

[files]
dv/formal/slot_leak/slot_leak_harness.sv
dv/formal/slot_leak/slot_leak_top.vh
dv/formal/walk_visible/walk_visible_skew.vh
dv/formal/slot_leak/slot_leak_secded_enc.v
dv/formal/slot_leak/slot_leak_secded_dec.v
rtl/wtn_defs.vh
rtl/wtn_fifo.v
rtl/wtn_len_pick.v
rtl/wtn_ovf_level.v
rtl/wtn_ram_sp.v
rtl/wtn_arb.v
rtl/wtn_bank.v
rtl/wtn_cmd.v
rtl/wtn_cmp_entry.v
rtl/wtn_cmp_bank.v
rtl/wtn_popcount.v
rtl/wtn_acl_match.v
rtl/wtn_acl_unpack.v
rtl/wtn_cmp_acl.v
rtl/wtn_cmp.v
rtl/wtn_csr_check.v
rtl/wtn_csr.v
rtl/wtn_ins_class.v
rtl/wtn_ins_pick.v
rtl/wtn_ins_walk.v
rtl/wtn_eng_seq.v
rtl/wtn_acl_class.v
rtl/wtn_del.v
rtl/wtn_ecc_fault.v
rtl/wtn_ecc_queue.v
rtl/wtn_ecc_stuck.v
rtl/wtn_ecc.v
rtl/wtn_first_set.v
rtl/wtn_acl_pack.v
rtl/wtn_ins.v
rtl/wtn_skew.v
rtl/wtn_acl_mask.v
rtl/wtn_acl_range.v
rtl/wtn_acl_hash.v
rtl/wtn_key.v
rtl/wtn_ovf_entry.v
rtl/wtn_ovf.v
rtl/wtn_prio_pick.v
rtl/wtn_prio_level.v
rtl/wtn_prefix_care.v
rtl/wtn_acl_ovf_entry.v
rtl/wtn_acl_ovf.v
rtl/wtn_sched.v
rtl/wtn_slot_pipe.v
rtl/wtn_top.v
