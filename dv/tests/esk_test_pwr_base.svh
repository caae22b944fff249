// esk_test_pwr_base: the base of the power tests (Q-channel, deep idle, cluster sleep and wake).
//
// Function: helpers on top of esk_test_base: Q-channel requests through the agent, entry into
// and exit from deep idle (the fabric clock stopped by the clock controller; while it is stopped
// the scoreboard checks that every hart's lines hold their level, and reopens their windows from
// the model when the Q-channel is back in Q_RUN, since its latency bounds assume a running
// fabric clock), waits in always-on cycles, the check of a port-level oracle (a failed one is a
// scoreboard mismatch), and the control and status page registers through the APLIC port
// (register specification, "Control and status page": AplicBase + 0x2_0000). Cluster sleep
// holds no line check: the quiesce resets the cluster's crossings but not its line
// synchronizers, which only the cluster's own reset clears (hart CSR channel unit page, "Clocks,
// resets, quiesce and rollback"), so a sleeping cluster's lines follow its files while its hart
// clock runs; a powered-down cluster (clock stopped, reset held) gives no sample, and from its
// reset's release the scoreboard reopens the lines with the synchronizers' bound.
// Bounds (always-on cycles A, from the power controller unit page, "Cycle budgets", with
// margin for the synchronizers and the reference clock ratio of the testbench): an idle block
// answers a request within AcceptBound, returns to Q_RUN within LeaveBound of QREQn rising.
class esk_test_pwr_base extends esk_test_base;

  localparam int unsigned AcceptBound = 30;  // budget about 12 A
  localparam int unsigned LeaveBound = 30;  // budget about 8 A
  localparam int unsigned CspBase = 32'h2_0000;  // page offset from AplicBase
  localparam int unsigned OffClctrl = 32'h100;
  localparam int unsigned OffClstatus = 32'h104;
  localparam int unsigned OffPwrstatus = 32'h010;
  localparam int unsigned PollLimit = 64;  // clstatus reads while waiting for ASLEEP

  bit cluster_asleep[esk_pkg::MaxHarts];  // SLEEP written 1 and ASLEEP not yet seen low again

  function new(esk_env env_in, string name_in);
    super.new(env_in, name_in);
    foreach (cluster_asleep[c]) cluster_asleep[c] = 1'b0;
  endfunction

  function void check(bit ok, string what);
    if (!ok) env.sb.mismatch(what);
  endfunction

  task wait_aon(int unsigned n);
    repeat (n) @(posedge env.qch_vif.clk_aon_i);
  endtask

  function longint unsigned aon_now();
    return env.qch.mon.aon_cycles;
  endfunction

  function int unsigned qstate();
    return env.qch.mon.state;
  endfunction

  // Waits until QACTIVE is low (the block idle in Q_RUN), at most limit always-on cycles.
  task wait_qactive_low(int unsigned limit = 400);
    for (int unsigned n = 0; n < limit; n++) begin
      if (env.qch_vif.qactive === 1'b0) return;
      wait_aon(1);
    end
    check(1'b0, $sformatf("QACTIVE still high %0d always-on cycles after the traffic ended", limit
          ));
  endtask

  task hold_lines();
    for (int unsigned h = 0; h < cfg.NumHarts; h++) env.sb.hold_lines[h] = 1'b1;
  endtask

  // Reopens the line checks of every hart whose cluster is not asleep.
  task release_lines();
    for (int unsigned h = 0; h < cfg.NumHarts; h++) begin
      if (!cluster_asleep[h/cfg.HartsPerCluster]) env.sb.release_lines(h, env.sb.aplic_bound());
    end
  endtask

  // Requests and waits for the answer; checks the bound of an idle block when idle is set.
  task request(output bit accepted, input bit idle = 1'b0);
    longint unsigned t0;
    t0 = aon_now();
    env.qch.drv.request(accepted);
    if (idle) begin
      check(accepted, "an idle block denied a quiesce request");
      check(aon_now() - t0 <= AcceptBound, $sformatf(
            "the idle block answered after %0d always-on cycles (bound %0d)",
            aon_now() - t0,
            AcceptBound
            ));
    end
  endtask

  // Stops the fabric clock in Q_STOPPED (the scoreboard's deep-idle line rule applies).
  task stop_fabric();
    env.pwr_cov.fabric_stopped = 1'b1;
    env.qch.drv.stop_clock();
  endtask

  // Leaves Q_STOPPED or Q_DENIED (restarting the clock; the scoreboard reopens the lines).
  task leave();
    longint unsigned t0;
    t0 = aon_now();
    env.qch.drv.leave();
    env.pwr_cov.fabric_stopped = 1'b0;
    check(
        aon_now() - t0 <= LeaveBound + 8, $sformatf(
        "the return to Q_RUN took %0d always-on cycles (bound %0d)", aon_now() - t0, LeaveBound + 8
        ));
  endtask

  // One MSI, its line, and its claim, checked by the scoreboard: the block works.
  task msi_and_claim(int unsigned hart, int unsigned file);
    int unsigned id;
    int unsigned got;
    id = rand_id();
    env.eie_set(hart, file, id);
    env.imsic_msi(hart, file, id);
    env.check_lines();
    env.topei(hart, file, 1'b1, got);
    env.check_lines();
  endtask

  // An MSI write to hart 0's machine file whose B the manager does not take: the ingress stays
  // busy until bready_pct is restored.
  task hold_b(output esk_axi_item it);
    env.imsic.drv.bready_pct = 0;
    it = esk_axi_item::new_write1(env.rand_id(), env.file_addr(0, esk_pkg::FileM), 3'd2,
                                  {32'd0, 32'(rand_id())}, 8'h0F);
    env.axi_send(PortImsic, it);
    while (env.imsic.drv.aw_q.size() != 0 || env.imsic.drv.w_q.size() != 0) env.wait_fabric(1);
    env.wait_fabric(16);
  endtask

  task release_b(esk_axi_item it);
    env.imsic.drv.bready_pct = 75;
    while (!it.done) env.wait_fabric(1);
  endtask

  // Control and status page: 32-bit registers at AplicBase + 0x2_0000 through the APLIC port.
  task csp_write(int unsigned off, logic [31:0] value);
    esk_axi_item        it;
    esk_pkg::axi_addr_t a;
    a = cfg.AplicBase + 64'(CspBase) + 64'(off);
    it = esk_axi_item::new_write1(env.rand_id(), a, 3'd2, a[2] ? {value, 32'd0} : {32'd0, value},
                                  a[2] ? 8'hF0 : 8'h0F);
    env.axi(PortAplic, it);
    check(it.bresp == 2'b00, $sformatf("page write at 0x%03h answered %0d", off, it.bresp));
  endtask

  task csp_read(int unsigned off, output logic [31:0] value);
    esk_axi_item        it;
    esk_pkg::axi_addr_t a;
    a  = cfg.AplicBase + 64'(CspBase) + 64'(off);
    it = esk_axi_item::new_read(env.rand_id(), a, 8'd0, 3'd2, esk_pkg::AxiBurstIncr);
    env.axi(PortAplic, it);
    value = a[2] ? it.rdata[0][63:32] : it.rdata[0][31:0];
    check(it.rresp[0] == 2'b00, $sformatf("page read at 0x%03h answered %0d", off, it.rresp[0]));
  endtask

  // Cluster sleep through the page: SLEEP in clctrl, ASLEEP in clstatus.
  task wait_asleep(int unsigned c, bit value);
    logic [31:0] v;
    for (int unsigned n = 0; n < PollLimit; n++) begin
      csp_read(OffClstatus + 8 * c, v);
      if (v[0] == value) begin
        if (!value) env.sb.model.csp.cl_released(c);
        return;
      end
      env.wait_fabric(8);
    end
    check(1'b0, $sformatf("cluster %0d: ASLEEP did not become %0d", c, value));
    $display("FAIL: cluster %0d: ASLEEP did not become %0d", c, value);
    $fatal(1, "FAIL");
  endtask

  task sleep(int unsigned c);
    cluster_asleep[c] = 1'b1;
    csp_write(OffClctrl + 8 * c, 32'd1);
    wait_asleep(c, 1'b1);
  endtask

  // SLEEP = 0, ASLEEP awaited low; then the lines of the cluster's harts that a test held
  // through the sleep (for its own oracle) are reopened from the model.
  task wake_up(int unsigned c);
    int unsigned h;
    csp_write(OffClctrl + 8 * c, 32'd0);
    wait_asleep(c, 1'b0);
    cluster_asleep[c] = 1'b0;
    for (int unsigned j = 0; j < cfg.HartsPerCluster; j++) begin
      h = c * cfg.HartsPerCluster + j;
      if (env.sb.hold_lines[h]) env.sb.release_lines(h, env.sb.csr_bound());
    end
  endtask

  // Every legal transition of the Q-channel state diagram happened at least once.
  function void check_all_transitions();
    int unsigned from[7];
    int unsigned to  [7];
    from = '{
        esk_pkg::QRun,
        esk_pkg::QRequest,
        esk_pkg::QRequest,
        esk_pkg::QStopped,
        esk_pkg::QExit,
        esk_pkg::QDenied,
        esk_pkg::QContinue
    };
    to = '{
        esk_pkg::QRequest,
        esk_pkg::QStopped,
        esk_pkg::QDenied,
        esk_pkg::QExit,
        esk_pkg::QRun,
        esk_pkg::QContinue,
        esk_pkg::QRun
    };
    for (int unsigned k = 0; k < 7; k++) begin
      check(env.qch.mon.trans[from[k]][to[k]] != 0, $sformatf(
            "the transition %s to %s never happened",
            esk_qch_monitor::state_name(
                from[k]
            ),
            esk_qch_monitor::state_name(
                to[k]
            )
            ));
    end
  endfunction

endclass
