#!/usr/bin/env bash
# usage: syn/elab.sh full|intmove; BUILD_DIR and YOSYS may be set
set -u
cd "$(dirname "$0")/.."

build=$1
top=mpim_$build
yosys=${YOSYS:-yosys}
out=${BUILD_DIR:-build}/elab
sources="-f rtl/$top.f dv/models/fakeram7_64x256.sv"
mkdir -p "$out"

# Yosys keeps every instance as a module of its own, and 32 equal copies of these
# took most of the run. They are read as black boxes in the block, then each
# parameter set that their instances carry is read once on its own.
once="mpim_vault_port mpim_opbuf_bank mpim_lanes_fma mpim_fetch_reads mpim_wb_sender"

# the block
{
  echo "read_slang --keep-hierarchy $sources --top $top$(printf ' --blackboxed-module %s' $once)"
  echo "hierarchy -check -top $top"
  echo "script syn/elab.ys"
  echo "tee -q -o $out/${build}_cells.txt dump$(printf ' t:%s' $once)"
  echo "stat -top $top"
} > "$out/$build.ys"
$yosys -q -l "$out/$build.log" -s "$out/$build.ys" || exit 1

# parameter sets of the black boxes, one line each: module name=value ...
sets=$(awk '
  $1 == "cell" { if (line != "") print line; line = substr($2, 2) }
  $1 == "parameter" && line != "" { line = line " " substr($2, 2) "=" $3 }
  $1 == "end" && line != "" { print line; line = "" }
  END { if (line != "") print line }' "$out/${build}_cells.txt" | sort -u)
if [ -z "$sets" ]; then
  echo "no instance of $once in $top"
  exit 1
fi

# only header parameters can be set from outside, and the local ones follow
{
  while read -r module assignments; do
    header=$(awk -v name="$module" '
      $1 == "module" && $2 == name { inside = 1 }
      inside && /^\) \(/ { exit }
      inside && $1 == "parameter" { sub(/ *=.*/, ""); print $NF }' "rtl/$module.sv")
    options=""
    for assignment in $assignments; do
      name=${assignment%%=*}
      value=${assignment#*=}
      grep -qx "$name" <<<"$header" || continue
      if [[ $value =~ ^[0-9]+$ ]]; then
        options+=" -G$name=$value"
      elif [[ $value =~ ^([0-9]+)\'([01]+)$ ]]; then
        options+=" -G$name=${BASH_REMATCH[1]}'b${BASH_REMATCH[2]}"
      else
        echo "parameter $name of $module has a value that cannot be passed: $value" >&2
        exit 1
      fi
    done
    echo "design -reset"
    echo "read_slang --keep-hierarchy $sources --top $module$options"
    echo "hierarchy -check -top $module"
    echo "script syn/elab.ys"
  done <<<"$sets"
} > "$out/${build}_once.ys" || exit 1
cut -d' ' -f1 <<<"$sets" | uniq -c | awk '{ printf "%s read once for %d parameter set(s)\n", $2, $1 }'
$yosys -q -l "$out/${build}_once.log" -s "$out/${build}_once.ys"
