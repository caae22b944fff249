#!/usr/bin/env bash
# Reads the OpenROAD flow's reports of make pnr runs and prints, per run: routed nets, detailed
# route DRC violations, the worst setup and hold slack per clock at the WC and BC corners, the
# worst hold slack from the input ports and to the output ports at each corner, run
# time and peak memory. Usage: syn/pnr_check.sh <run directory> ... (a WORK_HOME of
# syn/pnr.sh, $BUILD_DIR/pnr/<module>). Sources: the final report's esk_pnr.rpt (written by
# syn/pnr_report.tcl), the detailed route log's last violation count, the run's time.log.
# Exit status: 2 when a report, a section or a figure is missing or unreadable, else 1 when a
# net is unrouted, a DRC violation is left or a slack is negative, else 0.
set -uo pipefail

status=0
# check_fail <exit status> <message>
check_fail() {
  local code=$1
  shift
  echo "  FAIL $*"
  [[ $status -lt $code ]] && status=$code
}

# check_slack <corner> <label> <column text> <slack ps> <failing endpoints> <start> <end>:
# prints one figure of esk_pnr.rpt; fails on a missing figure or a negative slack.
check_slack() {
  local corner=$1 label=$2 columns=$3 slack=$4 failing=$5 start=$6 end=$7
  if [[ ! $slack =~ ^-?[0-9]+(\.[0-9]+)?$ || ! $failing =~ ^[0-9]+$ ]]; then
    check_fail 2 "$corner $label: no path or no figure ('$slack' '$failing')"
    return
  fi
  printf '  %s %s %10s ps %6s failing  %s -> %s\n' "$corner" "$columns" "$slack" "$failing" \
    "$start" "$end"
  if [[ $slack == -* || $failing -ne 0 ]]; then
    check_fail 1 "$corner $label slack $slack ps, $failing failing endpoints"
  fi
}

[[ $# -eq 0 ]] && { echo "usage: syn/pnr_check.sh <run directory> ..." >&2; exit 2; }
for work in "$@"; do
  module=$(basename "$work")
  base=asap7/${module}_bringup/base
  rpt=$work/reports/$base/esk_pnr.rpt
  route_log=$work/logs/$base/5_2_route.log
  echo "== pnr $module ($work)"
  if [[ ! -f $rpt ]] || ! grep -q '^esk-report-done$' "$rpt"; then
    check_fail 2 "no complete final report ($rpt)"
    continue
  fi
  read -r to_route routed < <(sed -n 's/^esk-nets //p' "$rpt")
  if [[ ! ${to_route:-} =~ ^[0-9]+$ || ! ${routed:-} =~ ^[0-9]+$ || $to_route -eq 0 ]]; then
    check_fail 2 "no routed-net count in $rpt"
  else
    echo "  routed nets: $routed of $to_route"
    [[ $routed -ne $to_route ]] && check_fail 1 "$((to_route - routed)) nets unrouted"
  fi
  drc=$(grep -o 'Number of violations = [0-9]*' "$route_log" 2>/dev/null | tail -1 |
    awk '{ print $NF }')
  if [[ ! $drc =~ ^[0-9]+$ ]]; then
    check_fail 2 "no violation count in the detailed route log ($route_log)"
  else
    echo "  DRC violations after detailed route: $drc"
    [[ $drc -ne 0 ]] && check_fail 1 "$drc DRC violations"
  fi
  for corner in WC BC; do
    lines=$(grep "^esk-slack $corner " "$rpt")
    if [[ -z $lines ]]; then
      check_fail 2 "no slack figures at corner $corner"
      continue
    fi
    while read -r _ _ clk check slack failing start end; do
      check_slack "$corner" "$clk $check" "$(printf '%-14s %-5s' "$clk" "$check")" "$slack" \
        "$failing" "$start" "$end"
    done <<<"$lines"
  done
  for corner in WC BC; do
    lines=$(grep "^esk-port-hold $corner " "$rpt")
    if [[ $(wc -l <<<"$lines") -ne 2 || -z $lines ]]; then
      check_fail 2 "no port hold figures at corner $corner"
      continue
    fi
    while read -r _ _ kind slack failing start end; do
      check_slack "$corner" "port hold $kind" "$(printf 'port hold %-12s' "$kind")" "$slack" \
        "$failing" "$start" "$end"
    done <<<"$lines"
  done
  elapsed=$(sed -n 's/^.*Elapsed (wall clock) time (h:mm:ss or m:ss): //p' "$work/time.log" \
    2>/dev/null)
  peak=$(sed -n 's/^.*Maximum resident set size (kbytes): //p' "$work/time.log" 2>/dev/null)
  if [[ -z $elapsed || ! $peak =~ ^[0-9]+$ ]]; then
    check_fail 2 "no run time or peak memory ($work/time.log)"
  else
    echo "  run time $elapsed, peak memory $((peak / 1024)) MB (one flow step)"
  fi
done
if [[ $status -eq 0 ]]; then
  echo "pnr: PASS ($# runs)"
else
  echo "pnr: FAIL (exit $status)"
fi
exit "$status"
