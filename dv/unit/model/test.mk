TESTS += model
model_TOP   := wtn_model_tb
model_SRCS  := dv/tb/wtn_tb_pkg.sv dv/unit/model/wtn_model_tb.sv
model_FLAGS :=
model_ARGS  :=
