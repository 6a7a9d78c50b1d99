#!/usr/bin/env bash
# Apply each mutant of mutants.tsv whose unit is listed in enabled_units.txt to a
# copy of the tree and run its test there. These are deliberate test bugs; the
# product is never changed. A mutant is killed when its test fails.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
table="$root/dv/mutants/mutants.tsv"
enabled="$root/dv/mutants/enabled_units.txt"
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT
jobs=${JOBS:-$(nproc)}

run_one() {
  local id=$1 unit=$2 file=$3 line=$4 old=$5 new=$6 test=$7
  local tree="$work/$id"
  mkdir -p "$tree"
  (cd "$root" && git ls-files -z | xargs -0 cp --parents -t "$tree")
  if ! python3 "$root/dv/mutants/apply.py" "$tree/$file" "$line" "$old" "$new"; then
    echo "GONE $id: $file no longer holds the drawn text"
    return
  fi
  local status
  case "$test" in
    top:*)
      set -- ${test#top:}
      echo "$1 ${3:-1} $2" > "$tree/list.txt"
      (cd "$tree" && BUILD_DIR="$tree/build" JOBS=2 bash dv/run_tests.sh list.txt > "$tree/out.txt" 2>&1)
      status=$?
      grep -q "^build .* failed" "$tree/out.txt" && status=255
      ;;
    *)
      (cd "$tree" && make --no-print-directory BUILD_DIR="$tree/build" $test > "$tree/out.txt" 2>&1)
      status=$?
      grep -q "Exiting due to\|%Error" "$tree/out.txt" "$tree"/build/unit/*/build*.log 2>/dev/null && status=255
      ;;
  esac
  if [ $status -eq 255 ]; then
    echo "NOBUILD $id: does not build"
  elif [ $status -ne 0 ]; then
    echo "KILLED $id by $test"
  else
    echo "SURVIVED $id: $test ($file:$line)"
  fi
  rm -rf "$tree"
}
export -f run_one
export root work

results=$(grep -v '^#' "$table" | tail -n +2 | while IFS=$'\t' read -r id unit file line class old new test; do
  grep -qx "$unit" "$enabled" && printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$unit" "$file" "$line" "$old" "$new" "$test"
done | xargs -0 -n 7 -P "$jobs" bash -c 'run_one "$@"' _)
echo "$results" | sort
killed=$(grep -c '^KILLED' <<<"$results")
others=$(grep -cE '^(SURVIVED|NOBUILD|GONE)' <<<"$results")
echo "$killed passed, $others failed"
[ "$others" -eq 0 ]
