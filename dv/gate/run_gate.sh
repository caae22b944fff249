#!/usr/bin/env bash
# make gate. The bring-up configuration's synthesized netlist (the OpenROAD flow's synthesis of
# the whole block, the one of make synth CONFIG=bringup, rerun when a source changed) in Icarus
# with the platform's ASAP7 cell models (verilog/stdcell: *RVT*.v and empty.v), under
# dv/gate/tb_gate_top.sv: the xreset test (all-X start, every control output known from the
# release of the resets on) and the smoke test (MSIs, a wired edge, claims, a quiesce).
# Outputs under $BUILD_DIR/gate: the simulation and one log per test. Exit status: 0 when both
# print "GATE <test> PASS" as their result line; 1 when a test fails; 2 when the netlist, a tool
# or a result line is missing, or a run crashes or times out (GATE_TIMEOUT, default 3600 s).
set -uo pipefail
cd "$(dirname "${BASH_SOURCE[0]}")/../.." || exit 2
source lint/common.sh

for tool in iverilog vvp yosys make timeout; do
  esk_need_tool "$tool" || exit 2
done
if [[ -z ${FLOW_HOME:-} || ! -f $FLOW_HOME/Makefile ]]; then
  echo "error: FLOW_HOME does not point at the OpenROAD flow scripts" >&2
  exit 2
fi
esk_need_design || exit 2
export TMPDIR=/tmp
export TERM=${TERM:-xterm}
[[ $TERM == dumb ]] && export TERM=xterm

root=$PWD
build=$(realpath -m "${BUILD_DIR:-build}")
synth=$build/synth/bringup
netlist=$synth/results/asap7/${ESK_TOP}_bringup/base/1_2_yosys.v
models=$FLOW_HOME/platforms/asap7/verilog/stdcell
out=$build/gate
mkdir -p "$synth" "$out"
echo "== OpenROAD flow synthesis of the whole block, CONFIG=bringup (log: $synth/flow.log)"
if ! make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$synth" \
  ESK_CFG="$(esk_cfg_const bringup)" ESK_CONFIG=bringup synth >"$synth/flow.log" 2>&1 ||
  [[ ! -s $netlist ]]; then
  tail -20 "$synth/flow.log"
  echo "FAIL gate: the flow's synthesis failed ($synth/flow.log)"
  exit 2
fi
echo "== Icarus: $netlist"
# The cell models' specify blocks are not used (zero-delay simulation): Icarus says "sorry"
# about their edge-sensitive ifnone paths, which only affects timing.
if ! iverilog -g2012 -o "$out/sim.vvp" "$models"/*RVT*.v "$models/empty.v" "$netlist" \
  dv/gate/tb_gate_top.sv >"$out/compile.log" 2>&1; then
  grep -v 'ifnone' "$out/compile.log" | head -20
  echo "FAIL gate: the netlist and bench do not compile ($out/compile.log)"
  exit 2
fi

status=0
for test in xreset smoke; do
  log=$out/$test.log
  timeout "${GATE_TIMEOUT:-3600}" vvp -n "$out/sim.vvp" "+$test" >"$log" 2>&1
  rc=$?
  last=$(grep '^GATE ' "$log" | tail -1)
  if [[ $last =~ ^GATE\ $test\ PASS$ ]]; then
    echo "PASS gate $test"
  elif [[ $last =~ ^GATE\ $test\ FAIL ]]; then
    grep '^ERROR' "$log" | head -10
    echo "FAIL gate $test: $last ($log)"
    [[ $status -lt 1 ]] && status=1
  else
    tail -5 "$log"
    echo "FAIL gate $test: no result line (exit $rc; 124 is a time-out) ($log)"
    status=2
  fi
done
exit "$status"
