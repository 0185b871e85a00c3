TESTS += cmp_full cmp_reduced

cmp_full_TOP   := tb_wtn_cmp
cmp_full_SRCS  := rtl/wtn_secded_enc.v rtl/wtn_secded_dec.v rtl/wtn_popcount.v rtl/wtn_len_pick.v rtl/wtn_cmp_entry.v rtl/wtn_cmp_bank.v rtl/wtn_cmp.v dv/unit/cmp/tb_wtn_cmp.sv
cmp_full_FLAGS :=
cmp_full_ARGS  :=

cmp_reduced_TOP   := tb_wtn_cmp
cmp_reduced_SRCS  := $(cmp_full_SRCS)
cmp_reduced_FLAGS := -GNUM_BANKS=2 -GSET_BITS=3 -GWAYS=2 -GV4_BITS=8 -GV6_BITS=8 -GVRF_BITS=2 -GNH_BITS=4 -GOVF_DEPTH=4 -GREPAIR_DEPTH=2 -GACL_ID_BITS=2 -GRANGE_CHECKERS=2 -GACL_OVF_DEPTH=4 -GEPOCHS=200
cmp_reduced_ARGS  :=
