#!/usr/bin/env bash
# make synth. For each configuration: the OpenROAD flow's synthesis of esk_aia_top on ASAP7
# (syn/config.mk, the flow's "synth" step, with the RAM macro mapping), then OpenSTA setup
# timing of the synthesized netlist at the slow corner with syn/esk_aia.sdc (syn/sta.tcl).
# Usage: syn/synth.sh [tensor|bringup|all]. Outputs under $BUILD_DIR/synth/<config> (default
# build): flow.log, sta.log and the flow's results, logs and reports. Prints the cell count and
# the worst setup slack (WNS) per clock. Exit status: 2 when a step fails or its report is
# missing or incomplete, else 1 when a clock has negative slack or a path runs from an input
# port to an output port without a flop, else 0.
set -uo pipefail
cd "$(dirname "${BASH_SOURCE[0]}")/.." || exit 2
source lint/common.sh

configs=$(esk_configs "${1:-all}") || exit 2
for tool in yosys openroad sta make; do
  esk_need_tool "$tool" || exit 2
done
if [[ -z ${FLOW_HOME:-} || ! -f $FLOW_HOME/Makefile ]]; then
  echo "error: FLOW_HOME does not point at the OpenROAD flow scripts" >&2
  exit 2
fi
esk_need_design || exit 2
# ABC hangs when TMPDIR is long or TERM is unset.
export TMPDIR=/tmp
export TERM=${TERM:-xterm}
[[ $TERM == dumb ]] && export TERM=xterm

root=$PWD
build=$(realpath -m "${BUILD_DIR:-build}")
status=0
summary=()
for cfg in $configs; do
  def=$(esk_cfg_const "$cfg")
  work=$build/synth/$cfg
  nick=${ESK_TOP}_$cfg
  results=$work/results/asap7/$nick/base
  mkdir -p "$work"
  flow=(make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work"
    ESK_CFG="$def" ESK_CONFIG="$cfg")
  echo "== OpenROAD flow synthesis, CONFIG=$cfg (log: $work/flow.log)"
  start=$SECONDS
  rm -f "$work/sta.log"
  if ! "${flow[@]}" synth >"$work/flow.log" 2>&1; then
    tail -20 "$work/flow.log"
    summary+=("FAIL synth $cfg: the flow's synthesis failed ($work/flow.log)")
    status=2
    continue
  fi
  synth_s=$((SECONDS - start))
  netlist=$results/1_2_yosys.v
  stat=$work/reports/asap7/$nick/base/synth_stat.txt
  cells=$(grep -E '^ +[0-9]+ +[0-9.E+-]+ +cells$|^ +[0-9]+ cells$' "$stat" 2>/dev/null | tail -1 |
    awk '{print $1}')
  if [[ ! -s $netlist || -z $cells ]]; then
    summary+=("FAIL synth $cfg: netlist or cell count missing ($netlist, $stat)")
    status=2
    continue
  fi
  macros=$(grep -cE '^ *fakeram' "$netlist")
  libs=$("${flow[@]}" --no-print-directory print-LIB_FILES 2>/dev/null |
    sed -n 's/^LIB_FILES: //p')
  echo "== OpenSTA, slow corner, CONFIG=$cfg (log: $work/sta.log)"
  start=$SECONDS
  ESK_LIBS="$libs" ESK_NETLIST="$netlist" ESK_TOP="$ESK_TOP" ESK_SDC="$root/syn/esk_aia.sdc" \
    sta -no_init -no_splash -exit syn/sta.tcl >"$work/sta.log" 2>&1
  sta_rc=$?
  sta_s=$((SECONDS - start))
  # The report is complete only with its end marker and a WNS line for every clock; any
  # error line makes it incomplete.
  if [[ $sta_rc -ne 0 ]] || ! grep -q '^esk-sta-done' "$work/sta.log" ||
    grep -qE '^Error' "$work/sta.log" || ! grep -q '^esk-wns ' "$work/sta.log"; then
    grep -E '^Error' "$work/sta.log" | head -5
    summary+=("FAIL synth $cfg: the timing report is missing or incomplete ($work/sta.log)")
    status=2
    continue
  fi
  line="synth $cfg: $cells cells ($macros macros), flow step ${synth_s} s, STA ${sta_s} s"
  negative=0
  # No path may run from an input port to an output port without a flop; a missing count line
  # is an incomplete report.
  io_io=$(sed -n 's/^esk-io-to-io //p' "$work/sta.log")
  if [[ -z $io_io ]]; then
    summary+=("FAIL synth $cfg: no input-to-output path count in the timing report ($work/sta.log)")
    status=2
    continue
  fi
  line+=$'\n'"  input-to-output paths: $io_io"
  read -r area total_cells flops total_macros < <(sed -n 's/^esk-total-area //p' "$work/sta.log")
  if [[ -z ${total_macros:-} ]]; then
    summary+=("FAIL synth $cfg: no area and flop count in the timing report ($work/sta.log)")
    status=2
    continue
  fi
  line+=$'\n'"  area $area um2, $total_cells cells, $flops flops, $total_macros macros"
  if [[ $io_io != 0 ]]; then
    grep '^esk-io-to-io-path ' "$work/sta.log" | head -20
    negative=1
  fi
  # Each unit alone (make pnr's view, syn/unit_io.tcl): its module cut from the netlist under
  # its own name, timed with the same SDC; a path from a unit input to a unit output fails.
  unit_io=0
  units_dir=$work/units
  mkdir -p "$units_dir"
  : >"$work/unit_io.log"
  for mod_inst in $(grep -o "^module \\\\esk_[a-z0-9_]*\\\$$ESK_TOP\\.i_[a-z0-9_]*" "$netlist" |
    cut -c9-); do
    module=${mod_inst%%\$*}
    inst=${mod_inst##*.}
    awk -v m="\\$mod_inst" -v n="$module" \
      '$1 == "module" && $2 == m { p = 1; $2 = n } p { print } p && /^endmodule/ { exit }' \
      "$netlist" >"$units_dir/$inst.v"
    ESK_LIBS="$libs" ESK_NETLIST="$units_dir/$inst.v" ESK_TOP="$module" \
      ESK_SDC="$root/syn/esk_aia.sdc" sta -no_init -no_splash -exit syn/unit_io.tcl \
      >"$units_dir/$inst.log" 2>&1
    if ! grep -q '^esk-unit-io-done' "$units_dir/$inst.log" ||
      grep -qE '^Error' "$units_dir/$inst.log"; then
      unit_io=fail
      echo "error: unit check of $inst incomplete ($units_dir/$inst.log)" >>"$work/unit_io.log"
      continue
    fi
    sed -n "s/^esk-unit-io /$inst /p" "$units_dir/$inst.log" >>"$work/unit_io.log"
    n=$(sed -n 's/^esk-unit-io-count [^ ]* //p' "$units_dir/$inst.log")
    [[ $unit_io != fail ]] && unit_io=$((unit_io + n))
  done
  if [[ $unit_io == fail ]]; then
    cat "$work/unit_io.log"
    summary+=("FAIL synth $cfg: a unit's input-to-output check is incomplete ($work/unit_io.log)")
    status=2
    continue
  fi
  line+=$'\n'"  unit input-to-output paths (each unit alone): $unit_io"
  if [[ $unit_io != 0 ]]; then
    sed 's/^/  /' "$work/unit_io.log"
    negative=1
  fi
  while read -r _ clk wns tns failing; do
    line+=$'\n'"  WNS $clk $wns ps (TNS $tns ps, $failing failing endpoints)"
    if [[ $wns == none ]]; then
      line+=" no constrained path"
    elif awk -v s="$wns" 'BEGIN { exit !(s < 0) }'; then
      negative=1
    fi
  done < <(grep '^esk-wns ' "$work/sta.log")
  # The worst paths in one line each: path group, slack, logic levels (gate outputs on the
  # path), start and end. The full paths are in sta.log.
  echo "== input ports captured by another clock than their own, CONFIG=$cfg (expected: irq_i)"
  grep '^esk-io-crossing ' "$work/sta.log" | sed 's/^esk-io-crossing /  /'
  echo "== area per unit, CONFIG=$cfg (unit, area um2, cells, flops, macros)"
  grep '^esk-unit-area ' "$work/sta.log" |
    awk '{ printf "  %-20s %12s %8s %8s %4s\n", $2, $3, $4, $5, $6 }'
  echo "== worst setup slack per unit, CONFIG=$cfg (unit, slack ps, endpoint)"
  grep '^esk-unit-wns ' "$work/sta.log" | awk '{ printf "  %-20s %9s  %s\n", $2, $3, $4 }'
  for section in "worst paths" "worst internal paths"; do
    echo "== $section, CONFIG=$cfg (group, slack ps, levels, startpoint -> endpoint)"
    sed -n "/^esk-section: $section\$/,/^esk-section-end: $section\$/p" "$work/sta.log" |
      awk '/^Startpoint:/ { start = $2; levels = 0; arrival = 1 }
           /^Endpoint:/ { end = $2 }
           /^Path Group:/ { group = $0; sub(/^Path Group: /, "", group); gsub(/ /, "_", group) }
           arrival && /\/(Y|CON|SN) \(/ { levels++ }
           /data arrival time/ { arrival = 0 }
           /slack \(/ { printf "  %-10s %9s %3d  %s -> %s\n", group, $1, levels, start, end }'
  done
  if [[ $negative -ne 0 ]]; then
    summary+=("FAIL $line")
    [[ $status -eq 0 ]] && status=1
  else
    summary+=("PASS $line")
  fi
done

echo "== synth summary"
printf '%s\n' "${summary[@]}"
exit "$status"
