#!/usr/bin/env bash
# Run every SymbiYosys proof under dv/formal and tally them
#
# A proof is dv/formal/<group>/<name>.sby. Each runs in its own work folder
# under BUILD_DIR/formal, and only sby's PASS counts: FAIL, UNKNOWN, ERROR, a
# missing status or the time limit is a failure. Proofs that make names in
# KNOWN_ISSUES (doc/known_issues.rst) are counted apart and do not fail the
# run, but a name there that is no test or proof fails it. The long proofs in
# dv/formal/<group>/long run instead with FORMAL_LONG=1.
set -u

build_dir=${BUILD_DIR:-build}
out=$build_dir/formal
limit=${FORMAL_TIMEOUT:-900}
jobs=${FORMAL_JOBS:-$(nproc)}
only=${FORMAL_ONLY:-}
pattern='dv/formal/*/*.sby'
[ "${FORMAL_LONG:-0}" = 1 ] && pattern='dv/formal/*/long/*.sby'
mkdir -p "$out"

if ! command -v sby >/dev/null 2>&1; then
  echo "FAIL  sby is not on PATH"
  echo "0 passed, 1 failed"
  exit 1
fi

proofs=()
for sby in $pattern; do
  [ -f "$sby" ] || continue
  name=$(basename "$sby" .sby)
  if [ -n "$only" ] && ! grep -qw -- "$name" <<<"$only"; then
    continue
  fi
  proofs+=("$name")
done

if [ ${#proofs[@]} -eq 0 ]; then
  echo "FAIL  no proof found under dv/formal"
  echo "0 passed, 1 failed"
  exit 1
fi

run_one() {
  local name=$1 sby work start rc status seconds
  sby=$(ls $pattern | grep "/$name.sby\$")
  work=$out/$name
  rm -rf "$work" "$out/$name.result"
  start=$(date +%s)
  # CPU seconds of sby and its solvers, from the shell's own timer
  local TIMEFORMAT='%U %S'
  { time timeout --kill-after=10 "$limit" sby -f -d "$work" "$sby" >"$out/$name.log" 2>&1; } 2>"$out/$name.cpu"
  rc=$?
  seconds=$(($(date +%s) - start))
  cpu=$(awk '{ printf "%d", $1 + $2 }' "$out/$name.cpu")
  status=$(cat "$work/status" 2>/dev/null | awk '{print $1}')
  [ -n "$status" ] || status=NONE
  if [ "$rc" -eq 124 ] || [ "$rc" -eq 137 ]; then
    status=TIMEOUT
  fi
  printf '%s\t%s\t%s\t%s\n' "$status" "$seconds" "$rc" "$cpu" >"$out/$name.result"
}
export -f run_one
export out limit pattern

printf '%s\n' "${proofs[@]}" | xargs -P "$jobs" -I{} bash -c 'run_one {}'

is_known() {
  [[ " ${KNOWN_ISSUES:-} " == *" $1 "* ]]
}

passed=0
failed=0
known=0
known_passed=()
cpu_total=0
for name in "${proofs[@]}"; do
  IFS=$'\t' read -r status seconds rc cpu <"$out/$name.result" 2>/dev/null ||
    { status=NONE; seconds=0; rc=1; cpu=0; }
  cpu_total=$((cpu_total + ${cpu:-0}))
  if [ "$status" = PASS ] && [ "$rc" -eq 0 ]; then
    printf 'PASS  %-28s %4s s wall %5s s CPU\n' "$name" "$seconds" "$cpu"
    passed=$((passed + 1))
    if is_known "$name"; then
      known_passed+=("$name")
    fi
  elif is_known "$name"; then
    printf 'FAIL  %-28s %4s s wall %5s s CPU  %s (known issue)\n' "$name" "$seconds" "$cpu" "$status"
    known=$((known + 1))
  else
    printf 'FAIL  %-28s %4s s wall %5s s CPU  %s, see %s\n' "$name" "$seconds" "$cpu" "$status" "$out/$name.log"
    failed=$((failed + 1))
  fi
done

# Known issues that name no test or proof
for name in ${KNOWN_ISSUES_UNMATCHED:-}; do
  printf 'FAIL  %-28s named in the known issues, but no test or proof has this name\n' "$name"
  failed=$((failed + 1))
done

echo
[ "$known" -gt 0 ] && echo "$known known-issue proofs failed, not counted"
for name in "${known_passed[@]}"; do
  echo "known issues: $name passed, so its entry can be removed"
done
echo "CPU time of the proofs: $cpu_total s"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
