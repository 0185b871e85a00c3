TESTS += top_smoke
top_smoke_TOP   := tb_top_smoke
top_smoke_SRCS  := -f rtl/wtn.f $(sort $(wildcard dv/checkers/wtn_*_chk.sv)) dv/checkers/wtn_bind.sv dv/tests/top_smoke/tb_top_smoke.sv
top_smoke_FLAGS :=
top_smoke_ARGS  :=

TESTS += top_smoke_reduced
top_smoke_reduced_TOP   := tb_top_smoke
top_smoke_reduced_SRCS  := $(top_smoke_SRCS)
top_smoke_reduced_FLAGS := $(addprefix -G,$(REDUCED_PARAMS))
top_smoke_reduced_ARGS  :=
