#!/usr/bin/env bash
# Runs each named test target, records pass or fail, honours the known-failure list.
set -u
known_list=dv/known_failures.txt
log_dir=${BUILD:-build}/logs
mkdir -p "$log_dir"
passed=0
failed=0
unexpected=0
for name in "$@"; do
  log="$log_dir/$name.log"
  start=$(date +%s)
  if timeout "${TEST_TIMEOUT:-1200}" make --no-print-directory "test-$name" >"$log" 2>&1 \
     && grep -q "^TEST PASSED" "$log"; then
    result=PASS
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    if grep -q "^$name " "$known_list" 2>/dev/null; then
      result="FAIL (known issue)"
    else
      result=FAIL
      unexpected=$((unexpected + 1))
      tail -n 30 "$log" | sed "s/^/  $name: /"
    fi
  fi
  printf '%-40s %-20s %4ds\n' "$name" "$result" $(( $(date +%s) - start ))
done
if [ $((passed + failed)) -eq 0 ]; then
  echo "no test ran"
  exit 1
fi
echo "$((failed - unexpected)) failing tests are listed known issues"
echo "$passed passed, $failed failed"
[ "$unexpected" -eq 0 ]
