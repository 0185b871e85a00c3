+incdir+rtl
rtl/wtn_prefix_care.v
rtl/wtn_prio_pick.v
rtl/wtn_prio_level.v
rtl/wtn_acl_mask.v
rtl/wtn_acl_range.v
rtl/wtn_acl_hash.v
rtl/wtn_acl_class.v
rtl/wtn_acl_match.v
rtl/wtn_acl_pack.v
rtl/wtn_acl_unpack.v
rtl/wtn_cmp_acl.v
rtl/wtn_acl_ovf_entry.v
rtl/wtn_acl_ovf.v
rtl/wtn_fifo.v
rtl/wtn_len_pick.v
rtl/wtn_ovf_level.v
rtl/wtn_ram_sp.v
rtl/wtn_secded_enc.v
rtl/wtn_secded_dec.v
rtl/wtn_arb.v
rtl/wtn_bank.v
rtl/wtn_cmd.v
rtl/wtn_cmp_entry.v
rtl/wtn_cmp_bank.v
rtl/wtn_popcount.v
rtl/wtn_cmp.v
rtl/wtn_csr_check.v
rtl/wtn_csr.v
rtl/wtn_ins_class.v
rtl/wtn_ins_pick.v
rtl/wtn_ins_walk.v
rtl/wtn_eng_seq.v
rtl/wtn_del.v
rtl/wtn_ecc_fault.v
rtl/wtn_ecc_queue.v
rtl/wtn_ecc_stuck.v
rtl/wtn_ecc.v
rtl/wtn_first_set.v
rtl/wtn_ins.v
rtl/wtn_skew.v
rtl/wtn_key.v
rtl/wtn_ovf_entry.v
rtl/wtn_ovf.v
rtl/wtn_sched.v
rtl/wtn_slot_pipe.v
rtl/wtn_top.v
