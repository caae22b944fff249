// esk_test_ext_timeout: a B time-out retires the external write, so external delivery
// recovers from targets that never answer without a reset, and a late B completes nothing
// (architecture specification, section "AXI master to notifier"; AXI MSI master unit page,
// section "Slots and IDs"; register specification, section "Interpretations", msitimeout and
// re-pend).
//
// The scoreboard holds no port: every B and R (the error record, setip), every external write
// and line is compared with the reference model, which records a time-out, re-pends its
// source by the stale rule and ignores the write's late B. Beside it the test judges at the MSI
// manager port: the number of writes per target, the time a healthy message takes to leave, and
// that no AWID is used again while a write of that ID still owes its B (the responder's
// id_reuse). msitimeout is TimeoutF fabric cycles. The first child domain's messages are
// external (smsiaddrcfg outside the aperture); its targets are pages of the MSI address:
//   1. never, recovery: AxiMstOutstanding messages to a target that never answers; after they
//      have timed out, the error record and the sources' setip bits (pending and held by the
//      re-pend), then a message to a healthy target must be written within LeaveF cycles and
//      answered (each write slot's other AXI ID);
//   2. never, the pool's bound: AxiMstOutstanding more such messages; once they have timed out,
//      every slot has both AXI IDs held by retired writes (2 * AxiMstOutstanding writes without a
//      B, the AXI MSI master unit page's bound), so a healthy message must not be written for
//      BlockF cycles; then the silent target answers at last (late B, OKAY, in every ID's order):
//      no record, and the waiting healthy message leaves;
//   3. late, after the slot was reused: a message to a target that answers SLVERR LateF cycles
//      after its write (beyond the time-out); after its time-out a healthy message takes the
//      freed slot; the late SLVERR then arrives and records nothing, re-pends nothing, and the
//      healthy message is not affected (its source not pending).
// Last, the responder must have seen no AWID reused while a write of that ID was owed a B.
class esk_test_ext_timeout extends esk_test_ext_base;

  localparam int unsigned TimeoutF = 300;
  localparam int unsigned LateF = TimeoutF + 400;
  localparam int unsigned LeaveF = 200;
  localparam int unsigned BlockF = 600;
  int unsigned srcs[$];  // the sources of the silent target's messages, held after their re-pend

  function new(esk_env env_in);
    super.new(env_in, "ext_timeout");
    claim(ChkAxiB);
    claim(ChkAxiR);
    claim(ChkMsiOut);
    watchdog_cycles = 3000000;
  endfunction

  // A healthy message of a fresh source; with leave it must be written within LeaveF cycles
  // and answered, without it must not be written within BlockF cycles.
  task healthy(longint unsigned a_ok, string what, bit leave = 1'b1);
    int unsigned src;
    int unsigned w0;
    src = take_src();
    w0  = writes_to(a_ok);
    ext_source(1, src, esk_pkg::SmDetached, 1, 0, take_eiid());
    env.aplic_write(1, OffSetipnum, 32'(src));
    if (!leave) begin
      env.wait_fabric(BlockF);
      if (writes_to(a_ok) != w0) begin
        env.sb.mismatch($sformatf("%s %s: a write left while every slot was blocked", name, what));
      end
      return;
    end
    wait_writes(a_ok, w0 + 1, LeaveF, {what, ": healthy message"});
    wait_bs(a_ok, w0 + 1, LeaveF, {what, ": healthy B"});
    env.wait_fabric(20);
    read_pending(1, src);
  endtask

  // AxiMstOutstanding messages to a_never, then their time-out, record and re-pend.
  task wave(longint unsigned a_never, string what);
    int unsigned w0;
    int unsigned src;
    w0 = writes_to(a_never);
    for (int unsigned k = 0; k < cfg.AxiMstOutstanding; k++) begin
      src = take_src();
      srcs.push_back(src);
      ext_source(1, src, esk_pkg::SmDetached, 0, 0, take_eiid());
      env.aplic_write(1, OffSetipnum, 32'(src));
    end
    wait_writes(a_never, w0 + cfg.AxiMstOutstanding, LeaveF + 20 * cfg.AxiMstOutstanding, what);
    env.wait_fabric(TimeoutF + 4 * esk_scoreboard::TimeoutSlack + 40);
    read_err_record();
    foreach (srcs[k]) if (k >= srcs.size() - cfg.AxiMstOutstanding) read_pending(1, srcs[k]);
  endtask

  virtual task body();
    longint unsigned a_never;
    longint unsigned a_late;
    longint unsigned a_ok;
    int unsigned     src;
    int unsigned     w0;
    domaincfg(0, 1'b1, 1'b1);
    domaincfg(1, 1'b1, 1'b1);
    msiaddr_mix(1'b0, 1'b1);
    env.aplic_write(0, 32'(CspPage) + CspMsiTimeout, 32'(TimeoutF));
    targets_on();
    a_never = addr_of(1, 0, 0);
    a_ok    = addr_of(1, 1, 0);
    a_late  = addr_of(1, 0, 1);
    target(a_never, -1);
    target(a_ok, 0);
    target(a_late, int'(LateF), esk_pkg::AxiRespSlverr);
    // 1. Targets that never answer: recovery without a reset.
    wave(a_never, "first wave");
    healthy(a_ok, "after the first wave");
    // 2. The pool's bound: every slot blocked until a late B.
    wave(a_never, "second wave");
    w0 = writes_to(a_ok);
    healthy(a_ok, "every slot blocked", 1'b0);
    env.msi.drv.release_target(esk_pkg::axi_addr_t'(a_never));
    wait_bs(a_never, writes_to(a_never), 4000, "released target");
    wait_writes(a_ok, w0 + 1, LeaveF, "the blocked healthy message after the late B");
    env.wait_fabric(60);
    read_err_record();
    // 3. A target that answers after the time-out, its slot already taken by another message.
    src = take_src();
    w0  = writes_to(a_late);
    ext_source(1, src, esk_pkg::SmDetached, 0, 1, take_eiid());
    env.aplic_write(1, OffSetipnum, 32'(src));
    wait_writes(a_late, w0 + 1, LeaveF, "late target");
    env.wait_fabric(TimeoutF + 4 * esk_scoreboard::TimeoutSlack + 40);
    read_err_record();
    read_pending(1, src);
    healthy(a_ok, "late target timed out");
    wait_bs(a_late, bs_to(a_late) + 1, LateF, "late B");
    env.wait_fabric(60);
    read_err_record();
    read_pending(1, src);
    healthy(a_ok, "after the late B");
    env.wait_quiet();
    if (env.msi.drv.id_reuse != 0) begin
      env.sb.mismatch($sformatf(
                      "%s: %0d AWs reused an ID whose B was still owed (first to 0x%0h)",
                      name,
                      env.msi.drv.id_reuse,
                      env.msi.drv.reuse_log[0]
                      ));
    end
    if (env.sb.late_b < 2 * cfg.AxiMstOutstanding + 1) begin
      env.sb.mismatch($sformatf(
                      "%s: %0d late B reached the scoreboard, expected %0d",
                      name,
                      env.sb.late_b,
                      2 * cfg.AxiMstOutstanding + 1
                      ));
    end
    // The held sources leave the test.
    foreach (srcs[k]) env.aplic_write(1, OffSourcecfg + 4 * (srcs[k] - 1), 32'd0);
    env.aplic_write(1, OffSourcecfg + 4 * (src - 1), 32'd0);
    $display("TEST ext_timeout: %0d writes, %0d late B, %0d AWs reusing an owed ID",
             env.msi.drv.writes.size(), env.sb.late_b, env.msi.drv.id_reuse);
  endtask

endclass
