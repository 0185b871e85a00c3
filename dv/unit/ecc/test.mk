TESTS += ecc
ecc_TOP   := tb_ecc
ecc_SRCS  := rtl/wtn_ecc.v rtl/wtn_ecc_stuck.v rtl/wtn_ecc_queue.v rtl/wtn_ecc_fault.v dv/checkers/wtn_ecc_chk.sv dv/unit/ecc/tb_ecc.sv
ecc_FLAGS :=
ecc_ARGS  := +scrub_rate=24

TESTS += ecc_reduced
ecc_reduced_TOP   := tb_ecc
ecc_reduced_SRCS  := $(ecc_SRCS)
ecc_reduced_FLAGS := -GNUM_BANKS=2 -GSET_BITS=3 -GWAYS=2 -GV4_BITS=8 -GV6_BITS=8 -GVRF_BITS=2 -GNH_BITS=4 -GOVF_DEPTH=4 -GREPAIR_DEPTH=2 -GACL_ID_BITS=2 -GRANGE_CHECKERS=2 -GACL_OVF_DEPTH=4
ecc_reduced_ARGS  := +scrub_rate=20

# Stuck-slot cases on the same builds
TESTS += ecc_stuck
ecc_stuck_TOP   := tb_ecc
ecc_stuck_SRCS  := $(ecc_SRCS)
ecc_stuck_FLAGS := $(ecc_FLAGS)
ecc_stuck_ARGS  := +group=stuck +scrub_rate=24
ecc_stuck_BUILD := ecc

TESTS += ecc_stuck_reduced
ecc_stuck_reduced_TOP   := tb_ecc
ecc_stuck_reduced_SRCS  := $(ecc_SRCS)
ecc_stuck_reduced_FLAGS := $(ecc_reduced_FLAGS)
ecc_stuck_reduced_ARGS  := +group=stuck +scrub_rate=20
ecc_stuck_reduced_BUILD := ecc_reduced
