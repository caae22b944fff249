#!/usr/bin/env bash
# make lint. For each shipped configuration: Verilator --lint-only -Wall (waivers, each with its
# reason, in lint/verilator.vlt) and slang, both over the whole-design list rtl/esk_aia.f with
# esk_aia_top as the top; the same two over units that the top does not instantiate yet, each
# through its lint top in lint/ (IDC: lint/esk_idc_lint_top.sv over rtl/esk_aia.f); then Verible's
# format check over every .sv and .svh file under rtl/ and dv/. slang runs with -Werror and with its undriven-signal warnings enabled.
# Usage: lint/lint.sh [tensor|bringup|all]. Logs go to $BUILD_DIR/lint (default build/lint).
# Every check runs even when an earlier one fails; a check that cannot run (missing tool or
# file) fails. The exit status is non-zero when any check failed.
set -uo pipefail
cd "$(dirname "${BASH_SOURCE[0]}")/.." || exit 2
source lint/common.sh

configs=$(esk_configs "${1:-all}") || exit 2
out="${BUILD_DIR:-build}/lint"
mkdir -p "$out"

summary=()
failed=0
record() {
  summary+=("$1 $2")
  [[ $1 == PASS ]] || failed=1
}

slang_flags=(-Werror -Wunassigned-variable -Wundriven-port -Wundriven-net)

design_ok=1
esk_need_design || design_ok=0

for cfg in $configs; do
  def=$(esk_cfg_const "$cfg")

  echo "== verilator --lint-only -Wall, CONFIG=$cfg"
  if ((!design_ok)); then
    record FAIL "verilator $cfg: missing top (see above)"
  elif ! esk_need_verilator; then
    record FAIL "verilator $cfg: no Verilator 5.052 or later"
  elif verilator --lint-only -Wall --top-module "$ESK_TOP" lint/verilator.vlt \
    -f rtl/esk_aia.f "+define+ESK_DEFAULT_CFG=$def" 2>&1 | tee "$out/verilator.$cfg.log"; then
    record PASS "verilator $cfg"
  else
    record FAIL "verilator $cfg (log: $out/verilator.$cfg.log)"
  fi

  echo "== slang, CONFIG=$cfg"
  if ((!design_ok)); then
    record FAIL "slang $cfg: missing top (see above)"
  elif ! esk_need_tool slang; then
    record FAIL "slang $cfg: slang not found"
  elif slang "${slang_flags[@]}" --top "$ESK_TOP" -f rtl/esk_aia.f -D "ESK_DEFAULT_CFG=$def" \
    2>&1 | tee "$out/slang.$cfg.log"; then
    record PASS "slang $cfg"
  else
    record FAIL "slang $cfg (log: $out/slang.$cfg.log)"
  fi

  # Units not yet instantiated by the top level, each elaborated through its lint top.
  for unit_top in esk_idc_lint_top; do
    echo "== verilator --lint-only -Wall, $unit_top, CONFIG=$cfg"
    if [[ ! -f lint/$unit_top.sv ]] || ((!design_ok)); then
      record FAIL "verilator $unit_top $cfg: lint/$unit_top.sv or the design is missing"
    elif ! esk_need_verilator; then
      record FAIL "verilator $unit_top $cfg: no Verilator 5.052 or later"
    elif verilator --lint-only -Wall --top-module "$unit_top" lint/verilator.vlt \
      -f rtl/esk_aia.f "lint/$unit_top.sv" "+define+ESK_DEFAULT_CFG=$def" 2>&1 \
      | tee "$out/verilator.$unit_top.$cfg.log"; then
      record PASS "verilator $unit_top $cfg"
    else
      record FAIL "verilator $unit_top $cfg (log: $out/verilator.$unit_top.$cfg.log)"
    fi
    echo "== slang, $unit_top, CONFIG=$cfg"
    if [[ ! -f lint/$unit_top.sv ]] || ((!design_ok)); then
      record FAIL "slang $unit_top $cfg: lint/$unit_top.sv or the design is missing"
    elif ! esk_need_tool slang; then
      record FAIL "slang $unit_top $cfg: slang not found"
    elif slang "${slang_flags[@]}" --top "$unit_top" -f rtl/esk_aia.f "lint/$unit_top.sv" \
      -D "ESK_DEFAULT_CFG=$def" 2>&1 | tee "$out/slang.$unit_top.$cfg.log"; then
      record PASS "slang $unit_top $cfg"
    else
      record FAIL "slang $unit_top $cfg (log: $out/slang.$unit_top.$cfg.log)"
    fi
  done
done

echo "== verible-verilog-format, format check"
dirs=()
for d in rtl dv; do
  [[ -d $d ]] && dirs+=("$d")
done
files=()
if ((${#dirs[@]})); then
  mapfile -t files < <(find "${dirs[@]}" -type f \( -name '*.sv' -o -name '*.svh' \) | sort)
fi
if ! esk_need_tool verible-verilog-format; then
  record FAIL "verible format: verible-verilog-format not found"
elif ((${#files[@]} == 0)); then
  record FAIL "verible format: no .sv or .svh file under rtl/ or dv/"
else
  unformatted=()
  for f in "${files[@]}"; do
    # Verible's --verify exits 0 on a file it cannot parse: format into a copy instead (with
    # --failsafe_success=false a parse error is an error) and compare.
    if ! verible-verilog-format --flagfile=lint/verible-format.flags --failsafe_success=false \
      "$f" >"$out/verible.formatted" 2>"$out/verible.err"; then
      unformatted+=("$f")
      echo "does not parse: $f"
      cat "$out/verible.err"
    elif ! cmp -s "$f" "$out/verible.formatted"; then
      unformatted+=("$f")
      echo "needs formatting: $f"
      diff -u "$f" "$out/verible.formatted" | sed -n '3,12p'
    fi
  done
  rm -f "$out/verible.formatted" "$out/verible.err"
  if ((${#unformatted[@]})); then
    printf '%s\n' "${unformatted[@]}" >"$out/verible.unformatted.txt"
    echo "fix with: verible-verilog-format --flagfile=lint/verible-format.flags --inplace FILE"
    record FAIL "verible format: ${#unformatted[@]} of ${#files[@]} files unparsed or unformatted"
  else
    record PASS "verible format: ${#files[@]} files"
  fi
fi

echo "== lint summary"
printf '%s\n' "${summary[@]}"
exit "$failed"
