// esk_test_pwr_rsp_hold: a hart that holds its response ready low across a cluster quiesce, on
// both configurations.
//
// Rule under test (register specification, "Hart CSR port", and the valid/ready rule of the hart
// port in the architecture specification, "Interfaces"): a valid response is held, stable, until
// the hart takes it; a cluster quiesce never withdraws it. The CSR agent's monitor checks that
// rule at every hart port in every test (esk_csr_monitor: "response valid fell before ready");
// this test makes the case that a quiesce would have to break it.
// Stimulus, per step, on the cluster's first hart (its machine file with eidelivery 1, every
// identity enabled, one identity pending): an access of kind k (a claim, a topei read, an eie Set
// of a bit already set) whose answer the hart does not take; once the answer is valid at the port,
// SLEEP = 1 is written in clctrl, and the hart raises rsp_ready d hart cycles after the answer
// appeared, for d in HoldCycles and the longest hold that the port rule allows (integration
// guide, "Reset-domain crossings": during a quiesce the core takes an offered answer within
// StopTimeout, 128 fabric cycles), from before the quiesce request to near its time-out; then
// ASLEEP is awaited, SLEEP = 0 written and ASLEEP awaited low.
// Checks: the monitor's port rules (a valid that falls before ready is a protocol error, so a
// mismatch); the answer taken is the model's (scoreboard), a claim's identity reads 0 after the
// wake (the taken answer was not rolled back: architecture specification, "Power and quiesce
// interfaces", a claim whose answer its hart took is never re-pended) and a new MSI of it is
// delivered; SLEEP = 1 reaches ASLEEP within PollLimit reads after the answer is taken.
class esk_test_pwr_rsp_hold extends esk_test_pwr_base;

  localparam int unsigned NumHolds = 8;
  // Hart cycles; the last entry is replaced by the longest hold the port rule allows.
  localparam int unsigned HoldCycles[NumHolds] = '{0, 1, 2, 4, 8, 16, 32, 0};
  // The port rule (integration guide, "Reset-domain crossings"): during a cluster quiesce the core
  // takes every offered answer within StopTimeout, 128 fabric cycles.
  localparam int unsigned PortRuleF = 128;

  localparam int unsigned DoneLimit = 4000;  // fabric cycles from SLEEP = 1 to the take

  int unsigned id;
  int unsigned n_steps;

  function new(esk_env env_in);
    super.new(env_in, "pwr_rsp_hold");
    claim(ChkAxiB);
    claim(ChkCsr);
    watchdog_cycles = 2000000;
    n_steps         = 0;
  endfunction

  task step(int unsigned c, int unsigned k, int unsigned d);
    int unsigned h;
    esk_csr_item it;
    bit          p;
    int unsigned got;
    h = c * cfg.HartsPerCluster;
    case (k)
      0: it = new(esk_pkg::CsrOpWrite, esk_pkg::CsrRegTopei, esk_pkg::PrivM, 0, '0, '0);
      1: it = new(esk_pkg::CsrOpRead, esk_pkg::CsrRegTopei, esk_pkg::PrivM, 0, '0, '0);
      default: begin
        it = new(
            esk_pkg::CsrOpSet,
            esk_pkg::CsrRegIreg,
            esk_pkg::PrivM,
            0,
            ireg_sel(
                id, 1'b1
            ),
            64'd1 << ireg_bit(
                id
            )
        );
      end
    endcase
    env.csr[h].drv.rsp_ready_pct = 0;
    fork
      env.csr[h].access(it);
    join_none
    while (env.csr_vifs[h].rsp_valid !== 1'b1) @(posedge env.csr_vifs[h].clk_i);
    cluster_asleep[c] = 1'b1;
    for (int unsigned j = 0; j < cfg.HartsPerCluster; j++) begin
      env.sb.hold_lines[c*cfg.HartsPerCluster+j] = 1'b1;
    end
    fork
      begin
        repeat (d) @(posedge env.csr_vifs[h].clk_i);
        env.csr[h].drv.rsp_ready_pct = 100;
      end
    join_none
    csp_write(OffClctrl + 8 * c, 32'd1);
    for (int unsigned n = 0; n < DoneLimit && !it.done; n++) env.wait_fabric(1);
    if (!it.done) begin
      // The answer was withdrawn (the monitor has reported it): the access ends unanswered.
      check(1'b0, $sformatf("hart %0d: the access held across the quiesce was never answered", h));
      env.csr[h].drv.flush();
      env.sb.csr_abandon(h);
      while (!it.done) env.wait_fabric(1);
    end
    wait_asleep(c, 1'b1);
    env.csr[h].drv.rsp_ready_pct = 60;
    wake_up(c);
    if (k == 0 && !it.aborted) begin
      eip_bit_unchecked(h, esk_pkg::FileM, id, p);
      check(!p, $sformatf(
            {
              "hart %0d: identity %0d pending again after the wake although the ",
              "hart took the claim's answer (held %0d hart cycles)"
            },
            h,
            id,
            d
            ));
      env.imsic_msi(h, esk_pkg::FileM, id);
      env.topei(h, esk_pkg::FileM, 1'b0, got);
    end
    env.wait_quiet();
    env.check_lines();
    $display("TEST pwr_rsp_hold: cluster %0d access %0d, ready held %0d hart cycles: taken", c, k,
             d);
    n_steps++;
  endtask

  virtual task body();
    int unsigned last;
    int unsigned max_hold;
    last     = cfg.NumClusters - 1;
    // The hold starts when the answer is offered, before the quiesce; 8 hart cycles of margin
    // for the driver's edge and the synchronizers.
    max_hold = int'((PortRuleF * env.fabric_ps) / env.hart_ps) - 8;
    id       = rand_id();
    for (int unsigned c = 0; c <= last; c += (last == 0) ? 1 : last) begin
      open_file(c * cfg.HartsPerCluster, esk_pkg::FileM, id);
      enable_all_ids(c * cfg.HartsPerCluster, esk_pkg::FileM);
      env.imsic_msi(c * cfg.HartsPerCluster, esk_pkg::FileM, id);
    end
    env.wait_quiet();
    env.check_lines();
    for (int unsigned c = 0; c <= last; c += (last == 0) ? 1 : last) begin
      for (int unsigned n = 0; n < NumHolds; n++) begin
        for (int unsigned k = 0; k < 3; k++)
        step(c, k, (n == NumHolds - 1) ? max_hold : HoldCycles[n]);
      end
    end
    check(n_steps == NumHolds * 3 * ((last == 0) ? 1 : 2), "not every step ran");
  endtask

endclass
