#!/usr/bin/env bash
# Apply each enabled mutant of mutants.tsv to a copy of the tree and run its test.
# These are deliberate test bugs; the product is never changed.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
table="$root/dv/mutants/mutants.tsv"
enabled="$root/dv/mutants/enabled_units.txt"
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT
killed=0
survived=0
failed_build=0

while IFS=$'\t' read -r id unit file line class old new test; do
  [ "$id" = "id" ] && continue
  grep -qx "$unit" "$enabled" || continue
  rm -rf "$work/tree"
  mkdir -p "$work/tree"
  (cd "$root" && git ls-files -z | xargs -0 cp --parents -t "$work/tree")
  current=$(sed -n "${line}p" "$work/tree/$file" | sed 's/^[[:space:]]*//')
  if [ "$current" != "$old" ]; then
    echo "$id: line $file:$line no longer holds the drawn text"
    failed_build=$((failed_build + 1))
    continue
  fi
  python3 - "$work/tree/$file" "$line" "$old" "$new" <<'PY'
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
lines[line - 1] = lines[line - 1].replace(old, new, 1)
open(path, "w").write("\n".join(lines))
PY
  (cd "$work/tree" && BUILD_DIR="$work/build" bash dv/run_tests.sh --only "$test" > "$work/out.txt" 2>&1)
  status=$?
  if grep -q "^BUILD FAILED" "$work/out.txt"; then
    echo "$id: does not build"
    failed_build=$((failed_build + 1))
  elif [ $status -ne 0 ]; then
    echo "$id: killed by $test"
    killed=$((killed + 1))
  else
    echo "$id: SURVIVED $test ($file:$line)"
    survived=$((survived + 1))
  fi
done < "$table"

echo "mutants: $killed killed, $survived survived, $failed_build not built"
echo "$killed passed, $((survived + failed_build)) failed"
[ $survived -eq 0 ] && [ $failed_build -eq 0 ]
