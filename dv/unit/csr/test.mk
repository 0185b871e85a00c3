TESTS += csr
csr_TOP   := tb_csr
csr_SRCS  := rtl/wtn_csr_check.v rtl/wtn_csr.v dv/checkers/wtn_csr_chk.sv dv/unit/csr/tb_csr.sv
csr_FLAGS := -CFLAGS -I$(CURDIR)/sw dv/unit/csr/wtn_csr_header.c
csr_ARGS  :=

TESTS += csr_reduced
csr_reduced_TOP   := tb_csr
csr_reduced_SRCS  := $(csr_SRCS)
csr_reduced_FLAGS := -DWTN_REDUCED $(csr_FLAGS)
csr_reduced_ARGS  :=

TESTS += csr_fault
csr_fault_TOP   := tb_csr_fault
csr_fault_SRCS  := rtl/wtn_ecc_fault.v dv/unit/csr/tb_csr_fault.sv
csr_fault_FLAGS :=
csr_fault_ARGS  :=
