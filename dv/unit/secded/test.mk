TESTS += secded
secded_TOP   := tb_secded
secded_SRCS  := rtl/wtn_secded_enc.v rtl/wtn_secded_dec.v dv/unit/secded/tb_secded.sv
secded_FLAGS :=
secded_ARGS  :=
