#!/usr/bin/env bash
# usage: dv/coverage_report.sh [data folder]; COVERAGE_MIN may be set
#
# Reports line and branch coverage per build and merged over every build, and
# the hits of each cp_ cover point. Fails below COVERAGE_MIN percent of lines
# or branches in the merged figure, and on a cover point that no test hit
# unless dv/tests/known_uncovered.txt lists it with its reason.
set -u
cd "$(dirname "$0")/.."

data=${1:-build/tests/coverage}
limit=${COVERAGE_MIN:-90}
cover_source=dv/sva/mpim_cover_checker.sv
known_list=dv/tests/known_uncovered.txt
out=$data/report
rm -rf "$out"
mkdir -p "$out"

files=$(ls "$data"/*.dat 2>/dev/null)
if [ -z "$files" ]; then
  echo "FAIL coverage: no data files in $data"
  exit 1
fi

# the summary lines of verilator_coverage for one set of data files
summary() {
  local name=$1
  shift
  verilator_coverage --write "$out/$name.dat" "$@" || return 1
  verilator_coverage --annotate "$out/$name" --annotate-min 1 "$out/$name.dat" > "$out/$name.txt" || return 1
  for kind in line branch; do
    awk -v kind="$kind" -v name="$name" '$1 == kind && $2 == ":" {
      printf "%s %s %s %s\n", name, kind, $3, $4
    }' "$out/$name.txt"
  done
}

status=0
report=""
for build in full4 intmove4 full intmove; do
  set -- $(grep -E "_${build}_[0-9]+\.dat$" <<<"$files")
  [ $# -eq 0 ] && continue
  report+=$(summary "$build" "$@")$'\n' || status=1
done
report+=$(summary merged $files) || status=1
echo "$report" | sed '/^$/d; s/^/coverage /'

# every merged figure must reach the limit
while read -r name kind percent count; do
  [ "$name" = merged ] || continue
  if awk -v p="${percent%\%}" -v l="$limit" 'BEGIN { exit !(p + 0 < l + 0) }'; then
    echo "FAIL coverage: $kind $percent $count below $limit%"
    status=1
  fi
done <<<"$report"
for kind in line branch; do
  grep -q "^merged $kind " <<<"$report" || {
    echo "FAIL coverage: no $kind figure"
    status=1
  }
done

# cover points: hits summed over instances and builds, keyed by name
points=$(tr '\001\002' '|=' < "$out/merged.dat" | awk -F"'" '/\|t=user\|/ && /\|o=cp_/ {
  match($2, /\|o=cp_[A-Za-z0-9_]*/)
  name = substr($2, RSTART + 3, RLENGTH - 3)
  hits[name] += $3
}
END { for (name in hits) print name, hits[name] }' | sort)
others=$(tr '\001\002' '|=' < "$out/merged.dat" | awk -F"'" '/\|t=user\|/ && !/\|o=cp_/ {
  total++
  if ($3 > 0) hit++
}
END { if (total) print hit + 0, total }')
[ -n "$others" ] && echo "coverage: ${others% *} of ${others#* } unnamed cover statements hit (not checked)"
declared=""
[ -f "$cover_source" ] && declared=$(grep -oE '\bcp_[A-Za-z0-9_]+\s*:\s*cover\b' "$cover_source" |
  grep -oE '^cp_[A-Za-z0-9_]+' | sort -u)

if [ -z "$points" ] && [ -z "$declared" ]; then
  echo "coverage: no cp_ cover points found"
else
  total=$(grep -c . <<<"$points")
  missed=$(awk '$2 == 0 { print $1 }' <<<"$points")
  echo "coverage: $((total - $(grep -c . <<<"$missed"))) of $total cp_ cover points hit"
  for name in $missed; do
    reason=$(awk -v name="$name" '$1 == name { $1 = ""; sub(/^ /, ""); print; exit }' \
      "$known_list" 2>/dev/null)
    if [ -n "$reason" ]; then
      echo "KNOWN cover point $name: no hits ($reason)"
    else
      echo "FAIL cover point $name: no hits"
      status=1
    fi
  done
  for name in $declared; do
    grep -q "^$name " <<<"$points" || {
      echo "FAIL cover point $name: declared in $cover_source but not in the data"
      status=1
    }
  done
fi

echo "annotated sources in $out"
exit $status
