#!/usr/bin/env bash
# Yosys elaboration checks: no latch, loop, undriven or multiply driven net
set -u

top=$1
filelist=$2
shift 2
reduced=("$@")

# Logs and lines of a top other than wtn_top carry its name
tag=""
[ "$top" = wtn_top ] || tag="$top-"

logdir=${BUILD_DIR:-build}/elab
mkdir -p "$logdir"
failures=0

# The full configuration reads in well under a minute because the bank
# arrays stay as memory cells, so we check both sizes.
elaborate() {
  local label=$tag$1
  shift
  local log=$logdir/$label.log
  local params=()
  for param in "$@"; do
    params+=(-G "$param")
  done

  # Loop variables of combinational blocks come out as latches that drive
  # nothing, so opt_clean removes those before we look for real ones.
  local latches="t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr"
  local script="read_slang -D SYNTHESIS -I rtl -f $filelist --top $top --keep-hierarchy ${params[*]};
hierarchy -check -top $top;
proc;
opt_clean;
printattrs $latches;
select -assert-none $latches;
flatten;
select -assert-none a:init;
check -assert;
stat"

  if ! TMPDIR=/tmp yosys -p "$script" >"$log" 2>&1; then
    failures=$((failures + 1))
    echo "FAIL  elab $label, see $log"
    grep -E 'ERROR|Warning|src=' "$log" | sort | uniq -c | sort -rn | head -n 20 |
      sed 's/^/      /'
    return
  fi

  # A clean run must have reached the problem count and the statistics
  if ! grep -q 'Found and reported 0 problems' "$log" ||
    ! grep -q "=== $top ===" "$log"; then
    failures=$((failures + 1))
    echo "FAIL  elab $label, yosys output incomplete, see $log"
    return
  fi
  echo "PASS  elab $label"
}

if [ ! -f "$filelist" ]; then
  echo "FAIL  elab: $filelist does not exist"
  exit 1
fi

elaborate reduced "${reduced[@]}"
elaborate full

[ $failures -eq 0 ]
