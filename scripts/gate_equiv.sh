#!/usr/bin/env bash
# Sequential equivalence of the make synth-pnr netlist and the RTL it was
# synthesized from, with the fakeram7 macros cut out of both
set -u -o pipefail

netlist=$1
outdir=$2
shift 2
params=("$@")
timeout=${EQUIV_TIMEOUT:-3600}

source scripts/gate_common.sh
gate_libraries gate_equiv
if [ ! -f "$netlist" ]; then
  echo "FAIL  gate_equiv: no netlist at $netlist"
  exit 1
fi
mkdir -p "$outdir"
rm -f "$outdir"/*.aig "$outdir"/*.il "$outdir"/*.txt "$outdir"/{ports.v,wrapper.v,cut.v,miter.log}

# The RTL as synthesis reads it
gate_yosys gate_equiv "$outdir/rtl_read.log" "$(gate_read_rtl "${params[@]}")
flatten;
opt_clean;
write_rtlil $outdir/rtl_read.il;
delete wtn_top/c:*;
opt_clean -purge;
select wtn_top;
write_verilog -noattr -selected $outdir/ports.v"

# Synthesis recodes state machines (en_state_reg of wtn_csr becomes one-hot),
# so the two sides agree only from a reset on. A wrapper holds rst_n low in
# the first cycle, and both sides are proved inside it.
{
  awk '/^module wtn_top\(/ { sub(/wtn_top/, "wtn_equiv"); header = 1 }
       header { print; if (/\);$/) header = 0; next }
       /^  (input|output) / { print }' "$outdir/ports.v"
  echo "  reg started = 1'b0;"
  echo "  always @(posedge clk) started <= 1'b1;"
  echo "  wtn_top u_core (.rst_n(rst_n && started), .*);"
  echo "endmodule"
} >"$outdir/wrapper.v"
if ! grep -q '^module wtn_equiv(' "$outdir/wrapper.v" || ! grep -q 'input rst_n;' "$outdir/wrapper.v"; then
  echo "FAIL  gate_equiv: no port list of wtn_top in $outdir/ports.v"
  exit 1
fi

# Both sides end as plain gates and flops, every flop starting at zero. The
# macros become ports named after their instances, and every flop is named
# after the register it holds, as synthesis names its flops.
flatten_side() {
  echo "expose -evert t:fakeram7_*;
opt_clean;
techmap;
opt -fast;
dffunmap;
setundef -zero -init;
select -assert-none t:fakeram7_* t:*_ASAP7_75t_R t:\$_DLATCH* t:\$_ALDFF* t:\$_DFFSR*;
rename -wire t:\$_DFF_P_;
write_rtlil $outdir/$1.il;
select -write $outdir/$1_flops.txt t:\$_DFF_P_"
}

gate_yosys gate_equiv "$outdir/rtl.log" "read_liberty -lib $macros;
read_rtlil $outdir/rtl_read.il;
read_verilog -sv $outdir/wrapper.v;
hierarchy -check -top wtn_equiv;
proc;
flatten;
opt -fast;
wreduce;
memory;
opt -fast;
$(flatten_side rtl)"

gate_yosys gate_equiv "$outdir/netlist.log" "$(gate_read_netlist "$netlist")
read_verilog -sv $outdir/wrapper.v;
setattr -mod -unset keep_hierarchy;
hierarchy -check -top wtn_equiv;
proc;
flatten;
delete t:\$scopeinfo;
$(flatten_side netlist)"

# Pair the flops by register name. A flop of the netlist is named after the
# register and the cell type it was mapped from (u_csr.irq_reg$_SDFF_PN0_,
# say), so that part goes. Flops without a partner (recoded state machines,
# registers merged or renamed by synthesis, the wrapper's own) stay
# sequential.
mapped='\$_[A-Z0-9_]+_\.IQ(\$_DFF_P_)$'
sed -i -E "s/^(  cell \\\$_DFF_P_ \\\\.*)$mapped/\1\2/" "$outdir/netlist.il"
LC_ALL=C sort "$outdir/rtl_flops.txt" >"$outdir/rtl_names.txt"
sed -E "s/$mapped/\1/" "$outdir/netlist_flops.txt" | LC_ALL=C sort >"$outdir/netlist_names.txt"

# A register pairs only where both sides hold the same bits of it. A state
# register that synthesis recoded keeps its name, but its bits mean other
# things (two binary bits of en_state_reg against four one-hot ones).
awk 'function register(name) {
       sub(/\$_DFF_P_$/, "", name); sub(/\[[0-9]+\]$/, "", name); return name }
     FNR == 1 { side++ }
     { bits[side, register($0)] = bits[side, register($0)] " " $0 }
     END { for (key in bits) {
             split(key, part, SUBSEP)
             if (part[1] == 1 && bits[1, part[2]] == bits[2, part[2]]) {
               count = split(bits[1, part[2]], flop, " ")
               for (i = 1; i <= count; i++) print flop[i] } } }' \
  "$outdir/rtl_names.txt" "$outdir/netlist_names.txt" |
  grep -v '^wtn_equiv/started\$' | LC_ALL=C sort >"$outdir/cut.txt"
pairs=$(wc -l <"$outdir/cut.txt")
if [ "$pairs" -eq 0 ]; then
  echo "FAIL  gate_equiv: no flop of the netlist is named after a register of the RTL"
  exit 1
fi

# Each pair becomes a cut point. Its flop turns into an instance of an empty
# module, whose output is a shared input of both sides and whose input is an
# output that the miter compares. What is left to prove is the paired logic
# plus the few unpaired flops.
cat >"$outdir/cut.v" <<'EOF'
(* blackbox *)
module wtn_equiv_cut (
    input  C,
    input  D,
    output Q
);
endmodule
EOF

# The proof starts from the state after the reset cycle, simulated on each
# side. From the all-zero state a register without a reset (addr_reg of
# wtn_del, say) loads in the reset cycle when its sequencer reads idle, which
# the binary state register of the RTL does and the one-hot one of the
# netlist does not.
cut_side() {
  echo "read_rtlil $outdir/$1.il;
sim -clock clk -n 1 -w;
read_verilog $outdir/cut.v;
select -read $outdir/cut.txt;
select -assert-count $pairs %;
chtype -set wtn_equiv_cut;
select -clear;
expose -evert -sep : t:wtn_equiv_cut;
delete -port o:*:C;
opt_clean;
select -assert-count $pairs i:*:Q;
aigmap;
opt_clean;
stat;
write_aiger -symbols $outdir/$1.aig"
}

# The sides run one after the other, to leave memory to the layouts that
# share the machine
for side in rtl netlist; do
  gate_yosys gate_equiv "$outdir/${side}_cut.log" "$(cut_side $side)"
done

# The miter pairs inputs and outputs by name and has one output for each
# output pair
yosys-abc -c "miter -m $outdir/rtl.aig $outdir/netlist.aig; print_stats; write_aiger $outdir/miter.aig" \
  >"$outdir/miter.log" 2>&1
outputs=$(sed -n 's/.*i\/o = *[0-9]*\/ *\([0-9]*\) .*/\1/p' "$outdir/miter.log")
if [ ! -s "$outdir/miter.aig" ] || [ -z "$outputs" ]; then
  echo "FAIL  gate_equiv: no miter of the two sides, see $outdir/miter.log"
  exit 1
fi

# dprove takes the miter in slices of its outputs, each with its own
# sequential cone, two at a time. A slice without flops is a combinational
# check, which dprove reports as UNSATISFIABLE when it holds. What dprove
# leaves undecided goes to iprove, which treats the flops left in it as free
# inputs, so a pass there holds in every state. Every slice must be proved. An undecided or
# timed-out slice is a failure. Synthesis keeps every register where the
# RTL has it, so retiming is left off.
slice=${EQUIV_SLICE:-200}
prove_slice() {
  local first=$1 log=$outdir/slice_$1/dprove.log rc result
  local count=$((outputs - first < slice ? outputs - first : slice))
  mkdir -p "$outdir/slice_$first"
  (cd "$outdir/slice_$first" && /usr/bin/time -v -o time.txt timeout --kill-after=10 "$timeout" \
    yosys-abc -c "read ../miter.aig; &get; &cone -O $first -R $count; &put; print_stats;
      dprove -r -m -b -c -u -v; print_stats; iprove -v" >dprove.log 2>&1)
  rc=$?
  if [ $rc -eq 124 ] || [ $rc -eq 137 ]; then
    result="timed out after $timeout s"
  elif grep -qi 'NOT EQUIVALENT' "$log" || grep -q '^SATISFIABLE' "$log"; then
    result="not equivalent, see $log"
  elif grep -q 'Networks are equivalent\|^UNSATISFIABLE' "$log"; then
    result=equivalent
  else
    result="not proved, see $log"
  fi
  local seconds peak
  seconds=$(awk -F': ' '/Elapsed \(wall clock\)/ {n = split($2, t, ":"); s = 0;
    for (i = 1; i <= n; i++) s = s * 60 + t[i]; print int(s)}' "$outdir/slice_$1/time.txt")
  peak=$(sed -n 's/.*Maximum resident set size (kbytes): //p' "$outdir/slice_$1/time.txt")
  printf '%6s %6s %8s %8s  %s\n' "$first" "$(grep -m1 -o 'lat = *[0-9]*' "$log" | tr -dc 0-9)" \
    "${seconds:-0}" "$((${peak:-0} / 1024))" "$result" >"$outdir/slice_$1/result.txt"
}

rm -rf "$outdir"/slice_*
for ((first = 0; first < outputs; first += slice)); do
  while [ "$(jobs -r | wc -l)" -ge 2 ]; do
    sleep 5
  done
  prove_slice $first &
done
wait

{
  printf '%6s %6s %8s %8s  %s\n' first flops seconds peak_mb result
  for ((first = 0; first < outputs; first += slice)); do
    cat "$outdir/slice_$first/result.txt" 2>/dev/null || printf '%6s  no result\n' "$first"
  done
} >"$outdir/summary.txt"
cat "$outdir/summary.txt"
if [ "$(grep -c ' equivalent$' "$outdir/summary.txt")" -ne $(((outputs + slice - 1) / slice)) ]; then
  echo "FAIL  gate_equiv: a slice of the miter was not proved, see $outdir/summary.txt"
  exit 1
fi
echo "PASS  gate_equiv                   $pairs flop pairs, $outputs miter outputs, every slice equivalent"
