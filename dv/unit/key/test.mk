TESTS += key

# The run takes seconds, so the C++ is compiled without optimization, which
# saves more build time than the run loses
key_TOP   := tb_key
key_SRCS  := dv/tb/wtn_tb_pkg.sv dv/tb/wtn_acl_model.sv rtl/wtn_skew.v rtl/wtn_acl_mask.v \
             rtl/wtn_acl_range.v rtl/wtn_acl_hash.v rtl/wtn_key.v dv/unit/key/tb_key.sv
key_FLAGS := -MAKEFLAGS OPT_FAST=-O0
key_ARGS  := +vectors=dv/tests/cases/acl_hash_vectors.txt

TESTS += key_reduced
key_reduced_TOP   := tb_key
key_reduced_SRCS  := $(key_SRCS)
key_reduced_FLAGS := $(addprefix -G,$(REDUCED_PARAMS)) -DWTN_REDUCED -MAKEFLAGS OPT_FAST=-O0
key_reduced_ARGS  := $(key_ARGS)
