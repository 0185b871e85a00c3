TESTS += cmp_full cmp_reduced

# The full-size build compiles the fast classes without optimization. That
# halves the build and the run still takes about half a minute.
cmp_full_TOP   := tb_wtn_cmp
cmp_full_SRCS  := dv/tb/wtn_tb_pkg.sv dv/tb/wtn_acl_model.sv rtl/wtn_secded_enc.v rtl/wtn_secded_dec.v rtl/wtn_popcount.v rtl/wtn_len_pick.v rtl/wtn_cmp_entry.v rtl/wtn_cmp_bank.v rtl/wtn_acl_match.v rtl/wtn_acl_unpack.v rtl/wtn_cmp_acl.v rtl/wtn_cmp.v dv/unit/cmp/tb_wtn_cmp.sv
cmp_full_FLAGS := -MAKEFLAGS OPT_FAST=-O0
cmp_full_ARGS  :=

cmp_reduced_TOP   := tb_wtn_cmp
cmp_reduced_SRCS  := $(cmp_full_SRCS)
cmp_reduced_FLAGS := -DWTN_REDUCED -GNUM_BANKS=2 -GSET_BITS=3 -GWAYS=2 -GV4_BITS=8 -GV6_BITS=8 -GVRF_BITS=2 -GNH_BITS=4 -GOVF_DEPTH=4 -GREPAIR_DEPTH=2 -GACL_ID_BITS=2 -GRANGE_CHECKERS=2 -GACL_OVF_DEPTH=4 -GEPOCHS=200
cmp_reduced_ARGS  :=
