TESTS += engines engines_full

engines_TOP   := tb_engines
engines_SRCS  := rtl/wtn_eng_seq.v rtl/wtn_ins_class.v rtl/wtn_ins_pick.v rtl/wtn_ins_walk.v \
  rtl/wtn_ins.v rtl/wtn_del.v dv/checkers/wtn_engine_chk.sv dv/unit/engines/tb_engines.sv
engines_FLAGS := -DWTN_REDUCED
engines_ARGS  :=

engines_full_TOP   := tb_engines
engines_full_SRCS  := $(engines_SRCS)
engines_full_FLAGS :=
engines_full_ARGS  :=
