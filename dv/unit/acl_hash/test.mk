TESTS += acl_hash acl_hash_reduced

acl_hash_TOP   := tb_acl_hash
acl_hash_SRCS  := dv/tb/wtn_tb_pkg.sv dv/tb/wtn_acl_model.sv rtl/wtn_acl_hash.v dv/unit/acl_hash/tb_acl_hash.sv
acl_hash_FLAGS := -CFLAGS -O0
acl_hash_ARGS  := +vectors=dv/tests/cases/acl_hash_vectors.txt

acl_hash_reduced_TOP   := tb_acl_hash
acl_hash_reduced_SRCS  := $(acl_hash_SRCS)
acl_hash_reduced_FLAGS := $(addprefix -G,$(ACL_REDUCED_PARAMS)) -DWTN_REDUCED -CFLAGS -O0
acl_hash_reduced_ARGS  := $(acl_hash_ARGS)
