# wtn_key's sets for key and move reads against the skew of the specification.
# Unbounded (abc pdr): the sets in cycle 3 depend only on the request in cycle
# 1 and the held class, so the proof covers every request in every cycle.
[tasks]
prove default
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 8

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -I . wtn_acl_mask.v wtn_acl_range.v wtn_acl_hash.v wtn_key.v wtn_skew.v key_sets_harness.sv --top key_sets_harness
prep -top key_sets_harness
opt -fast
techmap
opt -fast
setundef -undriven -anyseq
setundef -anyseq

[files]
rtl/wtn_defs.vh
rtl/wtn_acl_mask.v
rtl/wtn_acl_range.v
rtl/wtn_acl_hash.v
rtl/wtn_key.v
rtl/wtn_skew.v
dv/formal/walk_visible/walk_visible_skew.vh
dv/formal/walk_visible/key_sets_harness.sv
