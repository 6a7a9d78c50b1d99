#!/usr/bin/env bash
# usage: dv/run_tests.sh [test list]; BUILD_DIR and JOBS may be set
set -u
cd "$(dirname "$0")/.."

list=${1:-dv/tests/tests.txt}
known=dv/tests/known_issues.txt
build_dir=${BUILD_DIR:-build/tests}
jobs=${JOBS:-$(nproc)}
mkdir -p "$build_dir/logs"

build() {
  local name=$1 defines=()
  rm -f "$build_dir/$name/Vmpim_tb"
  local checkers
  checkers=$(ls dv/sva/*.sv)
  # the integer-and-move build has no floating-point unit to bind to
  if [ "$name" = intmove ]; then
    defines=(+define+MPIM_INTMOVE)
    checkers=$(grep -v mpim_lanes_fma_checker <<<"$checkers")
  fi
  verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --x-initial unique --x-assign unique --timescale 1ns/1ps \
    "${defines[@]}" -f "rtl/mpim_$name.f" dv/models/fakeram7_64x256.sv \
    $checkers \
    dv/tb/mpim_tb_pkg.sv dv/tb/mpim_tb_vault.sv dv/tb/mpim_tb_host.sv \
    dv/tb/mpim_tb_apb.sv dv/tb/mpim_tb.sv \
    $(ls dv/model/*.c | grep -v selftest) \
    -Idv/tb -Idv/model -CFLAGS "-O0 -I$PWD/dv/model" -LDFLAGS -lm \
    -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
    --top-module mpim_tb -Mdir "$build_dir/$name" -o Vmpim_tb -j "$jobs" \
    >"$build_dir/logs/build_$name.log" 2>&1
}

run() {
  local name=$1 seed=$2 build=$3
  shift 3
  local log="$build_dir/logs/${name}_${build}_$seed.log" result
  timeout 1200 "$build_dir/$build/Vmpim_tb" +TEST="$name" +SEED="$seed" \
    +verilator+seed+"$seed" +verilator+rand+reset+2 "$@" >"$log" 2>&1
  local rc=$?
  result=$(grep -m1 -E '^(PASS|FAIL) ' "$log")
  if [ $rc -eq 0 ] && [[ $result == PASS* ]]; then
    echo "PASS $name $build seed $seed"
  else
    echo "FAIL $name $build seed $seed: ${result:-exit code $rc} ($log)"
  fi
}
export -f run
export build_dir

tests=$(grep -vE '^\s*(#|$)' "$list")
for name in $(awk '{print $3}' <<<"$tests" | sort -u); do
  build "$name" || echo "build $name failed, see $build_dir/logs/build_$name.log"
done

results=$(xargs -P "$jobs" -L 1 bash -c 'run "$@"' _ <<<"$tests")

passed=0
failed=0
blocking=0
while read -r line; do
  [ -z "$line" ] && continue
  set -- $line
  if [ "$1" = PASS ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    if grep -qE "^$2 $3 ${5%:}( |$)" "$known" 2>/dev/null; then
      line="$line [known issue]"
    else
      blocking=$((blocking + 1))
    fi
  fi
  echo "$line"
done <<<"$results"
echo "$passed passed, $failed failed"
[ $blocking -eq 0 ]
