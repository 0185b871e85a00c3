TESTS += ovf_full ovf_reduced

ovf_full_TOP   := tb_wtn_ovf
ovf_full_SRCS  := rtl/wtn_popcount.v rtl/wtn_first_set.v rtl/wtn_len_pick.v rtl/wtn_ovf_level.v rtl/wtn_ovf_entry.v rtl/wtn_ovf.v dv/checkers/wtn_ovf_chk.sv dv/unit/ovf/tb_wtn_ovf.sv
ovf_full_FLAGS :=
ovf_full_ARGS  :=

ovf_reduced_TOP   := tb_wtn_ovf
ovf_reduced_SRCS  := $(ovf_full_SRCS)
ovf_reduced_FLAGS := -GNUM_BANKS=2 -GSET_BITS=3 -GWAYS=2 -GV4_BITS=8 -GV6_BITS=8 -GVRF_BITS=2 -GNH_BITS=4 -GOVF_DEPTH=4 -GREPAIR_DEPTH=2 -GACL_ID_BITS=2 -GRANGE_CHECKERS=2 -GACL_OVF_DEPTH=4
ovf_reduced_ARGS  :=
