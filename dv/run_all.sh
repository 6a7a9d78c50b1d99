#!/usr/bin/env bash
# make test: the model's self-check, the unit testbenches, then the top-level list
#
# The unit testbenches run beside the top-level builds; JOBS bounds the
# top-level run, and each unit build takes two more.
set -u
cd "$(dirname "$0")/.."
log_dir=${BUILD_DIR:-build}/logs
mkdir -p "$log_dir"
passed=0
failed=0
blocking=0
units=(test-model test-sequencer test-opbuf test-fma)

for target in "${units[@]}"; do
  make --no-print-directory "$target" > "$log_dir/$target.log" 2>&1 &
  echo $! > "$log_dir/$target.pid"
done

top=$(bash dv/run_tests.sh)
top_status=$?

for target in "${units[@]}"; do
  if wait "$(cat "$log_dir/$target.pid")"; then
    echo "PASS $target"
    passed=$((passed + 1))
  else
    echo "FAIL $target ($log_dir/$target.log)"
    failed=$((failed + 1))
    blocking=$((blocking + 1))
  fi
  rm -f "$log_dir/$target.pid"
done

grep -vE '^[0-9]+ passed, [0-9]+ failed$' <<<"$top"
counts=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' <<<"$top" | tail -1)
if [ -z "$counts" ]; then
  echo "FAIL top-level run printed no summary"
  failed=$((failed + 1))
  blocking=$((blocking + 1))
else
  passed=$((passed + ${counts%% *}))
  rest=${counts#*, }
  failed=$((failed + ${rest%% *}))
  [ $top_status -ne 0 ] && blocking=$((blocking + 1))
fi

echo "$passed passed, $failed failed"
[ $blocking -eq 0 ]
