TESTS += acl_ins acl_ins_reduced

acl_ins_TOP   := tb_acl_ins
acl_ins_SRCS  := dv/tb/wtn_tb_pkg.sv dv/tb/wtn_acl_model.sv rtl/wtn_eng_seq.v rtl/wtn_ins_class.v \
  rtl/wtn_ins_pick.v rtl/wtn_ins_walk.v rtl/wtn_acl_class.v rtl/wtn_acl_pack.v rtl/wtn_ins.v \
  dv/unit/acl_ins/tb_acl_ins.sv
acl_ins_FLAGS := -CFLAGS -O0
acl_ins_ARGS  :=

acl_ins_reduced_TOP   := tb_acl_ins
acl_ins_reduced_SRCS  := $(acl_ins_SRCS)
acl_ins_reduced_FLAGS := -DWTN_REDUCED $(addprefix -G,$(ACL_REDUCED_PARAMS)) -CFLAGS -O0
acl_ins_reduced_ARGS  :=
