TESTS += acl_key acl_key_reduced

# The run is short, so the C++ of both sizes is compiled without
# optimization, which saves more build time than the run loses
acl_key_TOP   := tb_acl_key
acl_key_SRCS  := dv/tb/wtn_tb_pkg.sv dv/tb/wtn_acl_model.sv rtl/wtn_acl_mask.v rtl/wtn_acl_hash.v rtl/wtn_acl_range.v dv/unit/acl_key/tb_acl_key.sv
acl_key_FLAGS := -MAKEFLAGS OPT_FAST=-O0
acl_key_ARGS  :=

acl_key_reduced_TOP   := tb_acl_key
acl_key_reduced_SRCS  := $(acl_key_SRCS)
acl_key_reduced_FLAGS := $(addprefix -G,$(ACL_REDUCED_PARAMS)) -DWTN_REDUCED -MAKEFLAGS OPT_FAST=-O0
acl_key_reduced_ARGS  :=
