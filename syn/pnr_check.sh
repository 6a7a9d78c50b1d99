#!/usr/bin/env bash
# usage: syn/pnr_check.sh <flow work dir> <unit> <variant>
set -euo pipefail

work=${1:?flow work dir}
unit=${2:?unit}
variant=${3:?variant}
logs=$work/logs/asap7/$unit/$variant
reports=$work/reports/asap7/$unit/$variant

for file in "$reports/mpim_signoff.txt" "$logs/5_2_route.json"; do
  if [ ! -s "$file" ]; then
    echo "FAIL $unit $variant: missing $file"
    exit 1
  fi
done

metric() {
  local value
  value=$(sed -n "s/^[[:space:]]*\"$2\": \([-0-9.e+]*\),\?$/\1/p" "$1" | tail -1)
  if [ -z "$value" ]; then
    echo "FAIL $unit $variant: no $2 in $1" >&2
    return 1
  fi
  echo "$value"
}

drc=$(metric "$logs/5_2_route.json" detailedroute__route__drc_errors)

# wall time summed over the stages, and the largest peak memory of one stage
usage=$(cat "$logs"/[1-6]_*.log | awk '
  /^Elapsed time: / {
    time = $3
    sub(/\[.*/, "", time)
    count = split(time, part, ":")
    seconds += part[count] + 60 * part[count - 1] + (count == 3 ? 3600 * part[1] : 0)
    memory = $NF
    sub(/KB$/, "", memory)
    if (memory + 0 > peak) {
      peak = memory + 0
    }
    stages++
  }
  END {
    if (stages == 0) {
      exit 1
    }
    printf "%d stages, %.0f min, peak %.1f GB\n", stages, seconds / 60, peak / 1048576
  }') || {
  echo "FAIL $unit $variant: no stage times in $logs"
  exit 1
}

echo "flow: $usage"

# every line of the signoff report must parse, and every corner must be there
awk -v unit="$unit" -v variant="$variant" -v drc="$drc" '
  $1 ~ /^(WC|BC)$/ && $2 ~ /^(setup|hold)$/ && NF == 3 && $3 ~ /^-?[0-9]+\.[0-9]+$/ {
    slack[$1 " " $2] = $3
    next
  }
  $1 ~ /^(unrouted|cells|area)$/ && NF == 2 && $2 ~ /^[0-9]+(\.[0-9]+)?$/ {
    figure[$1] = $2
    next
  }
  {
    printf "FAIL %s %s: cannot parse \"%s\"\n", unit, variant, $0
    bad = 1
  }
  END {
    if (bad) {
      exit 1
    }
    if (!("unrouted" in figure) || !("cells" in figure) || !("area" in figure)) {
      print "FAIL: no unrouted net count, cell count or area"
      exit 1
    }
    unrouted = figure["unrouted"]
    printf "%s %s: %d cells, %.1f um2, %d DRC, %d unrouted\n", unit, variant, figure["cells"], figure["area"], drc, unrouted
    split("WC setup,WC hold,BC setup,BC hold", checks, ",")
    for (i = 1; i <= 4; i++) {
      if (!(checks[i] in slack)) {
        printf "FAIL: no %s slack\n", checks[i]
        exit 1
      }
      printf "  %s slack %s ps\n", checks[i], slack[checks[i]]
      if (slack[checks[i]] < 0) {
        fail = 1
      }
    }
    if (fail || drc > 0 || unrouted > 0) {
      print "FAIL"
      exit 1
    }
    print "PASS"
  }
' "$reports/mpim_signoff.txt"
