#!/usr/bin/env bash
# Generic cell count of each unit of wtn_top, at full size or with the
# parameters in UNIT_PARAMS (NUM_BANKS=2 SET_BITS=9, say)
set -u -o pipefail

units=("$@")
if [ ${#units[@]} -eq 0 ]; then
  units=(wtn_sched wtn_slot_pipe wtn_key wtn_bank wtn_cmp wtn_ovf wtn_acl_ovf
    wtn_arb wtn_csr wtn_cmd wtn_ins wtn_del wtn_ecc)
fi

params=${UNIT_PARAMS:-}
work=${BUILD_DIR:-build}/synth-units${UNIT_SIZE:+-$UNIT_SIZE}
memory_cap=${UNIT_MEMORY_CAP:-6442450944}
mkdir -p "$work"

if [ -z "${FLOW_HOME:-}" ]; then
  echo "FAIL  synth-units: FLOW_HOME is not set"
  exit 1
fi
macro_libs=""
for macro in fakeram7_256x256 fakeram7_256x32 fakeram7_64x28; do
  macro_libs+="$FLOW_HOME/platforms/asap7/lib/NLDM/$macro.lib "
done

# abc hangs with a long TMPDIR
export TMPDIR=/tmp
summary=$work/summary.txt
printf '%-14s %10s %10s\n' unit cells flops >"$summary"
status=0

for unit in "${units[@]}"; do
  dir=$work/$unit
  mkdir -p "$dir"
  rm -f "$dir/gates.txt" "$dir/coarse.txt"

  # Each run is capped, so an oversized unit fails alone
  WTN_UNIT=$unit WTN_UNIT_DIR=$dir WTN_MACRO_LIBS=$macro_libs WTN_UNIT_PARAMS=$params \
    /usr/bin/time -v -o "$dir/time.txt" \
    prlimit --as="$memory_cap" yosys -q -l "$dir/yosys.log" -c syn/unit_stat.tcl \
    >/dev/null 2>&1
  rc=$?

  peak=$(sed -n 's/.*Maximum resident set size (kbytes): //p' "$dir/time.txt")
  wall=$(sed -n 's/.*Elapsed (wall clock) time (h:mm:ss or m:ss): //p' "$dir/time.txt")
  if [ $rc -ne 0 ] || [ ! -f "$dir/gates.txt" ]; then
    status=1
    printf '%-14s %10s %10s  FAIL rc=%s peak=%sMB time=%s\n' "$unit" - - "$rc" \
      "$((${peak:-0} / 1024))" "$wall" | tee -a "$summary"
    continue
  fi

  cells=$(awk '$2 == "cells" {n=$1} END {print n}' "$dir/gates.txt")
  flops=$(awk '$2 ~ /DFF/ {n+=$1} END {print n+0}' "$dir/gates.txt")
  printf '%-14s %10s %10s  peak=%sMB time=%s\n' "$unit" "$cells" "$flops" \
    "$((${peak:-0} / 1024))" "$wall" | tee -a "$summary"
done

exit $status
