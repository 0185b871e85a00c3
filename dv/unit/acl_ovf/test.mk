TESTS += acl_ovf acl_ovf_reduced

acl_ovf_TOP   := tb_wtn_acl_ovf
acl_ovf_SRCS  := rtl/wtn_popcount.v rtl/wtn_first_set.v rtl/wtn_prio_pick.v rtl/wtn_prio_level.v rtl/wtn_prefix_care.v rtl/wtn_acl_match.v rtl/wtn_acl_ovf_entry.v rtl/wtn_acl_ovf.v dv/tb/wtn_tb_pkg.sv dv/tb/wtn_acl_model.sv dv/checkers/wtn_acl_ovf_chk.sv dv/unit/acl_ovf/tb_wtn_acl_ovf.sv
acl_ovf_FLAGS := -CFLAGS -O0
acl_ovf_ARGS  :=

acl_ovf_reduced_TOP   := tb_wtn_acl_ovf
acl_ovf_reduced_SRCS  := $(acl_ovf_SRCS)
acl_ovf_reduced_FLAGS := $(addprefix -G,$(ACL_REDUCED_PARAMS)) -DWTN_REDUCED -CFLAGS -O0
acl_ovf_reduced_ARGS  :=
