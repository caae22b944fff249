#!/usr/bin/env bash
# make elab. For each shipped configuration, Yosys reads the whole design (read_slang over
# rtl/esk_aia.f, top esk_aia_top) and runs the checks in lint/elab.ys: no latch outside the
# clock-gate wrapper, no combinational loop, no multiply driven or undriven wire, no initial
# value. Usage: lint/elab.sh [tensor|bringup|all]. The Yosys log of each configuration is
# $BUILD_DIR/elab/<config>/yosys.log (default build/elab). Prints one summary line per
# configuration; the exit status is non-zero when any configuration failed or could not run.
set -uo pipefail
cd "$(dirname "${BASH_SOURCE[0]}")/.." || exit 2
source lint/common.sh

configs=$(esk_configs "${1:-all}") || exit 2
esk_need_tool yosys || exit 1
esk_need_design || exit 1
# ABC hangs when TMPDIR is long or TERM is unset; elab.ys runs no ABC today, this keeps it safe.
export TMPDIR=/tmp

summary=()
failed=0
for cfg in $configs; do
  def=$(esk_cfg_const "$cfg")
  dir="${BUILD_DIR:-build}/elab/$cfg"
  mkdir -p "$dir"
  log="$dir/yosys.log"
  echo "== yosys read_slang + lint/elab.ys, CONFIG=$cfg"
  start=$SECONDS
  if yosys -q -l "$log" -p "read_slang --top $ESK_TOP -f rtl/esk_aia.f -D ESK_DEFAULT_CFG=$def; \
      script lint/elab.ys"; then
    status=PASS
  else
    status=FAIL
    failed=1
  fi
  # Detail from the log for the reader (Yosys -q has printed its warnings and errors); the
  # status above is Yosys' exit status.
  grep -E -A1 '^elab-count:' "$log" | grep -E '^(elab-count:|[0-9]+ objects)'
  sed -n '/^elab-latches:/,/^elab-latches-end/p' "$log" | grep -E 'attribute .src' | sort -u
  cells=$(grep -E '^ +[0-9]+ cells$' "$log" | tail -1 | tr -s ' ')
  summary+=("$status elab $cfg:${cells:- (no cell count)} ($((SECONDS - start)) s, log: $log)")
done

echo "== elab summary"
printf '%s\n' "${summary[@]}"
exit "$failed"
