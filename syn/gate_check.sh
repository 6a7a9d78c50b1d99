#!/usr/bin/env bash
# usage: syn/gate_check.sh [test seed [plusargs]], default copy 2 +VAULT_STALL=40
# runs on the netlist that make synth-gate leaves in build/synth/gate4/mpim_intmove
set -euo pipefail
cd "$(dirname "$0")/.."

: "${FLOW_HOME:?set FLOW_HOME to the OpenROAD flow directory}"
if [ $# -eq 0 ]; then
  set -- copy 2 +VAULT_STALL=40
fi
test=${1:?test name}
seed=${2:?seed}
shift 2
plusargs=("$@")

synth=build/synth/gate4/mpim_intmove
out=build/gate
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
mkdir -p "$out"

for file in "$synth/netlist.v" "$synth/ports.v"; do
  if [ ! -s "$file" ]; then
    echo "FAIL: $file missing, run make synth-gate first"
    exit 1
  fi
done

# ports, instance and checks of the reset testbench
awk '
  $1 != "input" && $1 != "output" { next }
  {
    name = $NF
    sub(/;$/, "", name)
    range = (NF == 3) ? $2 " " : ""
    if ($1 == "input") {
      if (name != "clk_i" && name != "rst_ni") {
        declarations = declarations "  reg " range name ";\n"
        idle = idle "      " name " = 0;\n"
      }
    } else {
      declarations = declarations "  wire " range name ";\n"
      if (name ~ /(valid|ready)(_o)?$/ || name == "pslverr" || name == "irq_o") {
        checks = checks "      if ((^" name ") === 1'"'"'bx) begin\n" \
          "        $display(\"cycle %0d: " name " unknown\", cycle);\n" \
          "        errors = errors + 1;\n      end\n"
        controls++
      }
    }
    connections = connections (connections == "" ? "" : ",\n") "    ." name "(" name ")"
  }
  END {
    if (controls == 0) {
      print "no control outputs found" > "/dev/stderr"
      exit 1
    }
    printf "%s\n", declarations
    printf "  mpim_intmove dut (\n%s\n  );\n\n", connections
    printf "  task idle_inputs;\n    begin\n%s    end\n  endtask\n\n", idle
    printf "  task check_control;\n    begin\n%s    end\n  endtask\n", checks
  }
' "$synth/ports.v" > "$out/mpim_gate_ports.svh"
echo "reset check: $(grep -c 'unknown' "$out/mpim_gate_ports.svh") control outputs"

# reset from x in icarus with the cell models of the pdk
iverilog -g2012 -o "$out/reset.vvp" -I "$out" -s mpim_gate_reset_tb \
  "$cells"/*RVT*.v "$cells/empty.v" dv/models/fakeram7_64x256.sv "$synth/netlist.v" \
  dv/gate/mpim_gate_reset_tb.sv > "$out/reset_build.log" 2>&1 || {
  echo "FAIL: icarus build, see $out/reset_build.log"
  exit 1
}
vvp -n "$out/reset.vvp" > "$out/reset.log" 2>&1 || true
if ! grep -q "^PASS" "$out/reset.log"; then
  echo "FAIL reset from x: $(grep -m1 '^FAIL' "$out/reset.log" || echo "no result, see $out/reset.log")"
  exit 1
fi
grep "^PASS" "$out/reset.log"

# the cell functions flattened into plain logic for verilator, under a
# wrapper that takes the parameters of the testbench instance
yosys -q -l "$out/flatten.log" -p "
  $(for lib in "$lib_dir"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE,SEQ}_RVT_SS_nldm_2*.lib*; do echo "read_liberty -ignore_miss_func $lib;"; done)
  read_liberty -lib $lib_dir/fakeram7_64x256.lib
  read_verilog $synth/netlist.v
  hierarchy -top mpim_intmove
  flatten
  rename mpim_intmove mpim_intmove_gates
  opt_clean
  write_verilog -noattr $out/mpim_intmove_gates.v" || {
  echo "FAIL: yosys could not flatten the netlist, see $out/flatten.log"
  exit 1
}
{
  sed -n '/^module mpim_intmove/,/^);/p' rtl/mpim_intmove.sv
  printf '\n  mpim_intmove_gates gates (.*);\n\nendmodule\n'
} > "$out/mpim_intmove.sv"

tb_sources=(dv/tb/mpim_tb_pkg.sv dv/tb/mpim_tb_vault.sv dv/tb/mpim_tb_host.sv
  dv/tb/mpim_tb_apb.sv dv/tb/mpim_tb.sv)
verilator --binary --timing -Wno-fatal -Wno-lint -Wno-style --x-initial unique --x-assign unique \
  --timescale 1ns/1ps +define+MPIM_INTMOVE +define+MPIM_TB_SMALL \
  rtl/mpim_pkg.sv "$out/mpim_intmove.sv" "$out/mpim_intmove_gates.v" dv/models/fakeram7_64x256.sv \
  dv/tb/mpim_tb.vlt "${tb_sources[@]}" $(ls dv/model/*.c | grep -v selftest) \
  -Idv/tb -Idv/model -CFLAGS "-I$PWD/dv/model" -LDFLAGS -lm \
  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
  --top-module mpim_tb -Mdir "$out/verilator" -o Vmpim_tb -j "${JOBS:-2}" \
  > "$out/verilator_build.log" 2>&1 || {
  echo "FAIL: verilator build, see $out/verilator_build.log"
  exit 1
}

log=$out/${test}_$seed.log
timeout "${TEST_TIMEOUT:-7200}" "$out/verilator/Vmpim_tb" +TEST="$test" +SEED="$seed" +verilator+seed+"$seed" \
  +verilator+rand+reset+2 "${plusargs[@]}" > "$log" 2>&1 || true
result=$(grep -m1 -E '^(PASS|FAIL) ' "$log" || echo "FAIL no result, see $log")
echo "gate-level $test seed $seed ${plusargs[*]}: $result"
[[ $result == PASS* ]]
