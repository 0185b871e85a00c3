TESTS += acl_del acl_del_reduced

acl_del_TOP   := tb_acl_del
acl_del_SRCS  := dv/tb/wtn_tb_pkg.sv dv/tb/wtn_acl_model.sv rtl/wtn_eng_seq.v rtl/wtn_ins_class.v \
  rtl/wtn_ins_pick.v rtl/wtn_acl_class.v rtl/wtn_del.v dv/checkers/wtn_flush_chk.sv \
  dv/unit/acl_del/tb_acl_del.sv
acl_del_FLAGS := --unroll-count 4 -CFLAGS -O0
acl_del_ARGS  :=

acl_del_reduced_TOP   := tb_acl_del
acl_del_reduced_SRCS  := $(acl_del_SRCS)
acl_del_reduced_FLAGS := $(addprefix -G,$(ACL_REDUCED_PARAMS)) -DWTN_REDUCED --unroll-count 4 -CFLAGS -O0
acl_del_reduced_ARGS  :=
