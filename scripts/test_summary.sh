#!/usr/bin/env bash
# Tally the results of make test against the known-issues list
set -u

passed=0
failed=0
known_failed=0
known_passed=()
unlisted_failures=()

is_known() {
  [[ " ${KNOWN_ISSUES:-} " == *" $1 "* ]]
}

for name in "$@"; do
  result=${TEST_OUT:-build/test}/$name.result
  if [ -f "$result" ]; then
    status=$(cut -f1 "$result")
  else
    status=FAIL
    printf '%-5s %-28s %s\n' FAIL "$name" "no result written"
  fi

  if [ "$status" = PASS ]; then
    passed=$((passed + 1))
    if is_known "$name"; then
      known_passed+=("$name")
    fi
  elif is_known "$name"; then
    known_failed=$((known_failed + 1))
  else
    failed=$((failed + 1))
    unlisted_failures+=("$name")
  fi
done

# Known issues that name no test or proof
for name in ${KNOWN_ISSUES_UNMATCHED:-}; do
  printf '%-5s %-28s %s\n' FAIL "$name" "named in the known issues, but no test or proof has this name"
  failed=$((failed + 1))
  unlisted_failures+=("$name")
done

echo
if [ ${#unlisted_failures[@]} -gt 0 ]; then
  echo "failed: ${unlisted_failures[*]}"
fi
echo "known issues: $known_failed failed as listed"
for name in "${known_passed[@]}"; do
  echo "known issues: $name passed, so its entry can be removed"
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
