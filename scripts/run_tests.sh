#!/usr/bin/env bash
# Runs the named test targets side by side, records pass or fail, honours the known-failure list.
set -u
export BUILD=${BUILD:-build}
export log_dir=$BUILD/logs
export known_list=dv/known_failures.txt
coverage_root=$(realpath -m "$BUILD/coverage")
export coverage_root
mkdir -p "$log_dir"

run_one() {
  local name=$1 start result
  start=$(date +%s)
  rm -rf "${coverage_root:?}/$name"
  if timeout "${TEST_TIMEOUT:-2400}" make --no-print-directory "test-$name" JOBS=2 \
       COVERAGE_DIR="$coverage_root/$name" \
       >"$log_dir/$name.log" 2>&1 && grep -q "^TEST PASSED" "$log_dir/$name.log"; then
    result=PASS
  elif grep -q "^$name " "$known_list"; then
    result=KNOWN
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
    *) failed=$((failed + 1)); label=FAIL
       tail -n 20 "$log_dir/$name.log" | sed "s/^/  $name: /" ;;
  esac
  printf '%-40s %-20s %4ds\n' "$name" "$label" "$seconds"
done
if [ $((passed + failed)) -eq 0 ]; then
  echo "no test ran"
  exit 1
fi
echo "$known of the failing tests are listed known issues in $known_list"
echo "$passed passed, $failed failed"
[ $((failed - known)) -eq 0 ]
