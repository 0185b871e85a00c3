#!/usr/bin/env bash
# Build and run one registered test, leaving <TEST_OUT>/<name>.result
set -u

name=$1
top=${TEST_TOP:-}
srcs=${TEST_SRCS:-}
flags=${TEST_FLAGS:-}
args=${TEST_ARGS:-}
build_jobs=${BUILD_JOBS:-2}
build_groups=${BUILD_GROUPS:-4}
build_timeout=${BUILD_TIMEOUT:-900}
run_timeout=${RUN_TIMEOUT:-300}
if [ -n "${TEST_TIMEOUT:-}" ] && [ "$TEST_TIMEOUT" -gt "$run_timeout" ]; then
  run_timeout=$TEST_TIMEOUT
fi

outdir=${TEST_OUT:-build/test}
build_name=${TEST_BUILD:-$name}
mdir=$outdir/$build_name
log=$outdir/$name.log
result=$outdir/$name.result
mkdir -p "$outdir"
rm -f "$result"

finish() {
  local status=$1 kind=$2 detail=$3
  local listed=""
  if [[ " ${KNOWN_ISSUES:-} " == *" $name "* ]]; then
    listed=" (known issue)"
  fi
  printf '%s\t%s\t%s\n' "$status" "$kind" "$detail" >"$result"
  printf '%-5s %-28s %s%s\n' "$status" "$name" "$detail" "$listed"
  exit 0
}

if [ -z "$top" ] || [ -z "$srcs" ]; then
  finish FAIL build-error "no test of this name is registered"
fi

start=$(date +%s)

# Coverage
# Instrumented builds live in their own TEST_OUT, and every run leaves its
# own data file there for make coverage.
coverage_file=
if [ "${COVERAGE:-0}" = 1 ]; then
  flags="--coverage-line --coverage-user dv/coverage/coverage.vlt $flags"
  coverage_file=$outdir/$name.dat
  rm -f "$coverage_file"
  args="+verilator+coverage+file+$coverage_file $args"
fi

# Build
# The testbench's timing coroutines (the test sequences with their inlined
# tasks) are most of the C++ of a top-level build but little of its run time.
# They are moved to the slow classes, which Verilator compiles without
# optimization, so the model is made here in two steps, not with --binary.
# The fast classes are compiled at -O1, because the harness and design of
# the full-size build took three times as long to compile at Verilator's -Os
# and ran no faster. The test's own -MAKEFLAGS come after and override it.
make_args=(OPT_FAST=-O1)
take_next=0
for flag in $flags; do
  if [ $take_next = 1 ]; then
    make_args+=("$flag")
    take_next=0
  elif [ "$flag" = -MAKEFLAGS ]; then
    take_next=1
  fi
done

# The model's make must not join our jobserver. A build killed by the
# timeout would otherwise take the jobserver's tokens with it.
build_model() {
  local build_start groups remaining
  local -a classes
  build_start=$(date +%s)
  # shellcheck disable=SC2086
  env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL \
    timeout --kill-after=10 "$build_timeout" \
    verilator --main --exe --timing --assert -Wno-fatal \
    --x-assign unique --x-initial unique \
    -Irtl -Idv/include $flags \
    --top-module "$top" $srcs \
    -Mdir "$mdir" --build-jobs "$build_jobs" || return
  groups=$(python3 scripts/verilator_groups.py "$mdir" "V$top" "$build_groups") || return
  mapfile -t classes <<<"$groups"
  remaining=$((build_timeout - $(date +%s) + build_start))
  [ $remaining -gt 0 ] || return 124
  env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL \
    timeout --kill-after=10 "$remaining" \
    make -C "$mdir" -f "V$top.mk" -j "$build_jobs" "${classes[@]}" "${make_args[@]}"
}

# Tests that name one build share it: the first to take the lock builds, the
# others reuse the binary if it was made in this run with the same inputs.
stamp_want=$(printf '%s\n' "${TEST_RUN_ID:-}" "$top" "$srcs" "$flags" | md5sum | cut -d' ' -f1)
exec 9>"$outdir/$build_name.lock"
flock 9
if [ -x "$mdir/V$top" ] && [ "$(cat "$mdir/.stamp" 2>/dev/null)" = "$stamp_want" ]; then
  echo "---- reusing the build in $mdir" >"$log"
  build_rc=0
else
  rm -f "$mdir/.stamp"
  build_model >"$log" 2>&1
  build_rc=$?
  if [ $build_rc -eq 0 ]; then
    echo "$stamp_want" >"$mdir/.stamp"
  fi
fi
flock -u 9
if [ $build_rc -eq 124 ] || [ $build_rc -eq 137 ]; then
  finish FAIL build-timeout "build timed out after ${build_timeout} s, see $log"
elif [ $build_rc -ne 0 ] || [ ! -x "$mdir/V$top" ]; then
  finish FAIL build-error "build error, see $log"
fi

# Run
run_log=$outdir/$name.run.log
# shellcheck disable=SC2086
timeout --kill-after=10 "$run_timeout" \
  "$mdir/V$top" +verilator+rand+reset+2 +verilator+seed+1 $args \
  </dev/null >"$run_log" 2>&1
run_rc=$?
{
  echo "---- run: V$top +verilator+rand+reset+2 +verilator+seed+1 $args"
  cat "$run_log"
  echo "---- exit code $run_rc"
} >>"$log"

seconds=$(($(date +%s) - start))
if [ $run_rc -eq 124 ] || [ $run_rc -eq 137 ]; then
  finish FAIL timeout "timed out after ${run_timeout} s, see $log"
elif [ $run_rc -gt 128 ]; then
  finish FAIL crash "crashed (signal $((run_rc - 128))), see $log"
elif [ $run_rc -ne 0 ]; then
  finish FAIL checks "exit code $run_rc, see $log"
elif grep -q 'TEST FAILED' "$run_log"; then
  finish FAIL checks "TEST FAILED printed, see $log"
elif grep -q '%Error' "$run_log"; then
  finish FAIL checks "%Error printed, see $log"
elif ! grep -q 'TEST PASSED' "$run_log"; then
  finish FAIL checks "no TEST PASSED line, see $log"
fi
finish PASS pass "${seconds} s"
