TESTS += sched sched_reduced

sched_TOP   := tb_sched
sched_SRCS  := rtl/wtn_sched.v dv/checkers/wtn_sched_chk.sv dv/unit/sched/tb_sched.sv
sched_FLAGS :=
sched_ARGS  :=

sched_reduced_TOP   := tb_sched
sched_reduced_SRCS  := $(sched_SRCS)
sched_reduced_FLAGS := -GNUM_BANKS=2 -GSET_BITS=3 -GWAYS=2 -GV4_BITS=8 -GV6_BITS=8 -GVRF_BITS=2 -GNH_BITS=4 -GOVF_DEPTH=4 -GREPAIR_DEPTH=2 -GACL_ID_BITS=2 -GRANGE_CHECKERS=2 -GACL_OVF_DEPTH=4
sched_reduced_ARGS  :=
