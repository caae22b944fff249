# Shared by lint/lint.sh and lint/elab.sh (sourced, not run): the shipped configurations and the
# checks that a tool and the design's file lists are present before anything runs.

# The top module: the block, or a unit synthesized alone through a wrapper (syn/config.mk).
ESK_TOP=${ESK_TOP:-esk_aia_top}

# The esk_pkg constant that a configuration name (make CONFIG=...) selects.
# dv/run_tests.py holds the same table.
esk_cfg_const() {
  case "$1" in
    tensor) echo esk_pkg::EskCfgTensorArray ;;
    bringup) echo esk_pkg::EskCfgBringUp ;;
    *) return 1 ;;
  esac
}

# CONFIG (tensor, bringup or all) as a list of configuration names.
esk_configs() {
  case "$1" in
    all) echo tensor bringup ;;
    tensor | bringup) echo "$1" ;;
    *)
      echo "error: unknown CONFIG '$1' (use tensor, bringup or all)" >&2
      return 1
      ;;
  esac
}

esk_need_tool() {
  if ! command -v "$1" >/dev/null 2>&1; then
    echo "error: required tool '$1' is not on PATH" >&2
    return 1
  fi
}

# Verilator 5.052 or later (an older one may sit earlier on PATH).
esk_need_verilator() {
  esk_need_tool verilator || return 1
  local v
  v=$(verilator --version | awk '{print $2}')
  if [[ $(printf '%s\n' 5.052 "$v" | sort -V | head -1) != 5.052 ]]; then
    echo "error: $(command -v verilator) is Verilator $v; 5.052 or later is needed" >&2
    return 1
  fi
}

# The whole-design file list and the top level must exist before a tool can read them.
esk_need_design() {
  local f missing=0
  for f in rtl/esk_aia.f rtl/top/top.f rtl/top/esk_aia_top.sv; do
    if [[ ! -f $f ]]; then
      echo "error: missing top: $f does not exist" >&2
      missing=1
    fi
  done
  return "$missing"
}
