#!/usr/bin/env bash
# usage: syn/run.sh <module> [file list], for example syn/run.sh mpim_lanes
# MPIM_PARAMS="NumPorts=4" overrides top parameters, MPIM_VARIANT=intmove puts the
# results under build/synth/intmove, MPIM_UNITS="mpim_fetch intmove/mpim_lanes ..."
# takes those units from their own earlier runs, MPIM_ABC_FAST=1 maps in one abc
# pass, MPIM_TIME_ONLY=1 times the netlist of the last run again
set -euo pipefail

top=${1:?module name}
cd "$(dirname "$0")/.."

if [ $# -ge 2 ]; then
  filelist=$2
elif [ "$top" = mpim_intmove ]; then
  filelist=rtl/mpim_intmove.f
else
  filelist=rtl/mpim_full.f
fi

: "${FLOW_HOME:?set FLOW_HOME to the OpenROAD flow directory}"
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
libs="$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  $lib_dir/fakeram7_64x256.lib"

out=build/synth/${MPIM_VARIANT:+$MPIM_VARIANT/}$top
mkdir -p "$out"

export MPIM_TOP=$top
export MPIM_OUT=$out
export MPIM_FILELIST=$filelist
export MPIM_UNIT_NETLISTS=
for unit in ${MPIM_UNITS:-}; do
  MPIM_UNIT_NETLISTS="$MPIM_UNIT_NETLISTS build/synth/$unit/netlist.v"
done
export MPIM_PARAMS=${MPIM_PARAMS:-}
export MPIM_ABC_FAST=${MPIM_ABC_FAST:-}

export MPIM_SDC=syn/mpim.sdc
export MPIM_PERIOD=$(awk '$1 == "set" && $2 == "clock_period" {print $3}' syn/mpim.sdc)
export MPIM_LIBS=$(echo $libs)
export MPIM_DFF_LIB=$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib

# abc hangs when its temporary files cannot go to /tmp
export TMPDIR=/tmp

if [ -z "${MPIM_TIME_ONLY:-}" ]; then
  /usr/bin/time -f "%e s, %M kB" -o "$out/synth_usage.txt" yosys -q -l "$out/synth.log" -c syn/synth.tcl
fi
/usr/bin/time -f "%e s, %M kB" -o "$out/sta_usage.txt" sta -no_init -no_splash -exit syn/sta.tcl \
  > "$out/sta.log" 2>&1

# port list of the netlist, for the runs that take this one as a unit
awk '/^module / { header = 1 }
  header { print; if (/\);$/) header = 0; next }
  /^ *(input|output|inout) / { print }
  /^endmodule/ { print; exit }' "$out/netlist.v" > "$out/ports.v"

# cells and area, adding the units taken from earlier runs once per instance
awk -v units="${MPIM_UNITS:-}" '
  FNR == 1 { file++ }
  file <= split(units, unit_list) {
    name = unit_list[file]
    sub(/.*\//, "", name)
    unit_cells[name] = $1
    unit_area[name] = $2
    next
  }
  / cells$/ { cells = $1 }
  /Chip area for/ { area = $NF }
  $NF in unit_cells { extra_cells += $1 * (unit_cells[$NF] - 1); extra_area += $1 * unit_area[$NF] }
  END { printf "%d %.1f\n", cells + extra_cells, area + extra_area }
' $(for unit in ${MPIM_UNITS:-}; do echo build/synth/$unit/area.txt; done) "$out/stat.txt" > "$out/area.txt"
echo "$out: $(cut -d' ' -f1 "$out/area.txt") cells, $(cut -d' ' -f2 "$out/area.txt") um2"
echo "synthesis $(cat "$out/synth_usage.txt"), timing $(cat "$out/sta_usage.txt")"
cat "$out/timing.txt"
