TESTS += acl_class acl_class_reduced

acl_class_TOP   := tb_acl_class
acl_class_SRCS  := dv/tb/wtn_tb_pkg.sv dv/tb/wtn_acl_model.sv rtl/wtn_acl_class.v dv/unit/acl_class/tb_acl_class.sv
acl_class_FLAGS := -CFLAGS -O0
acl_class_ARGS  :=

acl_class_reduced_TOP   := tb_acl_class
acl_class_reduced_SRCS  := $(acl_class_SRCS)
acl_class_reduced_FLAGS := $(addprefix -G,$(ACL_REDUCED_PARAMS)) -DWTN_REDUCED -CFLAGS -O0
acl_class_reduced_ARGS  :=
