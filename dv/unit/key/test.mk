TESTS += key
key_TOP   := tb_key
key_SRCS  := rtl/wtn_skew.v rtl/wtn_key.v dv/unit/key/tb_key.sv
key_FLAGS :=
key_ARGS  :=

TESTS += key_reduced
key_reduced_TOP   := tb_key
key_reduced_SRCS  := rtl/wtn_skew.v rtl/wtn_key.v dv/unit/key/tb_key.sv
key_reduced_FLAGS := $(addprefix -G,$(REDUCED_PARAMS))
key_reduced_ARGS  :=
