TESTS += engines engines_full

# Verilator unrolls the testbench's loops over banks and ways into every
# inlined copy of its tasks, and makes the directed cases one coroutine of
# several hundred thousand lines that gcc takes most of half an hour to compile
# at -Os. Unrolling at most four iterations and compiling at -O0 cuts the build
# to minutes.
ENGINES_CFLAGS := --unroll-count 4 -CFLAGS -O0

engines_TOP   := tb_engines
engines_SRCS  := rtl/wtn_eng_seq.v rtl/wtn_ins_class.v rtl/wtn_ins_pick.v rtl/wtn_ins_walk.v \
  rtl/wtn_acl_class.v rtl/wtn_acl_pack.v rtl/wtn_ins.v rtl/wtn_del.v dv/checkers/wtn_engine_chk.sv dv/checkers/wtn_flush_chk.sv \
  dv/unit/engines/tb_engines.sv
engines_FLAGS := -DWTN_REDUCED $(ENGINES_CFLAGS)
engines_ARGS  :=

engines_full_TOP   := tb_engines
engines_full_SRCS  := $(engines_SRCS)
engines_full_FLAGS := $(ENGINES_CFLAGS)
engines_full_ARGS  :=
