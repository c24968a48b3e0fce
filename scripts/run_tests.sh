#!/usr/bin/env bash
# Runs the named test targets side by side, records pass or fail, honours the known-failure list.
set -u
export BUILD=${BUILD:-build}
export log_dir=$BUILD/logs
export known_list=dv/known_failures.txt
coverage_root=$(realpath -m "$BUILD/coverage")
export coverage_root
mkdir -p "$log_dir"

# A listed test is KNOWN only if its verdict ran to the end and failed exactly
# the checks that its lines name. It is STALE if a named check no longer fails.
judge_listed() {
  local name=$1 status=$2 log=$log_dir/$1.log listed failing
  listed=$(awk -v name="$name" '$1 == name { print $2 }' "$known_list" | sort -u)
  failing=$(sed -n 's/^CHECK FAILED \([^ ]*\) .*/\1/p' "$log" | sort -u)
  if [ "$status" -eq 0 ] && grep -q "^TEST PASSED" "$log"; then
    echo STALE
  elif [ "$status" -eq 124 ] || [ -z "$failing" ]; then
    echo FAIL
  elif [ "$failing" = "$listed" ]; then
    echo KNOWN
  elif [ -z "$(comm -23 <(echo "$failing") <(echo "$listed"))" ]; then
    echo STALE
  else
    echo FAIL
  fi
}
export -f judge_listed

run_one() {
  local name=$1 start result status
  start=$(date +%s)
  rm -rf "${coverage_root:?}/$name"
  timeout "${TEST_TIMEOUT:-2400}" make --no-print-directory "test-$name" JOBS=2 \
    COVERAGE_DIR="$coverage_root/$name" >"$log_dir/$name.log" 2>&1
  status=$?
  if awk -v name="$name" '$1 == name { found = 1 } END { exit !found }' "$known_list"; then
    result=$(judge_listed "$name" "$status")
  elif [ "$status" -eq 0 ] && grep -q "^TEST PASSED" "$log_dir/$name.log"; then
    result=PASS
  else
    result=FAIL
  fi
  echo "$result $(( $(date +%s) - start ))" >"$log_dir/$name.result"
}
export -f run_one

# The venv is shared by every test, so it is made once before they start.
make --no-print-directory venv >/dev/null
for name in "$@"; do rm -f "$log_dir/$name.result"; done
# A test builds with two jobs and then simulates on one, so three tests per four
# cores, rounded up, keep them busy; two cores still run two simulations.
parallel=${TEST_PARALLEL:-$(( ($(nproc) * 3 + 3) / 4 ))}
[ "$parallel" -ge 1 ] || parallel=1
# Run order: the tests that start a shared build, the others, then the tests
# that wait for a shared build
first=()
middle=()
last=()
for name in "$@"; do
  if [[ " ${TESTS_FIRST:-} " == *" $name "* ]]; then
    first+=("$name")
  elif [[ " ${TESTS_LAST:-} " == *" $name "* ]]; then
    last+=("$name")
  else
    middle+=("$name")
  fi
done
order=("${first[@]}" "${middle[@]}" "${last[@]}")
printf '%s\n' "${order[@]}" | xargs -P "$parallel" -I{} bash -c 'run_one {}'

passed=0
failed=0
known=0
for name in "$@"; do
  read -r result seconds <"$log_dir/$name.result" || { result=FAIL; seconds=0; }
  case $result in
    PASS) passed=$((passed + 1)); label=PASS ;;
    KNOWN) failed=$((failed + 1)); known=$((known + 1)); label="FAIL (known issue)" ;;
    STALE) failed=$((failed + 1)); label="FAIL (stale known issue)"
       awk -v name="$name" '$1 == name { print $2 }' "$known_list" | sort -u |
         comm -23 - <(sed -n 's/^CHECK FAILED \([^ ]*\) .*/\1/p' "$log_dir/$name.log" | sort -u) |
         sed "s/^/  $name: listed check passed: /" ;;
    *) failed=$((failed + 1)); label=FAIL
       tail -n 20 "$log_dir/$name.log" | sed "s/^/  $name: /" ;;
  esac
  printf '%-40s %-24s %4ds\n' "$name" "$label" "$seconds"
done
if [ $((passed + failed)) -eq 0 ]; then
  echo "no test ran"
  exit 1
fi
echo "$known of the failing tests are listed known issues in $known_list"
echo "$passed passed, $failed failed"
[ $((failed - known)) -eq 0 ]
