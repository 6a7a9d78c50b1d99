#!/usr/bin/env bash
# usage: dv/formal/run_formal.sh [harness:task ...]; BUILD_DIR, FORMAL_JOBS and FORMAL_TIMEOUT may be set
set -u
cd "$(dirname "$0")/../.."

root=$PWD
work=${BUILD_DIR:-build}/formal
jobs=${FORMAL_JOBS:-2}
limit=${FORMAL_TIMEOUT:-900}
mkdir -p "$work"
work=$(cd "$work" && pwd)

# absolute file list, so that sby can run from its own folder
sed "s|^|$root/|" rtl/mpim_full.f >"$work/rtl.f"

# the engine harness does not reach the depth of a complete command in CI's time, so it runs
# only when its tasks are named
harnesses="sequencer vault_port engine"
default_harnesses="sequencer vault_port"

# the engine harness has its own lanes, vault slaves and scoreboard
harness_files() {
  case $1 in
    engine) echo lanes_formal vault_slave_formal engine_scoreboard_formal engine_formal ;;
    *) echo "$1_formal" ;;
  esac
}

for harness in $harnesses; do
  files=""
  for name in $(harness_files "$harness"); do
    files="$files $root/dv/formal/mpim_$name.sv"
  done
  sed -e "s|@RTL_F@|$work/rtl.f|" -e "s|@HARNESS@|${files# }|" \
    "dv/formal/mpim_$harness.sby" >"$work/$harness.sby"
done

if [ $# -gt 0 ]; then
  runs="$*"
else
  runs=""
  for harness in $default_harnesses; do
    for task in $(sed -n '/^\[tasks\]/,/^\[/p' "dv/formal/mpim_$harness.sby" | grep -vE '^\[|^\s*$'); do
      runs="$runs $harness:$task"
    done
  done
fi

run() {
  local harness=${1%%:*} task=${1#*:} dir status code
  dir="$work/${harness}_$task"
  rm -rf "$dir"
  timeout "$limit" sby -f -d "$dir" "$work/$harness.sby" "$task" >"$dir.log" 2>&1
  code=$?
  status=$(grep -oE 'DONE \((PASS|FAIL|UNKNOWN|TIMEOUT|ERROR)' "$dir.log" | tail -1 | cut -d'(' -f2)

  # a task that expects a failure ends with FAIL and exit code 0
  if [ -n "$status" ] && [ "$code" -eq 0 ]; then
    echo "PASS $harness $task"
  else
    echo "FAIL $harness $task: ${status:-no result} ($dir.log)"
  fi
}
export -f run
export work limit

results=$(printf '%s\n' $runs | xargs -P "$jobs" -I{} bash -c 'run {}')
echo "$results"
failed=$(grep -c '^FAIL' <<<"$results")
echo "$(grep -c '^PASS' <<<"$results") passed, $failed failed"
[ "$failed" -eq 0 ]
