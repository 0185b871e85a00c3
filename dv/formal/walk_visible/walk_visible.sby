# A resident route stays in a candidate row throughout an insert's walk.
#
# Bounded (bmc), depth 38. The insert starts in cycle 1, every slot is granted
# at once and every access answers in the next cycle. A copy is one READ_KEY,
# then d READ_MOVE and d + 1 WRITE_ROW for a walk of d moves, so its last
# write lands by cycle 13 + 6d: one move by cycle 19 and two by cycle 25 (both
# reached by the cover task), four by cycle 37. Depth 38 therefore covers
# every insert whose walk has at most four moves, with the direct placements,
# the walks that fail early and the EXISTS ends. Walks of five to eight moves
# are left to the walk tests and the bound checker, and to the named task
# full, which runs the same proof to depth 62 (eight moves end by cycle 61)
# in about 14 minutes, too long for CI. The other named tasks run other
# classes and places at depth 20 (walks of one move): expand (IPv4 class with
# expanded copies), wide (two-way IPv6 entries), place (the route in bank 1,
# set 5, way 1) and cover (walks of one and two moves that move the route).
[tasks]
prove default
full
cover
expand
wide
place

[options]
prove: mode bmc
prove: depth 38
full: mode bmc
full: depth 62
cover: mode cover
cover: depth 26
expand: mode bmc
expand: depth 20
wide: mode bmc
wide: depth 20
place: mode bmc
place: depth 20

[engines]
prove: smtbmc --nopresat bitwuzla
full: smtbmc --nopresat bitwuzla
cover: smtbmc bitwuzla
expand: smtbmc --nopresat bitwuzla
wide: smtbmc --nopresat bitwuzla
place: smtbmc --nopresat bitwuzla

[script]
prove: read_slang -I . wtn_ins.v wtn_ins_class.v wtn_ins_pick.v wtn_ins_walk.v wtn_eng_seq.v walk_visible_harness.sv --top walk_visible_harness
full: read_slang -I . wtn_ins.v wtn_ins_class.v wtn_ins_pick.v wtn_ins_walk.v wtn_eng_seq.v walk_visible_harness.sv --top walk_visible_harness
cover: read_slang -I . wtn_ins.v wtn_ins_class.v wtn_ins_pick.v wtn_ins_walk.v wtn_eng_seq.v walk_visible_harness.sv --top walk_visible_harness
expand: read_slang -I . wtn_ins.v wtn_ins_class.v wtn_ins_pick.v wtn_ins_walk.v wtn_eng_seq.v walk_visible_harness.sv --top walk_visible_harness -G CLASS_MIN=2 -G CLASS_P=4
wide: read_slang -I . wtn_ins.v wtn_ins_class.v wtn_ins_pick.v wtn_ins_walk.v wtn_eng_seq.v walk_visible_harness.sv --top walk_visible_harness -G CLASS_FAMILY=1 -G CLASS_MIN=3 -G CLASS_MAX=4 -G CLASS_P=3
place: read_slang -I . wtn_ins.v wtn_ins_class.v wtn_ins_pick.v wtn_ins_walk.v wtn_eng_seq.v walk_visible_harness.sv --top walk_visible_harness -G R_BANK=1 -G R_SET=5 -G R_WAY=1
prep -top walk_visible_harness
memory_map
opt -fast
setundef -undriven -anyseq
setundef -zero

[files]
rtl/wtn_defs.vh
rtl/wtn_acl_class.v
rtl/wtn_acl_pack.v
rtl/wtn_ins.v
rtl/wtn_ins_class.v
rtl/wtn_ins_pick.v
rtl/wtn_ins_walk.v
rtl/wtn_eng_seq.v
dv/formal/walk_visible/walk_visible_skew.vh
dv/formal/walk_visible/walk_visible_harness.sv
