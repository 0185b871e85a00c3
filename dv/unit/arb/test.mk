TESTS += arb_full arb_reduced

arb_full_TOP   := tb_wtn_arb
arb_full_SRCS  := rtl/wtn_secded_enc.v rtl/wtn_secded_dec.v rtl/wtn_ram_sp.v rtl/wtn_fifo.v rtl/wtn_len_pick.v rtl/wtn_ovf_level.v rtl/wtn_prio_pick.v rtl/wtn_prio_level.v rtl/wtn_arb.v dv/checkers/wtn_fifo_chk.sv dv/checkers/wtn_arb_chk.sv dv/unit/arb/tb_wtn_arb.sv
arb_full_FLAGS :=
arb_full_ARGS  :=

arb_reduced_TOP   := tb_wtn_arb
arb_reduced_SRCS  := $(arb_full_SRCS)
arb_reduced_FLAGS := -GNUM_BANKS=2 -GSET_BITS=3 -GWAYS=2 -GV4_BITS=8 -GV6_BITS=8 -GVRF_BITS=2 -GNH_BITS=4 -GOVF_DEPTH=4 -GREPAIR_DEPTH=2 -GACL_ID_BITS=2 -GRANGE_CHECKERS=2 -GACL_OVF_DEPTH=4
arb_reduced_ARGS  :=
