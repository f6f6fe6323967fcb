#!/usr/bin/env bash
# Reduced survey build layout

set -uo pipefail

root=$(pwd)
flow_home=${FLOW_HOME:?set FLOW_HOME to the OpenROAD-flow-scripts flow folder}
out=$root/${PNR_OUT:-build/pnr}
cores=${PNR_CORES:-2}
top=kg_b1c_survey
work=$out/flow
results=$work/results/asap7/kg_b1c_pnr/base
failures=()

# Units kept whole through synthesis and layout, those slowest to prove first
units="kg_loop_engine kg_lane_array kg_acq_engine kg_chan_mgr kg_dma kg_sample_front kg_regfile kg_codegen
  kg_sec_sync kg_meas_latch"
step() { echo "pnr: $*"; }
timed() { /usr/bin/time -f "%e s wall, %U s user, %M KB peak" -o "$1" "${@:2}"; }

# Refuse to start without the router, which the flow would replace by its default
if [ ! -x "${ROUTER_EXE:-}" ]; then
  step "FAIL no router executable (ROUTER_EXE)"
  exit 1
fi

# Synthesize the reduced build at the slow corner
# Only the netlist is written, because each proof job takes its hints from a synthesis of its own.
mkdir -p "$out/synth"
step "synthesis of $top from rtl/kg_b1c_pnr.f, log in $out/synth/synth.log"
if ! SYNTH_OUTPUTS=netlist SYNTH_KEEP_UNITS="$(echo $units)" timed "$out/synth/time.txt" $SYNTH_RUN $top rtl/kg_b1c_pnr.f syn/kg_b1c_survey.sdc \
    "$out/synth" "$cores" > "$out/synth/synth.log" 2>&1; then
  tail -n 30 "$out/synth/synth.log"
  step "FAIL synthesis"
  exit 1
fi
step "synthesis took $(cat "$out/synth/time.txt")"
$PYTHON $SYNTH_REPORT "$out/synth/synth.log" > "$out/synth/report.txt" || failures+=(synthesis-report)
head -n 3 "$out/synth/report.txt"

# Hand the netlist and constraints to the flow as its synthesis results
rm -rf "$work"
mkdir -p "$results"
cp "$out/synth/$top.v" "$results/1_2_yosys.v"
cp syn/kg_b1c_pnr.sdc "$results/1_2_yosys.sdc"

# Place and route to the final report
step "layout with $cores cores in $work, log in $out/flow.log"
if timed "$out/flow_time.txt" make -C "$work" -f "$flow_home/Makefile" \
    DESIGN_CONFIG="$root/pnr/config.mk" WORK_HOME="$work" PNR_BUILD="$out" \
    OPENROAD_EXE="$ROUTER_EXE" NUM_CORES="$cores" \
    -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" finish > "$out/flow.log" 2>&1; then
  step "layout took $(cat "$out/flow_time.txt")"

  # Check routing, DRC and slack at both corners
  $PYTHON pnr/check.py "$work/reports/asap7/kg_b1c_pnr/base" "$work/logs/asap7/kg_b1c_pnr/base" "$results" ||
    failures+=(layout-checks)

  # Prove the routed netlist equal to the RTL, the top with the units as boxes and each unit in place
  step "equivalence of the routed netlist, log in $out/equivalence.log"
  if timed "$out/equivalence_time.txt" $EQUIVALENCE_RUN $top rtl/kg_b1c_pnr.f "$results/6_final.v" syn/kg_b1c_survey.sdc \
      "$out/equivalence" "clk_core ant0_clk ant1_clk" "$cores" "$units" > "$out/equivalence.log" 2>&1; then
    sed -n '/^equivalence: results/,$p' "$out/equivalence.log"
  else
    sed -n '/^equivalence: results/,$p' "$out/equivalence.log"
    tail -n 3 "$out/equivalence.log"
    failures+=(equivalence)
  fi
  step "equivalence took $(cat "$out/equivalence_time.txt")"
else
  tail -n 40 "$out/flow.log"
  failures+=(layout)
fi

# Run the synthesized netlist from unknown values with the output checker bound
bench=$out/gate
mkdir -p "$bench/runs"
{
  echo "--timescale 1ps/1ps"
  echo "+incdir+dv/tb"
  echo "rtl/build/pnr/kg_build_pkg.sv"
  echo "-f rtl/kg_base.f"
  echo "-f rtl/kg_macros.f"
  printf '%s\n' "$flow_home"/platforms/asap7/verilog/stdcell/*RVT*.v
  echo "$out/synth/$top.v"
  echo "rtl/chk/kg_top_outputs_chk.sv"
  echo "rtl/chk/kg_top_outputs_bind.sv"
  echo "-f dv/tb/kg_tb_common.f"
  echo "dv/tb/kg_update_watch_pkg.sv"
  echo "dv/tb/tb_top.sv"
} > "$bench/files.f"
echo ok > "$bench/status"
step "gate-level top_smoke from unknown values"
FOUR_STATE=1 $RUN_TEST top_smoke pnr amber "$PRIMARY_SIMULATOR" tb_top "$bench" "$bench/runs" "" "$GATE_SIM_FLAGS" |
  tee "$bench/result.txt"
grep -q "^PASS" "$bench/result.txt" || failures+=(gate-level)

# Refuse a run in which the output checker was not bound
if ! grep -h "kg_top_outputs_chk: control outputs checked known on [1-9]" "$bench"/runs/*/log | sed 's/^/pnr: /' | grep .; then
  step "FAIL the output checker reported no cycles"
  failures+=(gate-level-outputs)
fi

if [ ${#failures[@]} -gt 0 ]; then
  step "FAIL ${failures[*]}"
  exit 1
fi
step "passed"
