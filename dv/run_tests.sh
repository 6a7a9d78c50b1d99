#!/usr/bin/env bash
# usage: dv/run_tests.sh [test list]; BUILD_DIR, JOBS, TEST_TIMEOUT, TIER, COVERAGE,
# FULL_SIZE_OPT and BUILD_OPTS (more Verilator options) may be set
#
# COVERAGE names the builds to instrument for line, branch and cover-point
# coverage (1 for all); each run of such a build leaves its own data file.
#
# builds: full and intmove at the shipped size, full4 and intmove4 at four
# ports and four commands (the formal size). A build is reused while its inputs
# and command line are unchanged.
set -u
cd "$(dirname "$0")/.."

list=${1:-dv/tests/tests.txt}
known=dv/tests/known_issues.txt
build_dir=${BUILD_DIR:-build/tests}
jobs=${JOBS:-$(nproc)}
test_timeout=${TEST_TIMEOUT:-2400}
mkdir -p "$build_dir/logs" "$build_dir/coverage"
rm -f "$build_dir"/coverage/*.dat

# a compiler cache, when installed, serves rebuilds and the mutant copies
if [ -z "${OBJCACHE+set}" ] && command -v ccache > /dev/null; then
  export OBJCACHE=ccache
fi
if [ -n "${OBJCACHE:-}" ]; then
  export CCACHE_DIR=${CCACHE_DIR:-$PWD/build/ccache} CCACHE_BASEDIR=${CCACHE_BASEDIR:-$PWD}
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
  export CCACHE_NOHASHDIR=1 CCACHE_MAXSIZE=${CCACHE_MAXSIZE:-8G}
fi

tb_sources=(dv/tb/mpim_tb_pkg.sv dv/tb/mpim_tb_vault.sv dv/tb/mpim_tb_host.sv
  dv/tb/mpim_tb_apb.sv dv/tb/mpim_tb.sv)

covered() {
  [ "${COVERAGE:-}" = 1 ] || grep -qw -- "$1" <<<"${COVERAGE:-}"
}

build() {
  local name=$1 build_jobs=$2 variant=${1%4} defines=() checkers sources
  case "$name" in
    full | intmove | full4 | intmove4) ;;
    *)
      echo "unknown build $name"
      return 1
      ;;
  esac
  checkers=$(ls dv/sva/*.sv)

  # the integer-and-move build has no floating-point unit to bind to
  if [ "$variant" = intmove ]; then
    defines+=(+define+MPIM_INTMOVE)
    checkers=$(grep -v mpim_lanes_fma_checker <<<"$checkers")
  fi
  [ "$variant" != "$name" ] && defines+=(+define+MPIM_TB_SMALL)
  local coverage=()
  covered "$name" && coverage=(--coverage-line --coverage-user dv/tb/mpim_coverage.vlt)

  # FULL_SIZE_OPT=-O1 optimizes the evaluation code of the full-size builds,
  # which costs about three times the compile time and runs about five times
  # faster; construction code stays unoptimized in every build
  local opt=-O0
  [ "$variant" = "$name" ] && opt=${FULL_SIZE_OPT:--O0}

  local command=(verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style
    --x-initial unique --x-assign unique --timescale 1ns/1ps "${coverage[@]}"
    "${defines[@]}" -f "rtl/mpim_$variant.f" dv/models/fakeram7_64x256.sv
    dv/tb/mpim_tb.vlt $checkers "${tb_sources[@]}"
    $(ls dv/model/*.c | grep -v selftest)
    -Idv/tb -Idv/model -CFLAGS "-I$PWD/dv/model" -LDFLAGS -lm
    -MAKEFLAGS "OPT_FAST=$opt OPT_SLOW=-O0 OPT_GLOBAL=$opt"
    ${BUILD_OPTS:-} --top-module mpim_tb -Mdir "$build_dir/$name" -o Vmpim_tb -j "$build_jobs")

  # the stamp covers every file the build reads, and the command line
  sources=$(cat "rtl/mpim_$variant.f"; echo dv/models/fakeram7_64x256.sv;
    echo "$checkers"; printf '%s\n' "${tb_sources[@]}" dv/tb/*.svh dv/tb/*.vlt dv/model/*)
  local stamp
  stamp=$( (echo "${command[*]}"; cat $sources) | sha256sum | cut -d' ' -f1)
  if [ -x "$build_dir/$name/Vmpim_tb" ] && [ "$(cat "$build_dir/$name/stamp" 2>/dev/null)" = "$stamp" ]; then
    echo "build $name reused"
    return 0
  fi

  rm -f "$build_dir/$name/Vmpim_tb" "$build_dir/$name/stamp"
  local start=$SECONDS
  if "${command[@]}" >"$build_dir/logs/build_$name.log" 2>&1 && [ -x "$build_dir/$name/Vmpim_tb" ]; then
    echo "$stamp" >"$build_dir/$name/stamp"
    echo "build $name done in $((SECONDS - start)) s"
  else
    echo "build $name failed, see $build_dir/logs/build_$name.log"
    return 1
  fi
}

# a known issue as the failure it expects and the fixed part of the first error, tab separated
known_entry() {
  awk -F'|' -v name="$1" -v build="$2" -v seed="$3" '
    /^#/ { next }
    {
      split($1, key, " ")
      if (key[1] != name || key[2] != build || key[3] != seed) next
      for (i = 2; i <= 3; i++) gsub(/^ +| +$/, "", $i)
      print $2 "\t" $3
      exit
    }' "$known"
}

# the listed failure is matched only by the same FAIL line and first error, after a normal
# end of the simulation with no assertion message
known_match() {
  local name=$1 seed=$2 log=$3 rc=$4 result=$5 expected=$6 first_error=$7 got first
  [ $rc -eq 0 ] && [[ $result == "FAIL $name seed $seed: "* ]] || return 1
  got=${result#"FAIL $name seed $seed: "}
  [ "$got" = "$expected" ] || [[ $got == "$expected "* ]] || return 1
  first=$(grep -m1 -E '^[0-9]+: error: ' "$log")
  [[ $first == *"$first_error"* ]] || return 1
  ! grep -qE '^%Error|Assertion failed' "$log"
}

run() {
  local name=$1 seed=$2 build=$3
  shift 3
  local log="$build_dir/logs/${name}_${build}_$seed.log" result entry expected first_error tag
  local coverage=()
  covered "$build" && coverage=(+verilator+coverage+file+"$build_dir/coverage/${name}_${build}_$seed.dat")
  if [ ! -x "$build_dir/$build/Vmpim_tb" ]; then
    echo "FAIL $name $build seed $seed: build $build missing"
    return
  fi
  timeout "$test_timeout" "$build_dir/$build/Vmpim_tb" +TEST="$name" +SEED="$seed" \
    +verilator+seed+"$seed" +verilator+rand+reset+2 "${coverage[@]}" "$@" >"$log" 2>&1
  local rc=$?
  result=$(grep -m1 -E '^(PASS|FAIL) ' "$log")
  entry=$(known_entry "$name" "$build" "$seed")
  IFS=$'\t' read -r expected first_error <<<"$entry"

  if [ $rc -eq 0 ] && [[ $result == PASS* ]]; then
    if [ -n "$entry" ]; then
      echo "FAIL $name $build seed $seed: passes, but $known still lists it"
    else
      echo "PASS $name $build seed $seed"
    fi
    return
  fi

  if [ -z "$entry" ]; then
    tag=""
  elif [ "$expected" = "?" ]; then
    tag=" [known issue whose failure is not recorded]"
  elif known_match "$name" "$seed" "$log" "$rc" "$result" "$expected" "$first_error"; then
    tag=" [known issue]"
  else
    tag=" [not the known failure: $expected, \"$first_error\"]"
  fi
  if [ $rc -eq 124 ]; then
    echo "FAIL $name $build seed $seed: wall-clock time-out after $test_timeout s ($log)$tag"
  else
    echo "FAIL $name $build seed $seed: ${result:-exit code $rc} ($log)$tag"
  fi
}
export -f run covered known_entry known_match
export build_dir test_timeout known COVERAGE

# a line is name seed build [tier] [plusargs]; the tier is ci (the default,
# run by make test) or full (make test-full only). TIER=ci keeps the ci lines.
# xargs -L would join a line that ends in a blank to the next one.
tests=$(grep -vE '^\s*(#|$)' "$list" | awk -v want="${TIER:-}" '
  NF < 3 || $2 !~ /^[0-9]+$/ {
    print "unparsed line in the test list: " $0 > "/dev/stderr"
    bad = 1
    next
  }
  {
    tier = "ci"
    first = 4
    if (NF >= 4 && $4 !~ /^\+/) {
      tier = $4
      first = 5
    }
    if (tier != "ci" && tier != "full") {
      print "unknown tier " tier " in: " $0 > "/dev/stderr"
      bad = 1
      next
    }
    if (want != "" && tier != want) next
    line = $1 " " $2 " " $3
    for (i = first; i <= NF; i++) line = line " " $i
    print line
  }
  END { exit bad }') || {
  echo "0 passed, 1 failed"
  exit 1
}
if [ -z "$tests" ]; then
  echo "no tests in $list${TIER:+ for tier $TIER}"
  echo "0 passed, 1 failed"
  exit 1
fi
builds=$(awk '{print $3}' <<<"$tests" | sort -u)

# every build at once, sharing the jobs; a build's tests start when it is
# done, beside the builds still running
count=$(wc -w <<<"$builds")
per_build=$(((jobs + count - 1) / count))
for name in $builds; do
  {
    build "$name" "$per_build"
    awk -v build="$name" '$3 == build' <<<"$tests" |
      xargs -P "$jobs" -L 1 bash -c 'run "$@"' _ >"$build_dir/logs/results_$name.txt"
  } &
done
wait

results=$(for name in $builds; do cat "$build_dir/logs/results_$name.txt"; done)

passed=0
failed=0
blocking=0
while read -r line; do
  [ -z "$line" ] && continue
  if [[ $line == PASS* ]]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    [[ $line == *" [known issue]" ]] || blocking=$((blocking + 1))
  fi
  echo "$line"
done <<<"$results"
echo "$passed passed, $failed failed"
[ $blocking -eq 0 ]
