// esk_test_repend_stale: an external MSI answered SLVERR re-pends and holds its source only
// when nothing of the source or its domain was reconfigured while the write was outstanding
// (architecture specification, sections "Notifier to APLIC: re-pend" and "APLIC-to-file message
// path"; register specification, section "Interpretations", re-pend and external MSI write
// errors).
//
// The scoreboard holds no port: every B, R (setip, the IDC's topi, the error record), external
// MSI and line is compared with the reference model, whose re-pend takes the stale rule
// (esk_aplic_model::msi_failed). Beside it the test counts the writes at the MSI manager port
// per target. Both privilege levels' bases are outside the aperture, so every message leaves
// through the MSI master; the failing target answers SLVERR 800 fabric cycles after it took the
// write, so that each case's register writes complete while the write is outstanding, and from
// then on OKAY at once, as the other targets do. Cases, each on a fresh Edge1 source driven at
// the wire:
//   1. re-delegated: a root source's message fails after the root delegated the source to the
//      first child domain, which set it up (Edge1, a healthy target, enabled): the child's
//      setip bit stays 0, and the child's next edge is delivered to its target;
//   2. direct mode (the first child domain, which has an IDC hart): the domain switches to
//      direct mode while its message is outstanding; after the error its setip bit and the
//      IDC's topi stay 0, and back in MSI mode nothing is sent;
//   3. target rewritten: the failing message's source has its target rewritten to a healthy
//      one meanwhile; no re-pend, and its next edge goes to the new target;
//   4. mode changed: the source's sourcecfg is written Edge0 meanwhile; no re-pend, and its
//      next (falling) edge is delivered;
//   5. fresh (the rule's other side): nothing is written meanwhile; the source is pending again
//      and held, its next edge sends nothing, and a target write releases it, sent once;
//   6. timed out after a target rewrite: msitimeout TimeoutF, the target never answers; the
//      source's target is rewritten before the time-out, which then records (TO) and re-pends
//      nothing; the target answers at last (a late B, which completes nothing), and the next
//      edge goes to the new target.
// After each case the error record (msierrstatus, address, msierrcount) is read and cleared.
class esk_test_repend_stale extends esk_test_ext_base;

  localparam int unsigned LateCycles = 800;
  localparam int unsigned TimeoutF = 300;

  function new(esk_env env_in);
    super.new(env_in, "repend_stale");
    claim(ChkAxiB);
    claim(ChkAxiR);
    claim(ChkMsiOut);
    watchdog_cycles = 2000000;
  endfunction

  // One case: source src of domain d0 fails at the target (hart index 0) after change (0..5).
  task run_case(int unsigned c);
    int unsigned            src;
    int unsigned            d0;
    longint unsigned        a_fail;
    longint unsigned        a_ok;
    longint unsigned        a_new;
    int unsigned            w_new;
    int unsigned            b0;
    string                  what;
    logic            [31:0] v;
    src    = take_src();
    d0     = (c == 1) ? 1 : 0;
    a_fail = addr_of(d0, 0, 0);
    a_ok   = addr_of(d0, 1, 0);
    what   = $sformatf("case %0d (source %0d)", c, src);
    if (c == 5) begin
      env.aplic_write(0, 32'(CspPage) + CspMsiTimeout, 32'(TimeoutF));
      target(a_fail, -1);
    end else begin
      target(a_fail, LateCycles, esk_pkg::AxiRespSlverr);
    end
    target(a_ok, 0);
    ext_source(d0, src, esk_pkg::SmEdge1, 0, 0, take_eiid());
    env.wire_set(src, 1'b0);
    env.wait_fabric(20);
    env.wire_set(src, 1'b1);
    b0 = bs_to(a_fail);
    wait_writes(a_fail, writes_to(a_fail) + 1, 200, {what, " first message"});
    a_new = a_ok;
    case (c)
      0: begin
        // Re-delegated to the first child domain, which sets the source up itself.
        delegate(src, 1);
        a_new = addr_of(1, 0, 1);
        target(a_new, 0);
        setup_source(1, src, esk_pkg::SmEdge1, 0, 1, take_eiid());
      end
      1: begin
        // The first child domain switches to direct mode.
        domaincfg(1, 1'b1, 1'b0);
      end
      2, 5: begin
        env.aplic_write(d0, OffTarget + 4 * (src - 1), msi_target(1, 0, take_eiid()));
      end
      3: begin
        env.aplic_write(d0, OffSourcecfg + 4 * (src - 1), 32'(esk_pkg::SmEdge0));
        a_new = a_fail;
      end
      default: ;
    endcase
    if (c == 5) begin
      // The time-out, then the silent target's late B.
      env.wait_fabric(TimeoutF + 4 * esk_scoreboard::TimeoutSlack + 40);
      read_err_record();
      read_pending(d0, src);
      env.msi.drv.release_target(esk_pkg::axi_addr_t'(a_fail));
      env.aplic_write(0, 32'(CspPage) + CspMsiTimeout, 32'd0);
    end
    wait_bs(a_fail, b0 + 1, 2 * LateCycles, {what, " failing B"});
    target(a_fail, 0);  // healthy from now on
    env.wait_fabric(60);
    read_err_record();
    case (c)
      0: begin
        read_pending(1, src);
        read_pending(0, src);
        w_new = writes_to(a_new);
        env.wire_set(src, 1'b0);
        env.wait_fabric(20);
        env.wire_set(src, 1'b1);
        env.wait_quiet();
        if (writes_to(a_new) != w_new + 1) begin
          env.sb.mismatch($sformatf(
                          "%s: the child's edge made %0d writes to its target, not 1",
                          what,
                          writes_to(
                              a_new
                          ) - w_new
                          ));
        end
      end
      1: begin
        read_pending(1, src);
        env.aplic_read(1, 32'h4000 + 32'h18, v);  // topi of the IDC of hart 0
        domaincfg(1, 1'b1, 1'b1);
        env.wait_quiet();
        read_pending(1, src);
      end
      2, 3, 5: begin
        read_pending(d0, src);
        w_new = writes_to(a_new);
        // Edge1: a rising edge; Edge0 (case 4 of the header): the input falls from 1.
        env.wire_set(src, 1'b0);
        if (c != 3) begin
          env.wait_fabric(20);
          env.wire_set(src, 1'b1);
        end
        env.wait_quiet();
        if (writes_to(a_new) != w_new + 1) begin
          env.sb.mismatch($sformatf(
                          "%s: the next edge made %0d writes to 0x%0h, not 1",
                          what,
                          writes_to(
                              a_new
                          ) - w_new,
                          a_new
                          ));
        end
      end
      default: begin
        read_pending(d0, src);
        w_new = writes_to(a_fail);
        env.wire_set(src, 1'b0);
        env.wait_fabric(20);
        env.wire_set(src, 1'b1);
        env.wait_quiet();
        if (writes_to(a_fail) != w_new) begin
          env.sb.mismatch(
              $sformatf("%s: the held source sent %0d messages", what, writes_to(a_fail) - w_new));
        end
        read_pending(d0, src);
        w_new = writes_to(a_ok);
        env.aplic_write(d0, OffTarget + 4 * (src - 1), msi_target(1, 0, take_eiid()));
        env.wait_quiet();
        if (writes_to(a_ok) != w_new + 1) begin
          env.sb.mismatch(
              $sformatf(
              "%s: the released source made %0d writes, not 1", what, writes_to(a_ok) - w_new));
        end
        read_pending(d0, src);
      end
    endcase
    read_err_record();
    // The source leaves the test: inactive in its domain, back with the root.
    env.aplic_write(0, OffSourcecfg + 4 * (src - 1), 32'(esk_pkg::SmInactive));
    env.wait_quiet();
  endtask

  virtual task body();
    domaincfg(0, 1'b1, 1'b1);
    domaincfg(1, 1'b1, 1'b1);
    msiaddr_mix(1'b1, 1'b1);
    targets_on();
    for (int unsigned c = 0; c < 6; c++) run_case(c);
    if (env.sb.late_b == 0) env.sb.mismatch({name, ": the late B of case 6 did not come"});
    $display("TEST repend_stale: 6 cases, %0d writes at the MSI manager port",
             env.msi.drv.writes.size());
  endtask

endclass
