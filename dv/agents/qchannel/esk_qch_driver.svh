// esk_qch_driver: the Q-channel controller of the testbench (the SoC's clock controller).
//
// Function: request() lowers QREQn in Q_RUN and waits for the answer (QACCEPTn low or QDENY
// high); leave() raises QREQn again after an answer, first restarting the fabric clock if it
// was stopped, and waits for Q_RUN; stop_clock() stops the fabric clock, allowed only in
// Q_STOPPED. cycle() is one whole handshake with the controller's policy: after an accept it
// stops the fabric clock (chance stop_pct), waits until QACTIVE is high or dwell_max always-on
// cycles have passed, restarts the clock and leaves. run_auto() repeats cycle() with random
// gaps while auto_on is set. The controller never withdraws a request before it is answered
// and never raises QREQn before an answer (architecture specification, "Power states").
// Errors: an answer that does not come within answer_limit always-on cycles, or a return to
// Q_RUN that does not come within leave_limit, is reported to the subscribers.
// Timing: QREQn changes at a random time within an always-on period (asynchronous), or, with
// request_at(), a given number of picoseconds after a rising edge of clk_aon_i.
class esk_qch_driver;

  virtual esk_qch_if vif;
  esk_clk_ctrl       clk;
  esk_qch_monitor    mon;
  int unsigned       aon_ps;
  int unsigned       stop_pct;
  int unsigned       dwell_max;
  int unsigned       gap_max;  // always-on cycles between automatic requests, at most
  int unsigned       answer_limit;
  int unsigned       leave_limit;
  bit                auto_on;
  bit                busy;  // a handshake of this driver is in progress
  int unsigned       requests;

  function new(virtual esk_qch_if vif_in, esk_clk_ctrl clk_in, esk_qch_monitor mon_in,
               int unsigned aon_ps_in);
    vif          = vif_in;
    clk          = clk_in;
    mon          = mon_in;
    aon_ps       = aon_ps_in;
    stop_pct     = 100;
    dwell_max    = 200;
    gap_max      = 100;
    answer_limit = 2000;
    leave_limit  = 1000;
    auto_on      = 1'b0;
    busy         = 1'b0;
    requests     = 0;
  endfunction

  task start();
    vif.qreqn = 1'b1;
  endtask

  function bit in_run();
    return vif.qreqn === 1'b1 && vif.qacceptn === 1'b1 && vif.qdeny === 1'b0;
  endfunction

  function bit stopped();
    return vif.qreqn === 1'b0 && vif.qacceptn === 1'b0;
  endfunction

  // Waits for an answer; accepted is 1 for QACCEPTn low, 0 for QDENY high.
  task wait_answer(output bit accepted, output bit answered);
    answered = 1'b0;
    accepted = 1'b0;
    for (int unsigned n = 0; n < answer_limit; n++) begin
      @(posedge vif.clk_aon_i);
      #1;
      if (vif.qacceptn === 1'b0 || vif.qdeny === 1'b1) begin
        answered = 1'b1;
        accepted = (vif.qacceptn === 1'b0);
        return;
      end
    end
    mon.error($sformatf("no answer to QREQn within %0d always-on cycles", answer_limit));
  endtask

  // Lowers QREQn offset_ps after the next rising edge of the always-on clock (offset_ps below
  // the period), then waits for the answer.
  task request_at(int unsigned offset_ps, output bit accepted);
    bit answered;
    while (!in_run()) @(posedge vif.clk_aon_i);
    busy = 1'b1;
    @(posedge vif.clk_aon_i);
    #(offset_ps);
    vif.qreqn = 1'b0;
    requests++;
    wait_answer(accepted, answered);
  endtask

  // Lowers QREQn at a random time and waits for the answer.
  task request(output bit accepted);
    request_at(1 + $urandom_range(aon_ps - 2), accepted);
  endtask

  // Stops the fabric clock; only in Q_STOPPED.
  task stop_clock();
    if (!stopped()) begin
      mon.error("the controller would stop the fabric clock outside Q_STOPPED");
      return;
    end
    clk.stop_fabric();
  endtask

  // Raises QREQn after the answer (the fabric clock restarted first, some fabric periods
  // before) and waits for Q_RUN.
  task leave();
    if (!clk.fabric_running()) begin
      clk.start_fabric();
      #(2000 * (2 + $urandom_range(6)));
    end
    #($urandom_range(aon_ps - 1) + 1);
    vif.qreqn = 1'b1;
    for (int unsigned n = 0; n < leave_limit; n++) begin
      @(posedge vif.clk_aon_i);
      #1;
      if (in_run()) begin
        busy = 1'b0;
        return;
      end
    end
    mon.error($sformatf("no return to Q_RUN within %0d always-on cycles", leave_limit));
    busy = 1'b0;
  endtask

  // Waits in Q_STOPPED until QACTIVE is high or max_cycles always-on cycles have passed.
  task dwell(int unsigned max_cycles);
    for (int unsigned n = 0; n < max_cycles; n++) begin
      @(posedge vif.clk_aon_i);
      if (vif.qactive === 1'b1) return;
    end
  endtask

  // One handshake with the controller's policy; returns whether it was accepted.
  task cycle(output bit accepted);
    request(accepted);
    if (accepted) begin
      if ($urandom_range(99) < stop_pct) stop_clock();
      dwell(1 + $urandom_range(dwell_max));
    end else begin
      repeat ($urandom_range(4)) @(posedge vif.clk_aon_i);
    end
    leave();
  endtask

  task run_auto();
    bit accepted;
    while (auto_on) begin
      repeat (1 + $urandom_range(gap_max)) @(posedge vif.clk_aon_i);
      if (!auto_on) break;
      cycle(accepted);
    end
  endtask

  // Ends the automatic requests and waits until the channel is back in Q_RUN.
  task stop_auto();
    auto_on = 1'b0;
    while (busy || !in_run()) @(posedge vif.clk_aon_i);
  endtask

endclass
