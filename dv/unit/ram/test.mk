TESTS += ram
ram_TOP   := tb_ram
ram_SRCS  := rtl/wtn_ram_sp.v dv/unit/ram/tb_ram.sv
ram_FLAGS :=
ram_ARGS  :=

TESTS += ram_tiled
ram_tiled_TOP   := tb_ram
ram_tiled_SRCS  := rtl/wtn_ram_sp.v dv/fakeram/fakeram7_256x256.v dv/fakeram/fakeram7_256x32.v dv/fakeram/fakeram7_64x28.v dv/unit/ram/tb_ram.sv
ram_tiled_FLAGS := -DWTN_ASAP7_MACROS
ram_tiled_ARGS  :=
