// esk_test_pwr_rst_sweep: a cluster reset (rst_hart_ni) at every fabric-clock phase offset and in
// every stage of an access in the fabric-side CSR engine, judged at the ports, on both
// configurations.
//
// Rule under test (architecture specification, "Power and quiesce interfaces", reset domains):
// the cluster reset is asynchronous and may come at any moment; it reaches the fabric half of the
// cluster's crossings as a reset asserted and released in the fabric clock, and the CSR engines
// act on the crossing state only through it, so no phase of the reset's edge against the fabric
// clock can leave an engine waiting for an event that never comes. After every cluster reset:
// the cluster's harts get answers again, a quiesce request of the idle block is accepted within
// its bound, and a cluster quiesce (SLEEP = 1) completes.
// Stimulus: the cluster's first hart h, its machine file with eidelivery 1, every identity
// enabled and one identity pending (an MSI). Per step one access of kind k (a topei read: the
// execute stage; a claim: the claim port, its capture, the wait for its row write and top_busy;
// an eie Set of a bit already set: the bank port, its response and top_busy; an eidelivery Set
// of 1: the interrupt-register port twice) and the cluster's reset asserted s free-running
// fabric edges after the access's request handshake at the hart port plus p picoseconds, for
// s = 0..Stages-1 and p = 0 (the reset's edge in the timestep of a fabric edge) and every
// PhaseStep picoseconds of the fabric period; the hart clock's period follows the seed (three
// seeds give three ratios) and its phase drifts against the fabric clock from step to step. The
// reset is held 3..6 hart periods and released asynchronously.
// Checks, after each release (each a FAIL that ends the test, since an engine that waits forever
// stops every later step): every hart of the cluster answers a topei read within AnswerBound;
// every AnswerEvery-th step, and in every step of the last phase, the idle block accepts a quiesce
// request within the bound of esk_test_pwr_base and returns to Q_RUN, and SLEEP = 1 reaches ASLEEP
// within PollLimit reads (and SLEEP = 0 releases it). A claim cut by the reset: its identity reads
// pending afterwards if the hart had not taken the answer, and 0 if it took it longer than the
// confirmation delay before the reset (hart CSR channel unit page, "Owed answers and rollback");
// either value within that delay; the model then takes the block's outcome read at the port. Every
// other access kind leaves the state unchanged whether or not it completes, so the model is exact.
// Not shown: Verilator has two-state logic, so an X or a random value on the flops that the
// reset's asynchronous edge reaches cannot be simulated; the deliberate test bug of the test plan
// makes such a split visible at the ports on a copy of the design.
class esk_test_pwr_rst_sweep extends esk_test_pwr_base;

  localparam int unsigned NumKinds = 4;
  localparam int unsigned ConfirmCycles = 2 + 2;  // as in esk_test_pwr_claim_reset
  localparam int unsigned BigHarts = 8;  // above: the tensor-array sizing

  typedef enum int unsigned {
    KTopeiRead,
    KClaim,
    KEieSet,
    KIregSet
  } kind_e;

  int unsigned stages;  // fabric edges swept after the request handshake
  int unsigned phase_step;  // ps
  int unsigned answer_every;  // the Q-channel and cluster quiesce checks every n-th step
  longint unsigned answer_bound_ps;
  int unsigned hart;
  int unsigned cluster;
  int unsigned id;  // the pending identity of the machine file
  int unsigned n_steps;
  int unsigned n_taken;
  int unsigned n_cut;
  int unsigned n_rolled;

  function new(esk_env env_in);
    int unsigned v;
    super.new(env_in, "pwr_rst_sweep");
    claim(ChkAxiB);
    claim(ChkCsr);
    stages       = 16;
    phase_step   = (cfg.NumHarts > BigHarts) ? 500 : 250;
    answer_every = (cfg.NumHarts > BigHarts) ? 8 : 2;
    if ($value$plusargs("rst_sweep_stages=%d", v)) stages = v;
    if ($value$plusargs("rst_sweep_phase_step=%d", v)) phase_step = (v == 0) ? 1 : v;
    if ($value$plusargs("rst_sweep_answer_every=%d", v)) answer_every = (v == 0) ? 1 : v;
    // A topei read from an idle cluster: the claim response bound of the architecture (8 hart
    // cycles) plus the fabric part and the port's three cycles after reset, with margin.
    answer_bound_ps = 200 * env_in.fabric_ps + 40 * env_in.hart_ps;
    watchdog_cycles = 6000000;
    n_steps         = 0;
    n_taken         = 0;
    n_cut           = 0;
    n_rolled        = 0;
  endfunction

  static function string kind_name(kind_e k);
    case (k)
      KTopeiRead: return "topei read";
      KClaim:     return "claim";
      KEieSet:    return "eie set";
      default:    return "eidelivery set";
    endcase
  endfunction

  function esk_csr_item make_item(kind_e k);
    esk_csr_item it;
    case (k)
      KTopeiRead: it = new(esk_pkg::CsrOpRead, esk_pkg::CsrRegTopei, esk_pkg::PrivM, 0, '0, '0);
      KClaim:     it = new(esk_pkg::CsrOpWrite, esk_pkg::CsrRegTopei, esk_pkg::PrivM, 0, '0, '0);
      KEieSet: begin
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
      default: begin
        it = new(
            esk_pkg::CsrOpSet,
            esk_pkg::CsrRegIreg,
            esk_pkg::PrivM,
            0,
            esk_pkg::IselEidelivery,
            64'd1
        );
      end
    endcase
    return it;
  endfunction

  function void fail_now(string what);
    check(1'b0, what);
    $display("FAIL: %s", what);
    env.report_hang();
    $fatal(1, "FAIL");
  endfunction

  // One access of hart j with a bound on its answer.
  task bounded_read(int unsigned j, string when);
    esk_csr_item     it;
    longint unsigned t0;
    it = new(esk_pkg::CsrOpRead, esk_pkg::CsrRegTopei, esk_pkg::PrivM, 0, '0, '0);
    t0 = longint'($time);
    fork
      env.csr[j].access(it);
    join_none
    while (!it.done && longint'($time) - t0 <= answer_bound_ps) env.wait_fabric(1);
    if (!it.done) begin
      fail_now($sformatf(
               "hart %0d: no answer to a topei read within %0d ps %s", j, answer_bound_ps, when));
    end
  endtask

  // The idle block accepts a quiesce request and a cluster quiesce completes.
  task judge_power(string when);
    bit          accepted;
    logic [31:0] v;
    bit          seen;
    env.wait_quiet();
    wait_qactive_low();
    request(accepted, 1'b1);
    if (!accepted) fail_now($sformatf("an idle block denied a quiesce request %s", when));
    leave();
    cluster_asleep[cluster] = 1'b1;
    for (int unsigned j = 0; j < cfg.HartsPerCluster; j++) begin
      env.sb.hold_lines[cluster*cfg.HartsPerCluster+j] = 1'b1;
    end
    csp_write(OffClctrl + 8 * cluster, 32'd1);
    seen = 1'b0;
    for (int unsigned n = 0; n < PollLimit && !seen; n++) begin
      csp_read(OffClstatus + 8 * cluster, v);
      seen = v[0];
      if (!seen) env.wait_fabric(8);
    end
    if (!seen)
      fail_now($sformatf("cluster %0d: the cluster quiesce did not complete %s", cluster, when));
    wake_up(cluster);
  endtask

  task step(kind_e k, int unsigned s, int unsigned p, bit full);
    esk_csr_item       it;
    esk_pkg::csr_req_t req;
    esk_pkg::csr_rsp_t unused;
    bit                taken;
    bit                pend;
    longint unsigned   reset_time;
    longint unsigned   lead_ps;
    string             when;
    it                    = make_item(k);
    req                   = it.req;
    env.sb.hold_csr[hart] = 1'b1;
    for (int unsigned j = 0; j < cfg.HartsPerCluster; j++) begin
      env.sb.hold_lines[cluster*cfg.HartsPerCluster+j] = 1'b1;
    end
    env.csr[hart].drv.rsp_ready_pct = (rnd(3) == 0) ? 30 : 100;
    fork
      env.csr[hart].access(it);
    join_none
    while (it.req_time == 0) @(posedge env.csr_vifs[hart].clk_i);
    repeat (s) @(posedge env.imsic_vif.clk_i);
    if (p != 0) #(p);
    env.rst_vif.hart_n[cluster] = 1'b0;
    reset_time                  = longint'($time);
    taken                       = it.done && !it.aborted;
    env.csr[hart].drv.flush();
    for (int unsigned j = 0; j < cfg.HartsPerCluster; j++) begin
      if (j + cluster * cfg.HartsPerCluster != hart) begin
        env.csr[cluster*cfg.HartsPerCluster+j].drv.flush();
      end
    end
    #(env.hart_ps * (3 + rnd(3)) + rnd(int'(env.hart_ps)));
    env.rst_vif.hart_n[cluster] = 1'b1;
    while (!it.done) env.wait_fabric(1);
    while (env.csr_vifs[hart].rst_ni !== 1'b1) @(posedge env.csr_vifs[hart].clk_i);
    when = $sformatf("after a cluster reset %0d F + %0d ps after the request of a %s", s, p,
                     kind_name(k));
    env.csr[hart].drv.rsp_ready_pct = 60;
    // Every hart of the cluster at once; the guard process makes wait fork wait for these reads
    // only, not for the agents' processes.
    fork
      begin
        for (int unsigned j = 0; j < cfg.HartsPerCluster; j++) begin
          fork
            automatic int unsigned jj = cluster * cfg.HartsPerCluster + j;
            bounded_read(jj, when);
          join_none
        end
        wait fork;
      end
    join
    if (k == KClaim) begin
      eip_bit_unchecked(hart, esk_pkg::FileM, id, pend);
      lead_ps = taken ? reset_time - it.rsp_time : 0;
      if (!taken) begin
        n_cut++;
        check(pend, $sformatf(
              "%s: the claim's answer was not taken and identity %0d is lost", when, id));
      end else begin
        n_taken++;
        if (lead_ps > longint'(ConfirmCycles) * env.fabric_ps) begin
          check(!pend, $sformatf(
                "%s: the answer was taken %0d ps before the reset %s %0d",
                when,
                lead_ps,
                "and the claim was rolled back: pending again is",
                id
                ));
        end
      end
      if (taken && pend) n_rolled++;
      if (!pend) unused = env.sb.model.csr_access(hart, req);
    end
    env.sb.hold_csr[hart] = 1'b0;
    for (int unsigned j = 0; j < cfg.HartsPerCluster; j++) begin
      env.sb.release_lines(cluster * cfg.HartsPerCluster + j, env.sb.csr_bound());
    end
    if (k == KClaim && !pend) env.imsic_msi(hart, esk_pkg::FileM, id);
    env.wait_quiet();
    env.check_lines();
    if (full) judge_power(when);
    n_steps++;
  endtask

  virtual task body();
    int unsigned idx;
    int unsigned last_p;
    cluster = 0;
    hart    = 0;
    id      = rand_id();
    open_file(hart, esk_pkg::FileM, id);
    enable_all_ids(hart, esk_pkg::FileM);
    env.imsic_msi(hart, esk_pkg::FileM, id);
    env.wait_quiet();
    env.check_lines();
    last_p = ((int'(env.fabric_ps) - 1) / int'(phase_step)) * phase_step;
    idx    = 0;
    for (int unsigned k = 0; k < NumKinds; k++) begin
      for (int unsigned p = 0; p < env.fabric_ps; p += phase_step) begin
        for (int unsigned s = 0; s < stages; s++) begin
          step(kind_e'(k), s, p, idx % answer_every == 0 || p == last_p);
          idx++;
        end
      end
      $display("TEST pwr_rst_sweep: %s: %0d steps so far", kind_name(kind_e'(k)), n_steps);
    end
    $display("%s", $sformatf({"TEST pwr_rst_sweep: %0d steps; claims: %0d answers taken (%0d ",
                              "rolled back within the confirmation delay), %0d cut before the ",
                              "answer"}, n_steps, n_taken, n_rolled, n_cut));
    check(n_taken != 0 && n_cut != 0,
          "the sweep did not cut a claim both before and after its answer");
  endtask

endclass
