// esk_test_pwr_claim_reset: a cluster reset in each stage of a claim's crossing and bank
// operation, on both configurations.
//
// Stimulus: hart 0's machine file holds one pending, enabled identity (an MSI); a claim (topei
// write) is issued at its CSR port and the cluster's reset input (rst_hart_ni) is asserted k
// hart cycles after the claim's request handshake, for k = 0..Stages-1 (the request crossing,
// the engine, the Clear in the file bank, the answer crossing back, the answer waiting at the
// port with response ready low); the reset is held a few hart periods and released, and the
// hart reads topei again. The hart's CSR events and lines are taken out of the scoreboard for
// the step (hold_csr, hold_lines), since the reference model applies a claim at its request.
// Checks (port-level oracle of the architecture specification, "Power and quiesce interfaces"
// and the requirements' respin corner: no claim is lost across a cluster reset, and the claim
// and its rollback are atomic): if the claim's answer was taken at the port more than the
// confirmation delay before the reset, topei reads 0 afterwards (the identity was claimed once);
// if it was not taken, topei reads the identity (pending again). An answer taken within the
// confirmation delay before the reset (the hart CSR channel's unit page, "Owed answers and
// rollback": the synchronizer, two stages, plus two fabric cycles, counted from the hart clock
// edge of the take) may be rolled back as that page states, so there topei reads 0 or the
// identity, and nothing else. The model is then brought to the block's state by the same claim
// when the block kept it, and the scoreboard's checks resume.
class esk_test_pwr_claim_reset extends esk_test_pwr_base;

  localparam int unsigned Stages = 24;
  // The confirmation delay of a taken answer in fabric cycles: the synchronizer's two stages
  // plus the two-cycle confirmation (hart CSR channel unit page, "Owed answers and rollback").
  localparam int unsigned ConfirmCycles = 2 + 2;

  int unsigned n_window;  // answers taken within the confirmation delay before the reset
  int unsigned n_window_rolled;  // of those, rolled back

  function new(esk_env env_in);
    super.new(env_in, "pwr_claim_reset");
    claim(ChkAxiB);
    claim(ChkCsr);
    claim(ChkLine);
  endfunction

  task one(int unsigned k);
    esk_csr_item       it;
    esk_pkg::csr_req_t req;
    esk_pkg::csr_rsp_t rsp;
    esk_pkg::csr_rsp_t unused;
    int unsigned       id;
    int unsigned       got;
    bit                taken;
    longint unsigned   reset_time;
    longint unsigned   lead_ps;
    bit                in_window;
    id = rand_id();
    env.imsic_msi(0, esk_pkg::FileM, id);
    env.wait_quiet();
    env.check_lines();
    env.sb.hold_csr[0] = 1'b1;
    env.sb.hold_lines[0] = 1'b1;
    it = new(esk_pkg::CsrOpWrite, esk_pkg::CsrRegTopei, esk_pkg::PrivM, 0, '0, '0);
    req = it.req;
    fork
      env.csr[0].access(it);
      begin
        while (!env.csr[0].mon.outstanding) @(posedge env.csr_vifs[0].clk_i);
        repeat (k) @(posedge env.csr_vifs[0].clk_i);
        #(1 + rnd(int'(env.hart_ps) - 2));
        env.rst_vif.hart_n[0] = 1'b0;
        reset_time            = longint'($time);
        taken                 = it.done && !it.aborted;
        env.csr[0].drv.flush();
      end
    join_any
    while (env.rst_vif.hart_n[0] !== 1'b0) @(posedge env.imsic_vif.clk_i);
    #(env.hart_ps * (3 + rnd(4)));
    env.rst_vif.hart_n[0] = 1'b1;
    while (!it.done) @(posedge env.imsic_vif.clk_i);
    env.wait_fabric(64);
    env.csr_access(0, esk_pkg::CsrOpRead, esk_pkg::CsrRegTopei, esk_pkg::PrivM, 0, '0, '0, rsp);
    got     = 32'(rsp.rdata[26:16]);
    lead_ps = taken ? reset_time - it.rsp_time : 0;
    $display("%s", $sformatf("TEST pwr_claim_reset: reset %0d hart cycles in, taken %0b %s %0d", k,
                             taken, "lead ps", lead_ps));
    in_window = taken && (lead_ps <= longint'(ConfirmCycles) * env.fabric_ps);
    if (in_window) begin
      n_window++;
      if (got == id) n_window_rolled++;
      check(got == 0 || got == id, $sformatf(
            {
              "reset %0d ps after the hart took a claim's answer (within the confirmation ",
              "delay): topei reads %0d, neither 0 nor the identity %0d"
            },
            lead_ps,
            got,
            id
            ));
      if (got == 0) unused = env.sb.model.csr_access(0, req);
    end else if (taken) begin
      check(got == 0, $sformatf(
            {
              "reset %0d hart cycles into a claim whose answer was taken %0d ps before it ",
              "(confirmation delay %0d ps): topei reads %0d"
            },
            k,
            lead_ps,
            longint'(ConfirmCycles) * env.fabric_ps,
            got
            ));
      unused = env.sb.model.csr_access(0, req);
    end else begin
      check(got == id, $sformatf(
            {
              "reset %0d hart cycles into a claim not answered: topei reads %0d, ",
              "the identity %0d is lost"
            },
            k,
            got,
            id
            ));
    end
    env.sb.hold_csr[0] = 1'b0;
    env.sb.release_lines(0, env.sb.csr_bound());
    env.claim_all(0, esk_pkg::FileM);
    env.wait_quiet();
  endtask

  virtual task body();
    n_window        = 0;
    n_window_rolled = 0;
    open_file(0, esk_pkg::FileM, 1);
    enable_all_ids(0, esk_pkg::FileM);
    env.wait_quiet();
    env.csr[0].drv.rsp_ready_pct = 30;
    for (int unsigned k = 0; k < Stages; k++) one(k);
    env.csr[0].drv.rsp_ready_pct = 60;
    $display("TEST pwr_claim_reset: %0d answers taken within the confirmation delay, %0d %s",
             n_window, n_window_rolled, "of them rolled back");
  endtask

endclass
