TESTS += acl_rule acl_rule_reduced

# The run takes well under a second, so the full-size C++ is compiled
# without optimization, which saves more build time than the run loses
acl_rule_TOP   := tb_acl_rule
acl_rule_SRCS  := dv/tb/wtn_tb_pkg.sv dv/tb/wtn_acl_model.sv rtl/wtn_acl_match.v rtl/wtn_acl_unpack.v rtl/wtn_acl_pack.v rtl/wtn_cmp_acl.v dv/unit/acl_rule/tb_acl_rule.sv
acl_rule_FLAGS := -MAKEFLAGS OPT_FAST=-O0
acl_rule_ARGS  :=

acl_rule_reduced_TOP   := tb_acl_rule
acl_rule_reduced_SRCS  := $(acl_rule_SRCS)
acl_rule_reduced_FLAGS := -DWTN_REDUCED $(addprefix -G,$(ACL_REDUCED_PARAMS))
acl_rule_reduced_ARGS  :=
