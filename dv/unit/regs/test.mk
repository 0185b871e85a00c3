TESTS += regs
regs_TOP   := tb_regs
regs_SRCS  := -f rtl/wtn.f $(sort $(wildcard dv/checkers/wtn_*_chk.sv)) dv/checkers/wtn_bind.sv dv/unit/regs/tb_regs.sv
regs_FLAGS := $(addprefix -G,$(REDUCED_PARAMS)) -CFLAGS -I$(CURDIR)/sw dv/unit/regs/wtn_regs_dpi.c
regs_ARGS  :=
