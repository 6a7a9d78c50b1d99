#!/usr/bin/env bash
# Apply each mutant of mutants.tsv whose unit is listed in enabled_units.txt to a
# copy of the tree and run its test there. These are deliberate test bugs; the
# product is never changed. A mutant is killed when its test fails, a cycle
# watchdog included. A build error or a wall-clock time-out is not a kill.
#
# MUTANTS may name the rows to run, for example MUTANTS="M12 M28", and
# MUTANT_CCACHE_DIR another compiler cache for the copies.
# A row's test is a make target of a unit testbench, top: followed by
# top-level tests as in dv/tests/tests.txt but in the order name build seed
# [plusargs], several separated by semicolons, or eqy: followed by the name of
# an equivalence check in this folder that compares the copy with the tree.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
table="$root/dv/mutants/mutants.tsv"
enabled="$root/dv/mutants/enabled_units.txt"
mkdir -p "$root/build"
work=$(mktemp -d "$root/build/mutants.XXXXXX")
trap 'rm -rf "$work"' EXIT
jobs=${JOBS:-$(nproc)}
parallel=$((jobs / 2))
[ "$parallel" -lt 1 ] && parallel=1
export TEST_TIMEOUT=${MUTANT_TIMEOUT:-900}

# each copy compiles the same C++ apart from the mutated module, so every
# copy shares one compiler cache, kept apart from that of make test so that
# its hit rate can be read
export CCACHE_DIR=${MUTANT_CCACHE_DIR:-$root/build/ccache-mutants} CCACHE_BASEDIR=$root
if [ -z "${OBJCACHE+set}" ] && command -v ccache > /dev/null; then
  export OBJCACHE=ccache CCACHE_NOHASHDIR=1
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
fi
[ -n "${OBJCACHE:-}" ] && ccache -z > /dev/null

copy_tree() {
  mkdir -p "$1"
  (cd "$root" && git ls-files -z | xargs -0 cp --parents -t "$1")
}

# a row's top-level tests as lines of a test list
top_list() {
  tr ';' '\n' <<<"${1#top:}" | while read -r name build seed plusargs; do
    [ -n "$name" ] && echo "$name ${seed:-1} $build${plusargs:+ $plusargs}"
  done
}

run_one() {
  local id=$1 unit=$2 file=$3 line=$4 old=$5 new=$6 test=$7
  local tree="$work/$id" began=$SECONDS
  copy_tree "$tree"
  if ! python3 "$root/dv/mutants/apply.py" "$tree/$file" "$line" "$old" "$new"; then
    echo "GONE $id: $file no longer holds the drawn text"
    rm -rf "$tree"
    return
  fi
  local status
  case "$test" in
    eqy:*)
      local config="$tree/${test#eqy:}.eqy"
      sed -e "s|@GOLD@|$root|g" -e "s|@GATE@|$tree|g" "$root/dv/mutants/${test#eqy:}.eqy" > "$config"
      (cd "$tree" && timeout "$TEST_TIMEOUT" eqy -j 2 -d "$tree/eqy" -f "$config" > "$tree/out.txt" 2>&1)
      local proof="" state
      for state in PASS FAIL UNKNOWN TIMEOUT ERROR; do
        [ -e "$tree/eqy/$state" ] && proof=$state
      done
      if [ "$proof" = PASS ]; then
        echo "EQUIVALENT $id: proved by eqy ${test#eqy:} ($((SECONDS - began)) s)"
      elif [ "$proof" = FAIL ]; then
        echo "SURVIVED $id: eqy ${test#eqy:} found a difference ($file:$line)"
      else
        echo "UNPROVED $id: eqy ${test#eqy:} ended with ${proof:-no status} after $((SECONDS - began)) s"
      fi
      rm -rf "$tree"
      return
      ;;
    top:*)
      if grep -qx "${test#top:}" "$work/baseline_failed"; then
        echo "UNTESTED $id: its tests fail without the mutant"
        rm -rf "$tree"
        return
      fi
      top_list "$test" > "$tree/list.txt"
      (cd "$tree" && BUILD_DIR="$tree/build" JOBS=2 bash dv/run_tests.sh list.txt > "$tree/out.txt" 2>&1)
      status=$?
      grep -q "^build .* failed" "$tree/out.txt" && status=255
      # a wall-clock time-out decides nothing, unless another test of the row failed
      if grep -q "wall-clock time-out" "$tree/out.txt" && ! grep "^FAIL" "$tree/out.txt" | grep -vq "wall-clock time-out"; then
        status=254
      fi
      ;;
    *)
      if grep -qx "$test" "$work/baseline_failed"; then
        echo "UNTESTED $id: $test fails without the mutant"
        rm -rf "$tree"
        return
      fi
      (cd "$tree" && make --no-print-directory BUILD_DIR="$tree/build" VERILATOR="$UNIT_VERILATOR" $test \
        > "$tree/out.txt" 2>&1)
      status=$?
      grep -q "Exiting due to\|%Error" "$tree/out.txt" "$tree"/build/unit/*/build*.log 2> /dev/null && status=255
      ;;
  esac
  local took="$((SECONDS - began)) s"
  grep -q "^build .* done in" "$tree/out.txt" && took+=", $(grep -m1 -o 'build .* done in [0-9]* s' "$tree/out.txt")"
  if [ $status -eq 255 ]; then
    echo "NOBUILD $id: does not build"
  elif [ $status -eq 254 ]; then
    echo "TIMEOUT $id: $test ran past $TEST_TIMEOUT s of wall-clock time"
  elif [ $status -ne 0 ]; then
    echo "KILLED $id by $test ($took)"
  else
    echo "SURVIVED $id: $test ($file:$line, $took)"
  fi
  rm -rf "$tree"
}
export -f run_one copy_tree top_list
export root work

rows=$(grep -v '^#' "$table" | tail -n +2 | while IFS=$'\t' read -r id unit file line class old new test; do
  if [ -n "${MUTANTS:-}" ]; then
    grep -qw "$id" <<<"$MUTANTS" || continue
  else
    grep -qx "$unit" "$enabled" || continue
  fi
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$file" "$line" "$old" "$new" "$test"
done)

# Every module that carries a mutant is kept a class of its own and the C++
# files are not grouped, so that a copy recompiles little more than its mutated
# module and takes the rest from the cache that the baseline filled. The
# precompiled header is not used, because its file differs from copy to copy
# and every file that includes it would miss the cache. Unit testbenches get
# the same options through VERILATOR.
{
  echo '`verilator_config'
  awk -F'\t' '$7 !~ /^eqy:/ { print $3 }' <<<"$rows" | sort -u | while read -r file; do
    echo "no_inline -module \"$(basename "$file" .sv)\""
  done
} > "$work/separate.vlt"
export BUILD_OPTS="--output-groups 0 -MAKEFLAGS VK_PCH_I_FAST= -MAKEFLAGS VK_PCH_I_SLOW= $work/separate.vlt"
export UNIT_VERILATOR="verilator $BUILD_OPTS"

# A unit row's target must pass on the unchanged tree, or its row decides
# nothing. These baselines run beside that of the top-level tests.
unit_tests=$(cut -f7 <<<"$rows" | grep -vE '^(top|eqy):' | sort -u)
: > "$work/unit_baseline"
if [ -n "$unit_tests" ]; then
  copy_tree "$work/unit_base"
  while read -r test; do
    if (cd "$work/unit_base" && make --no-print-directory BUILD_DIR="$work/unit_base/build" \
      VERILATOR="$UNIT_VERILATOR" $test > "$work/unit_base/out.txt" 2>&1); then
      echo "PASS $test"
    else
      echo "FAIL $test"
    fi
  done <<<"$unit_tests" > "$work/unit_baseline" &
  unit_pid=$!
fi

# the top-level tests must pass on the unchanged tree first, which also fills the cache
top_tests=$(cut -f7 <<<"$rows" | grep '^top:' | sort -u)
baseline=""
: > "$work/baseline_failed"
if [ -n "$top_tests" ]; then
  copy_tree "$work/base"
  while read -r test; do
    top_list "$test"
  done <<<"$top_tests" | sort -u > "$work/base/list.txt"
  (cd "$work/base" && BUILD_DIR="$work/base/build" JOBS=$jobs bash dv/run_tests.sh list.txt > "$work/base/out.txt" 2>&1)
  while read -r test; do
    top_list "$test" | while read -r name seed build _; do
      grep -q "^PASS $name $build seed $seed$" "$work/base/out.txt" || { echo "${test#top:}"; break; }
    done
  done <<<"$top_tests" > "$work/baseline_failed"
  baseline=$(grep -v "passed, [0-9]* failed$" "$work/base/out.txt" | sed 's/^/baseline: /')
  rm -rf "$work/base"
fi
if [ -n "$unit_tests" ]; then
  wait "$unit_pid"
  rm -rf "$work/unit_base"
  grep '^FAIL ' "$work/unit_baseline" | cut -d' ' -f2- >> "$work/baseline_failed"
  baseline+="${baseline:+$'\n'}$(sed 's/^/baseline: /' "$work/unit_baseline")"
fi

results=$(tr '\t' '\0' <<<"$rows" | tr '\n' '\0' | xargs -0 -n 7 -P "$parallel" bash -c 'run_one "$@"' _)
# a survivor named in a list gets that list's label and reason: waived (two at most)
# passes, known still fails the run until a test kills it or a proof covers it
relabel() {
  local list=$1 label=$2 id reason
  [ -f "$list" ] || return 0
  while IFS=$'\t' read -r id reason; do
    [[ $id == M[0-9]* ]] || continue
    results=$(sed "s|^SURVIVED $id:\(.*\)|$label $id:\1 [$reason]|" <<<"$results")
  done < "$list"
}
relabel "$root/dv/mutants/waived.tsv" WAIVED
relabel "$root/dv/mutants/known_survivors.tsv" KNOWN
[ -n "$baseline" ] && echo "$baseline"
echo "$results" | sort
killed=$(grep -c '^KILLED' <<<"$results")
proved=$(grep -c '^EQUIVALENT' <<<"$results")
waived=$(grep -c '^WAIVED' <<<"$results")
others=$(grep -cE '^(SURVIVED|NOBUILD|GONE|TIMEOUT|UNTESTED|UNPROVED)' <<<"$results")
if [ "$waived" -gt 2 ]; then
  echo "FAIL more than two survivors waived"
  others=$((others + waived - 2))
fi
known_count=$(grep -c '^KNOWN' <<<"$results")
if [ -n "${OBJCACHE:-}" ]; then
  echo "compiler cache: $(ccache -s | grep -m2 -E '^ *(Hits|Misses):' | tr -s ' ' | tr '\n' ' ')"
fi
echo "$killed killed, $proved proved equivalent, $waived waived, $known_count known survivors"
echo "$((killed + proved)) passed, $((others + known_count)) failed"
[ $((others + known_count)) -eq 0 ]
