#!/usr/bin/env bash
# make pnr. The OpenROAD flow's layout of the bring-up configuration on ASAP7, unit by unit: the
# whole block (about 56,600 cells) is past the 40,000 cells whose detailed route fits this
# machine. Steps: the flow's synthesis of the whole block (the one of make synth
# CONFIG=bringup, reused when up to date); each unit's module cut from that netlist (the units
# stay separate modules there, each optimized on its own, so no wrapper is needed); per unit the
# flow's floorplan, placement, clock tree, routing and final report with syn/config.mk and
# syn/esk_aia.sdc, one unit at a time; then syn/pnr_check.sh reads the reports. The three AXI
# register slices are one unit: the IMSIC port's slice is laid out (the APLIC port's is the
# same, the MSI master's has no read channels).
# Usage: syn/pnr.sh [instance ...] (default: every unit, largest first). PNR_CORES (default 4)
# threads per run, PNR_TIMEOUT (default 14400) seconds per unit. Outputs under
# $BUILD_DIR/pnr/<module>: flow.log, time.log (/usr/bin/time -v: run time, peak memory) and the
# flow's results, logs and reports. Exit status: 2 when a step fails, times out or leaves a
# report missing or unreadable, else 1 on a violation, else 0.
set -uo pipefail
cd "$(dirname "${BASH_SOURCE[0]}")/.." || exit 2
source lint/common.sh

units=${*:-i_file_bank i_aplic i_msi_notifier i_csr_channel i_idc i_imsic_axi_slice \
  i_msi_ingress i_gateway i_axi_master i_csp i_delivery_router i_top_identity i_power}
cores=${PNR_CORES:-4}
limit=${PNR_TIMEOUT:-14400}
for tool in yosys openroad make timeout /usr/bin/time; do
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
def=$(esk_cfg_const bringup)
synth=$build/synth/bringup
netlist=$synth/results/asap7/${ESK_TOP}_bringup/base/1_2_yosys.v
echo "== OpenROAD flow synthesis of the whole block, CONFIG=bringup (log: $synth/flow.log)"
mkdir -p "$synth"
if ! make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$synth" \
  ESK_CFG="$def" ESK_CONFIG=bringup synth >"$synth/flow.log" 2>&1 || [[ ! -s $netlist ]]; then
  tail -20 "$synth/flow.log"
  echo "FAIL pnr: the flow's synthesis failed ($synth/flow.log)"
  exit 2
fi

status=0
runs=()
for inst in $units; do
  # The unit's module: "<module>$esk_aia_top.<instance>" in the netlist, written out under the
  # module's own name.
  module=$(sed -n "s/^module \\\\\\(esk_[a-z0-9_]*\\)\\\$$ESK_TOP\\.$inst .*/\\1/p" "$netlist")
  if [[ -z $module ]]; then
    echo "FAIL pnr $inst: no module of this instance in $netlist"
    status=2
    continue
  fi
  work=$build/pnr/$module
  mkdir -p "$work"
  awk -v m="\\\\$module\$$ESK_TOP.$inst" -v n="$module" \
    '$1 == "module" && $2 == m { p = 1; $2 = n } p { print } p && /^endmodule/ { exit }' \
    "$netlist" >"$work/$module.v.new"
  # An unchanged netlist keeps its time stamp, so that the flow reruns nothing.
  if cmp -s "$work/$module.v.new" "$work/$module.v"; then
    rm "$work/$module.v.new"
  else
    mv "$work/$module.v.new" "$work/$module.v"
  fi
  echo "== $inst ($module): OpenROAD flow to the final report, $cores threads" \
    "(log: $work/flow.log)"
  timeout "$limit" /usr/bin/time -v -o "$work/time.log" \
    make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" \
    ESK_CFG="$def" ESK_CONFIG=bringup ESK_TOP="$module" ESK_NETLIST="$work/$module.v" \
    NUM_CORES="$cores" finish >"$work/flow.log" 2>&1
  rc=$?
  if [[ $rc -ne 0 ]]; then
    tail -5 "$work/flow.log"
    [[ $rc -eq 124 ]] && echo "FAIL pnr $inst: time-out after $limit s"
    echo "FAIL pnr $inst: the flow stopped (exit $rc, $work/flow.log)"
    status=2
  fi
  runs+=("$work")
done

[[ ${#runs[@]} -eq 0 ]] && exit 2
bash syn/pnr_check.sh "${runs[@]}"
rc=$?
[[ $rc -gt $status ]] && status=$rc
exit "$status"
