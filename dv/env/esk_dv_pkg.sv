`default_nettype none
// esk_dv_pkg: the class-based verification environment of esk_aia_top.
//
// Function: the agents (dv/agents: AXI manager and subordinate, wires, CSR, lines), the
// coverage collector (dv/coverage), the scoreboard (dv/scoreboard) and the environment
// (dv/env), one class per included file, in dependency order. The tests are in esk_dv_test_pkg.
// Expected values come only from the reference model, esk_model_pkg.
// Timing: the classes drive and sample the interfaces of dv/agents at their clocks' rising
// edges; times are in picoseconds (the testbench builds with a 1 ps time unit).
package esk_dv_pkg;

  // The three AXI ports of the block.
  typedef enum int unsigned {
    PortImsic = 0,  // IMSIC aperture, subordinate
    PortAplic = 1,  // APLIC domain regions, subordinate
    PortMsi   = 2   // external MSIs, manager
  } esk_axi_port_e;

  // Kinds of scoreboard checks; a test claims the kinds it must make at least once.
  typedef enum int unsigned {
    ChkAxiB   = 0,  // a B response of a subordinate port
    ChkAxiR   = 1,  // an R beat of a subordinate port
    ChkCsr    = 2,  // a CSR response
    ChkMsiOut = 3,  // a write of the MSI manager port matched to a model MSI
    ChkLine   = 4,  // an interrupt line reached the model's level
    NumChk    = 5
  } esk_chk_e;

  // APLIC register offsets within a domain region, typed from the register specification
  // (section "Register map"), not taken from the design's package, so that a wrong offset in
  // the design is seen.
  localparam int unsigned OffDomaincfg = 32'h0000;
  localparam int unsigned OffSourcecfg = 32'h0004;  // sourcecfg[i] at 0x0004 + 4 * (i - 1)
  localparam int unsigned OffMmsiaddrcfg = 32'h1BC0;
  localparam int unsigned OffMmsiaddrcfgh = 32'h1BC4;
  localparam int unsigned OffSmsiaddrcfg = 32'h1BC8;
  localparam int unsigned OffSmsiaddrcfgh = 32'h1BCC;
  localparam int unsigned OffSetip = 32'h1C00;
  localparam int unsigned OffSetipnum = 32'h1CDC;
  localparam int unsigned OffInClrip = 32'h1D00;
  localparam int unsigned OffClripnum = 32'h1DDC;
  localparam int unsigned OffSetie = 32'h1E00;
  localparam int unsigned OffSetienum = 32'h1EDC;
  localparam int unsigned OffClrie = 32'h1F00;
  localparam int unsigned OffClrienum = 32'h1FDC;
  localparam int unsigned OffSetipnumLe = 32'h2000;
  localparam int unsigned OffSetipnumBe = 32'h2004;
  localparam int unsigned OffGenmsi = 32'h3000;
  localparam int unsigned OffTarget = 32'h3004;  // target[i] at 0x3004 + 4 * (i - 1)

  // The control and status page (register specification, section "Control and status page"):
  // its place above AplicBase and its register offsets.
  localparam longint unsigned CspPage = 64'h2_0000;
  localparam int unsigned CspMsiErrStatus = 32'h020;
  localparam int unsigned CspMsiErrAddrLo = 32'h024;
  localparam int unsigned CspMsiErrAddrHi = 32'h028;
  localparam int unsigned CspMsiErrCount = 32'h02C;
  localparam int unsigned CspMsiTimeout = 32'h030;
  localparam int unsigned CspMsiAxattr = 32'h034;
  localparam int unsigned CspRouteErrCount = 32'h040;
  localparam int unsigned CspRouteErrLast = 32'h044;

  function automatic string chk_name(esk_chk_e k);
    case (k)
      ChkAxiB:   return "B";
      ChkAxiR:   return "R";
      ChkCsr:    return "CSR";
      ChkMsiOut: return "external-MSI";
      ChkLine:   return "line";
      default:   return "?";
    endcase
  endfunction

  `include "esk_dv_subscriber.svh"
  `include "esk_axi_item.svh"
  `include "esk_axi_mgr_driver.svh"
  `include "esk_axi_monitor.svh"
  `include "esk_axi_mgr_agent.svh"
  `include "esk_axi_sub_driver.svh"
  `include "esk_axi_sub_agent.svh"
  `include "esk_wires_driver.svh"
  `include "esk_wires_monitor.svh"
  `include "esk_csr_item.svh"
  `include "esk_csr_driver.svh"
  `include "esk_csr_monitor.svh"
  `include "esk_csr_agent.svh"
  `include "esk_lines_monitor.svh"
  `include "esk_coverage.svh"
  `include "esk_race_monitor.svh"
  `include "esk_rst_driver.svh"
  `include "esk_clk_ctrl.svh"
  `include "esk_pwr_coverage.svh"
  `include "esk_idc_coverage.svh"
  `include "esk_qch_monitor.svh"
  `include "esk_qch_driver.svh"
  `include "esk_qch_agent.svh"
  `include "esk_wake_responder.svh"
  `include "esk_scoreboard.svh"
  `include "esk_env.svh"

endpackage

`default_nettype wire
