# Shared by the gate-level scripts, sourced from the project root

# Cell and macro libraries of the pnr build, from the flow itself. Sets
# cells and macros, or fails with the caller's label.
gate_libraries() {
  local label=$1
  if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
    echo "FAIL  $label: FLOW_HOME does not point at the OpenROAD flow scripts"
    exit 1
  fi
  local flow=(make --no-print-directory -C "$FLOW_HOME" DESIGN_CONFIG="$(pwd)/syn/config.mk"
    WTN_SIZE=pnr)
  cells=$("${flow[@]}" print-WC_NLDM_LIB_FILES | sed -n 's/^WC_NLDM_LIB_FILES: //p')
  macros=$("${flow[@]}" print-ADDITIONAL_LIBS | sed -n 's/^ADDITIONAL_LIBS: //p')
  if [ -z "$cells" ] || [ -z "$macros" ]; then
    echo "FAIL  $label: the flow names no cell or macro libraries"
    exit 1
  fi
}

# Yosys commands that read wtn_top as synthesis does (the Verilog frontend,
# the macro define of syn/config.mk and the given top parameters), up to
# proc. Needs gate_libraries first.
gate_read_rtl() {
  local source param chparam=""
  echo "verilog_defaults -add -DWTN_ASAP7_MACROS;"
  for source in $(grep -E '\.s?v$' rtl/wtn.f); do
    echo "read_verilog -defer -sv -Irtl $source;"
  done
  for param in "$@"; do
    chparam+=" -set ${param%%=*} ${param#*=}"
  done
  echo "verilog_defaults -clear;
read_liberty -lib $macros;
chparam$chparam wtn_top;
hierarchy -check -top wtn_top;
proc;"
}

# Yosys commands that read a netlist with every standard cell as its
# Liberty function and the macros as black boxes. Needs gate_libraries first.
gate_read_netlist() {
  echo "read_liberty -ignore_miss_func $cells;
read_liberty -lib $macros;
read_verilog $1;"
}

# Runs a Yosys script, kept beside its log, or fails with the caller's label
gate_yosys() {
  local label=$1 log=$2 script=$3
  printf '%s\n' "$script" >"${log%.log}.ys"
  if ! TMPDIR=/tmp yosys -q -l "$log" -s "${log%.log}.ys" >/dev/null 2>&1; then
    echo "FAIL  $label: yosys stopped, see $log"
    exit 1
  fi
}
