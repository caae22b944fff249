`default_nettype none
// esk_dv_test_pkg: the top-level tests of esk_aia_top, one class per included file, and the
// choice of a test by name (the testbench's +TEST=<name>).
//
// Tests: smoke, aplic_regs, errors, src_modes, delegation, child_modes, random, and the corner
// cases claim_race, level_drop, cfg_race, clear_race and msiaddr_race, reset_traffic, driver (the
// sw/ driver through DPI-C);
// the power tests pwr_qch, pwr_deny, pwr_edge, pwr_burst, pwr_deep (and pwr_deep_wired, the
// same without MSIs), pwr_wake, pwr_claim_reset, pwr_claim_sleep, pwr_random, pwr_status and
// pwr_fab_reset; the directed tests of delivery judged at the ports: route, stable_lines,
// isolation, no_hol, msi_error; the tests of access shapes and stalls: aperture_lanes,
// aplic_access, aplic_bursts, ext_backpressure, dropped_msgs; direct delivery: idc_regs,
// idc_handoff, idc_perf, direct_switch, direct_random, direct_driver, idc_race and
// idc_read_toggle; the external delivery error paths and the route rule: repend_stale,
// genmsi_stall, ext_timeout and route_sweep (see each file's header).
// Timing: each test runs in the testbench's main process until its verdict.
package esk_dv_test_pkg;

  import esk_dv_pkg::*;

  `include "esk_test_base.svh"
  `include "esk_race_window.svh"
  `include "esk_test_smoke.svh"
  `include "esk_test_aplic_regs.svh"
  `include "esk_test_errors.svh"
  `include "esk_test_src_modes.svh"
  `include "esk_test_delegation.svh"
  `include "esk_test_child_modes.svh"
  `include "esk_test_random.svh"
  `include "esk_test_claim_race.svh"
  `include "esk_test_level_drop.svh"
  `include "esk_test_cfg_race.svh"
  `include "esk_test_clear_race.svh"
  `include "esk_test_msiaddr_race.svh"
  `include "esk_test_reset_traffic.svh"
  `include "esk_test_pwr_base.svh"
  `include "esk_test_pwr_qch.svh"
  `include "esk_test_pwr_deny.svh"
  `include "esk_test_pwr_edge.svh"
  `include "esk_test_pwr_burst.svh"
  `include "esk_test_pwr_deep.svh"
  `include "esk_test_pwr_wake.svh"
  `include "esk_test_pwr_claim_reset.svh"
  `include "esk_test_pwr_claim_sleep.svh"
  `include "esk_test_pwr_random.svh"
  `include "esk_test_pwr_status.svh"
  `include "esk_test_pwr_fab_reset.svh"
  `include "esk_test_pwr_rst_sweep.svh"
  `include "esk_test_pwr_sleep_reset.svh"
  `include "esk_test_pwr_wake_stopped.svh"
  `include "esk_test_pwr_qreq_quiesce.svh"
  `include "esk_test_pwr_rsp_hold.svh"
  `include "esk_test_pwr_sleep_valid.svh"
  `include "esk_test_pwr_burst_wake.svh"
  `include "esk_test_pwr_claim_stop.svh"
  `include "esk_test_driver.svh"
  `include "esk_test_port_base.svh"
  `include "esk_test_route.svh"
  `include "esk_test_stable_lines.svh"
  `include "esk_test_isolation.svh"
  `include "esk_test_no_hol.svh"
  `include "esk_test_msi_error.svh"
  `include "esk_test_aperture_lanes.svh"
  `include "esk_test_aplic_access.svh"
  `include "esk_test_aplic_bursts.svh"
  `include "esk_test_ext_backpressure.svh"
  `include "esk_test_dropped_msgs.svh"
  `include "esk_test_ext_base.svh"
  `include "esk_test_repend_stale.svh"
  `include "esk_test_genmsi_stall.svh"
  `include "esk_test_ext_timeout.svh"
  `include "esk_test_route_sweep.svh"

  `include "esk_test_idc_base.svh"
  `include "esk_test_idc_regs.svh"
  `include "esk_test_idc_handoff.svh"
  `include "esk_test_idc_perf.svh"
  `include "esk_test_direct_switch.svh"
  `include "esk_test_direct_random.svh"
  `include "esk_test_direct_driver.svh"
  `include "esk_test_idc_race.svh"
  `include "esk_test_idc_read_toggle.svh"

  // The test named name, or null when there is none.
  function automatic esk_test_base make_test(string name, esk_env env);
    esk_test_smoke            t_smoke;
    esk_test_aplic_regs       t_aplic_regs;
    esk_test_errors           t_errors;
    esk_test_src_modes        t_src_modes;
    esk_test_delegation       t_delegation;
    esk_test_child_modes      t_child_modes;
    esk_test_random           t_random;
    esk_test_claim_race       t_claim_race;
    esk_test_level_drop       t_level_drop;
    esk_test_cfg_race         t_cfg_race;
    esk_test_clear_race       t_clear_race;
    esk_test_msiaddr_race     t_msiaddr_race;
    esk_test_reset_traffic    t_reset_traffic;
    esk_test_pwr_qch          t_pwr_qch;
    esk_test_pwr_deny         t_pwr_deny;
    esk_test_pwr_edge         t_pwr_edge;
    esk_test_pwr_burst        t_pwr_burst;
    esk_test_pwr_deep         t_pwr_deep;
    esk_test_pwr_wake         t_pwr_wake;
    esk_test_pwr_claim_reset  t_pwr_claim_reset;
    esk_test_pwr_claim_sleep  t_pwr_claim_sleep;
    esk_test_pwr_random       t_pwr_random;
    esk_test_pwr_status       t_pwr_status;
    esk_test_pwr_fab_reset    t_pwr_fab_reset;
    esk_test_pwr_rst_sweep    t_pwr_rst_sweep;
    esk_test_pwr_sleep_reset  t_pwr_sleep_reset;
    esk_test_pwr_wake_stopped t_pwr_wake_stopped;
    esk_test_pwr_qreq_quiesce t_pwr_qreq_quiesce;
    esk_test_pwr_rsp_hold     t_pwr_rsp_hold;
    esk_test_pwr_sleep_valid  t_pwr_sleep_valid;
    esk_test_pwr_burst_wake   t_pwr_burst_wake;
    esk_test_pwr_claim_stop   t_pwr_claim_stop;
    esk_test_driver           t_driver;
    esk_test_route            t_route;
    esk_test_stable_lines     t_stable_lines;
    esk_test_isolation        t_isolation;
    esk_test_no_hol           t_no_hol;
    esk_test_msi_error        t_msi_error;
    esk_test_aperture_lanes   t_aperture_lanes;
    esk_test_aplic_access     t_aplic_access;
    esk_test_aplic_bursts     t_aplic_bursts;
    esk_test_ext_backpressure t_ext_backpressure;
    esk_test_dropped_msgs     t_dropped_msgs;
    esk_test_repend_stale     t_repend_stale;
    esk_test_genmsi_stall     t_genmsi_stall;
    esk_test_ext_timeout      t_ext_timeout;
    esk_test_route_sweep      t_route_sweep;
    esk_test_idc_regs         t_idc_regs;
    esk_test_idc_handoff      t_idc_handoff;
    esk_test_idc_perf         t_idc_perf;
    esk_test_direct_switch    t_direct_switch;
    esk_test_direct_random    t_direct_random;
    esk_test_direct_driver    t_direct_driver;
    esk_test_idc_race         t_idc_race;
    esk_test_idc_read_toggle  t_idc_read_toggle;
    case (name)
      "smoke": begin
        t_smoke = new(env);
        return t_smoke;
      end
      "aplic_regs": begin
        t_aplic_regs = new(env);
        return t_aplic_regs;
      end
      "errors": begin
        t_errors = new(env);
        return t_errors;
      end
      "src_modes": begin
        t_src_modes = new(env);
        return t_src_modes;
      end
      "delegation": begin
        t_delegation = new(env);
        return t_delegation;
      end
      "child_modes": begin
        t_child_modes = new(env);
        return t_child_modes;
      end
      "random": begin
        t_random = new(env);
        return t_random;
      end
      "claim_race": begin
        t_claim_race = new(env);
        return t_claim_race;
      end
      "level_drop": begin
        t_level_drop = new(env);
        return t_level_drop;
      end
      "cfg_race": begin
        t_cfg_race = new(env);
        return t_cfg_race;
      end
      "clear_race": begin
        t_clear_race = new(env);
        return t_clear_race;
      end
      "msiaddr_race": begin
        t_msiaddr_race = new(env);
        return t_msiaddr_race;
      end
      "reset_traffic": begin
        t_reset_traffic = new(env);
        return t_reset_traffic;
      end
      "pwr_qch": begin
        t_pwr_qch = new(env);
        return t_pwr_qch;
      end
      "pwr_deny": begin
        t_pwr_deny = new(env);
        return t_pwr_deny;
      end
      "pwr_edge": begin
        t_pwr_edge = new(env);
        return t_pwr_edge;
      end
      "pwr_burst": begin
        t_pwr_burst = new(env);
        return t_pwr_burst;
      end
      "pwr_deep": begin
        t_pwr_deep = new(env);
        return t_pwr_deep;
      end
      "pwr_wake": begin
        t_pwr_wake = new(env);
        return t_pwr_wake;
      end
      "pwr_claim_reset": begin
        t_pwr_claim_reset = new(env);
        return t_pwr_claim_reset;
      end
      "pwr_claim_sleep": begin
        t_pwr_claim_sleep = new(env);
        return t_pwr_claim_sleep;
      end
      "pwr_random": begin
        t_pwr_random = new(env);
        return t_pwr_random;
      end
      "pwr_status": begin
        t_pwr_status = new(env);
        return t_pwr_status;
      end
      "pwr_fab_reset": begin
        t_pwr_fab_reset = new(env);
        return t_pwr_fab_reset;
      end
      "pwr_rst_sweep": begin
        t_pwr_rst_sweep = new(env);
        return t_pwr_rst_sweep;
      end
      "pwr_sleep_reset": begin
        t_pwr_sleep_reset = new(env);
        return t_pwr_sleep_reset;
      end
      "pwr_wake_stopped": begin
        t_pwr_wake_stopped = new(env);
        return t_pwr_wake_stopped;
      end
      "pwr_qreq_quiesce": begin
        t_pwr_qreq_quiesce = new(env);
        return t_pwr_qreq_quiesce;
      end
      "pwr_rsp_hold": begin
        t_pwr_rsp_hold = new(env);
        return t_pwr_rsp_hold;
      end
      "pwr_sleep_valid": begin
        t_pwr_sleep_valid = new(env);
        return t_pwr_sleep_valid;
      end
      "pwr_burst_wake": begin
        t_pwr_burst_wake = new(env);
        return t_pwr_burst_wake;
      end
      "pwr_claim_stop": begin
        t_pwr_claim_stop = new(env);
        return t_pwr_claim_stop;
      end
      "pwr_deep_wired": begin
        t_pwr_deep = new(env, "pwr_deep_wired");
        return t_pwr_deep;
      end
      "driver": begin
        t_driver = new(env);
        return t_driver;
      end
      "route": begin
        t_route = new(env);
        return t_route;
      end
      "stable_lines": begin
        t_stable_lines = new(env);
        return t_stable_lines;
      end
      "isolation": begin
        t_isolation = new(env);
        return t_isolation;
      end
      "no_hol": begin
        t_no_hol = new(env);
        return t_no_hol;
      end
      "msi_error": begin
        t_msi_error = new(env);
        return t_msi_error;
      end
      "aperture_lanes": begin
        t_aperture_lanes = new(env);
        return t_aperture_lanes;
      end
      "aplic_access": begin
        t_aplic_access = new(env);
        return t_aplic_access;
      end
      "aplic_bursts": begin
        t_aplic_bursts = new(env);
        return t_aplic_bursts;
      end
      "ext_backpressure": begin
        t_ext_backpressure = new(env);
        return t_ext_backpressure;
      end
      "dropped_msgs": begin
        t_dropped_msgs = new(env);
        return t_dropped_msgs;
      end
      "repend_stale": begin
        t_repend_stale = new(env);
        return t_repend_stale;
      end
      "genmsi_stall": begin
        t_genmsi_stall = new(env);
        return t_genmsi_stall;
      end
      "ext_timeout": begin
        t_ext_timeout = new(env);
        return t_ext_timeout;
      end
      "route_sweep": begin
        t_route_sweep = new(env);
        return t_route_sweep;
      end
      "idc_regs": begin
        t_idc_regs = new(env);
        return t_idc_regs;
      end
      "idc_handoff": begin
        t_idc_handoff = new(env);
        return t_idc_handoff;
      end
      "idc_perf": begin
        t_idc_perf = new(env);
        return t_idc_perf;
      end
      "idc_race": begin
        t_idc_race = new(env);
        return t_idc_race;
      end
      "idc_read_toggle": begin
        t_idc_read_toggle = new(env);
        return t_idc_read_toggle;
      end
      "direct_switch": begin
        t_direct_switch = new(env);
        return t_direct_switch;
      end
      "direct_random": begin
        t_direct_random = new(env);
        return t_direct_random;
      end
      "direct_driver": begin
        t_direct_driver = new(env);
        return t_direct_driver;
      end
      default: return null;
    endcase
  endfunction

endpackage

`default_nettype wire
