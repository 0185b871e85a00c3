TESTS += cmd
cmd_TOP   := tb_cmd
cmd_SRCS  := rtl/wtn_fifo.v rtl/wtn_cmd.v dv/checkers/wtn_cmd_chk.sv dv/unit/cmd/tb_cmd.sv
cmd_FLAGS :=
cmd_ARGS  :=

TESTS += cmd_reduced
cmd_reduced_TOP   := tb_cmd
cmd_reduced_SRCS  := $(cmd_SRCS)
cmd_reduced_FLAGS := -DWTN_REDUCED
cmd_reduced_ARGS  :=
