# Arbitration returns the longest match among bank slots, overflow store and
# VRF default, with the tie order and error flag of the interface specification.
#
# k-induction at depth 10. A search's inputs enter between cycles 3 and 7 and
# its result is written into the result FIFO at the end of cycle 11, so every
# pipeline register is rewritten from free inputs within nine cycles, and ten
# steps leave no pipeline state that the induction did not see produced. What
# outlives the pipeline (the result FIFO) is tied to the expected queue by the
# a_queue, a_fifo_* and a_entry assertions, and the overflow entries are read
# where they stand.

[options]
mode prove
depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang -I . wtn_secded_enc.v wtn_secded_dec.v wtn_popcount.v wtn_len_pick.v wtn_cmp_entry.v wtn_cmp_bank.v wtn_acl_match.v wtn_acl_unpack.v wtn_cmp_acl.v wtn_cmp.v wtn_first_set.v wtn_ovf_level.v wtn_ovf_entry.v wtn_ovf.v wtn_fifo.v wtn_prio_pick.v wtn_prio_level.v wtn_arb.v arb_longest_ram.sv arb_longest_harness.sv --top arb_longest_harness
prep -flatten -top arb_longest_harness
setundef -undriven -anyseq

[files]
rtl/wtn_defs.vh
rtl/wtn_secded_enc.v
rtl/wtn_secded_dec.v
rtl/wtn_popcount.v
rtl/wtn_len_pick.v
rtl/wtn_cmp_entry.v
rtl/wtn_cmp_bank.v
rtl/wtn_acl_match.v
rtl/wtn_acl_unpack.v
rtl/wtn_cmp_acl.v
rtl/wtn_cmp.v
rtl/wtn_first_set.v
rtl/wtn_ovf_level.v
rtl/wtn_ovf_entry.v
rtl/wtn_ovf.v
rtl/wtn_fifo.v
rtl/wtn_prio_pick.v
rtl/wtn_prio_level.v
rtl/wtn_arb.v
dv/formal/arb_longest/arb_longest_ram.sv
dv/formal/arb_longest/arb_longest_harness.sv
