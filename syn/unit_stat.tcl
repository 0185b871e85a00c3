# Generic synthesis of one unit, for its cell count

yosys -import

set unit $::env(WTN_UNIT)
set out $::env(WTN_UNIT_DIR)

# Macros as black boxes, as in the flow
foreach lib $::env(WTN_MACRO_LIBS) {
  read_liberty -lib $lib
}

# Parameters such as NUM_BANKS=2, empty at full size
set overrides {}
foreach param [split [string trim $::env(WTN_UNIT_PARAMS)]] {
  if {$param ne ""} {
    lappend overrides -G $param
  }
}

read_slang -D SYNTHESIS -D WTN_ASAP7_MACROS --ignore-assertions --keep-hierarchy \
  -I rtl -f rtl/wtn.f --top $unit {*}$overrides
setattr -unset init
hierarchy -check -top $unit

# Coarse cells per module, before the hierarchy goes
yosys proc
opt -purge
tee -q -o $out/coarse.txt stat

# Generic gates, flat
synth -top $unit -flatten
tee -q -o $out/gates.txt stat
