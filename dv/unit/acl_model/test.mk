TESTS += acl_model
acl_model_TOP   := tb_acl_model
acl_model_SRCS  := dv/tb/wtn_tb_pkg.sv dv/tb/wtn_acl_model.sv dv/unit/acl_model/tb_acl_model.sv
acl_model_FLAGS :=
acl_model_ARGS  := +vectors=dv/tests/cases/acl_hash_vectors.txt

TESTS += acl_model_reduced
acl_model_reduced_TOP   := tb_acl_model
acl_model_reduced_SRCS  := $(acl_model_SRCS)
acl_model_reduced_FLAGS := -DWTN_REDUCED
acl_model_reduced_ARGS  := $(acl_model_ARGS)
