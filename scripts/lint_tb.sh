#!/usr/bin/env bash
# slang over one test's harness: testbench, bound checkers and the RTL it uses
set -u

name=$1
top=${TEST_TOP:-}
srcs=${TEST_SRCS:-}
flags=${TEST_FLAGS:-}
shared=${LINT_SHARED:-}

logdir=${BUILD_DIR:-build}/lint
log=$logdir/tb-$name.log
mkdir -p "$logdir"

if [ -z "$top" ] || [ -z "$srcs" ]; then
  echo "FAIL  lint tb $name, no test of this name is registered"
  exit 1
fi

# Keep the flags slang shares with Verilator: parameters, defines, includes
options=(-Irtl)
[ -d dv/include ] && options+=(-Idv/include)
for flag in $flags; do
  case $flag in
    -G* | -D* | -I* | +incdir+* | +define+*) options+=("$flag") ;;
  esac
done

label=$name
if [ -n "$shared" ]; then
  label="$name, and on the same harness $(wc -w <<<"$shared") more: $shared"
fi

# shellcheck disable=SC2086
if slang -Werror --error-limit 0 "${options[@]}" --top "$top" $srcs >"$log" 2>&1; then
  echo "PASS  lint tb $label"
else
  echo "FAIL  lint tb $label, see $log"
  { python3 scripts/lint_summary.py "$log" | grep . || tail -n 5 "$log"; } |
      head -n 10 | sed 's/^/      /'
  exit 1
fi
