// esk_test_pwr_burst_wake: QREQn falling in each beat of an AXI burst while a wake races in, on
// both configurations.
//
// Rule under test (the requirements' corner case "QREQn arriving mid-burst while a wake races
// in"; architecture specification, "Power states" and "Power and quiesce interfaces"; power
// controller unit page, "Q-channel device state machine" and "Cluster sleep and wake"): a request
// in progress completes before the accept or ends in a deny; a wake whose cause is set before the
// accept is raised, in deep idle too; an interrupt that arrives in deep idle raises QACTIVE, and
// after the exit it reaches its file and raises the sleeping cluster's wake.
// Stimulus: the cluster of hart h (the last hart) asleep and powered down, h's machine file with
// eidelivery 1 and every identity enabled; source Src (the last) of the root domain in Edge1, MSI
// delivery mode, aimed at that file; hart 0's supervisor file, the stream's, not delivering.
// For each burst kind (an 8-beat APLIC write burst to the targets of sources 1..16, an 8-beat
// APLIC read burst of them, a stream of 8 MSIs to hart 0's supervisor file), each beat n, and
// each wake kind (a rising edge of Src, or an MSI to h's file), all queued at once: QREQn falls
// 100 ps after beat n's handshake at its port, and the wake's cause comes d always-on cycles
// later (d in 0..DelayMaxAon, which spans the decision and the accept, stepped over the sweep's
// points, and a random part of a period; the edge aligned to the always-on clock for the
// deep-idle rule); every beat at both configurations (at tensor-array split over shards that
// run in parallel, +shards and +shard); after an accept
// the fabric clock is stopped until QACTIVE rises or DwellAon cycles pass, then the channel is
// left. Then the wake is awaited, SLEEP = 0, and the identity claimed; the edge is returned low.
// Checks: each request answered legally (Q-channel monitor, bound checker); on an accept the
// burst or stream has been answered before QACCEPTn fell; QACTIVE rises within 3 always-on
// cycles of an edge taken in Q_STOPPED (with margin for the synchronizer: QactiveAon); the wake
// request rises within WakeAon always-on cycles of the return to Q_RUN (or of the cause, if
// later); every B and R, every line after the wake and the claim against the reference model.
class esk_test_pwr_burst_wake extends esk_test_pwr_base;

  localparam int unsigned Beats = 8;
  localparam int unsigned DwellAon = 40;
  localparam int unsigned QactiveAon = 5;
  localparam int unsigned WakeAon = 120;  // the exit, the edge path or the MSI, 1 F + 4 A
  localparam int unsigned DelayMaxAon = 24;

  typedef enum int unsigned {
    KindWrite  = 0,
    KindRead   = 1,
    KindStream = 2
  } kind_e;

  int unsigned src;
  int unsigned hart;
  int unsigned cluster;
  int unsigned n_accept;
  int unsigned n_deny;
  int unsigned n_stopped_cause;  // the cause came while the fabric clock was stopped

  function new(esk_env env_in);
    super.new(env_in, "pwr_burst_wake");
    claim(ChkAxiB);
    claim(ChkAxiR);
    claim(ChkCsr);
    watchdog_cycles = 3000000;
    n_accept        = 0;
    n_deny          = 0;
    n_stopped_cause = 0;
  endfunction

  static function string kind_name(kind_e k);
    case (k)
      KindWrite: return "APLIC write burst";
      KindRead:  return "APLIC read burst";
      default:   return "MSI stream";
    endcase
  endfunction

  task wait_beat(kind_e k, int unsigned n);
    int unsigned seen;
    seen = 0;
    forever begin
      @(posedge env.aplic_vif.clk_i);
      case (k)
        KindWrite: if (env.aplic_vif.req.w_valid && env.aplic_vif.rsp.w_ready) seen++;
        KindRead:  if (env.aplic_vif.rsp.r_valid && env.aplic_vif.req.r_ready) seen++;
        default:   if (env.imsic_vif.req.aw_valid && env.imsic_vif.rsp.aw_ready) seen++;
      endcase
      if (seen > n) return;
    end
  endtask

  task one(kind_e k, int unsigned n, bit edge_cause, int unsigned delay);
    esk_axi_item            items            [$];
    esk_axi_item            it;
    esk_axi_item            wake_it;
    bit                     accepted;
    bit                     all_done;
    bit                     cause_done;
    bit                     stopped_at_cause;
    longint unsigned        t_cause;
    longint unsigned        t_run;
    longint unsigned        a_cause;
    logic            [63:0] data;
    int unsigned            id;
    int unsigned            got;
    id = rand_id();
    // Asleep and powered down.
    sleep(cluster);
    env.wake.power_down(cluster);
    case (k)
      KindWrite: begin
        it = esk_axi_item::new_write(env.rand_id(), env.aplic_addr(0, OffTarget), 8'(Beats - 1),
                                     3'd3, esk_pkg::AxiBurstIncr);
        for (int unsigned b = 0; b < Beats; b++) begin
          data = {msi_target(0, 0, rand_id()), msi_target(0, 0, rand_id())};
          it.data.push_back(data);
          it.strb.push_back(8'hFF);
        end
        items.push_back(it);
      end
      KindRead: begin
        items.push_back(
            esk_axi_item::new_read(
            env.rand_id(), env.aplic_addr(0, OffTarget), 8'(Beats - 1), 3'd3, esk_pkg::AxiBurstIncr
            ));
      end
      default: begin
        for (int unsigned b = 0; b < Beats; b++) begin
          items.push_back(
              esk_axi_item::new_write1(
              env.rand_id(), env.file_addr(0, esk_pkg::FileS), 3'd2, {32'd0, 32'(rand_id())}, 8'h0F
              ));
        end
      end
    endcase
    if (edge_cause) begin
      // The source's target names the identity of this step.
      env.aplic_write(0, OffTarget + 4 * (src - 1), msi_target(hart, 0, id));
      env.wait_quiet();
    end
    foreach (items[i]) env.axi_send((k == KindStream) ? PortImsic : PortAplic, items[i]);
    wait_beat(k, n);
    #100;
    cause_done       = 1'b0;
    stopped_at_cause = 1'b0;
    fork
      begin
        wait_aon(delay);
        #(1 + rnd(int'(env.aon_ps) - 2));
        stopped_at_cause = !env.clk.fabric_running();
        t_cause          = longint'($time);
        a_cause          = aon_now();
        if (edge_cause) begin
          env.wire_set(src, 1'b1, 1'b1);
        end else begin
          wake_it = esk_axi_item::new_write1(env.rand_id(), env.file_addr(hart, esk_pkg::FileM),
                                             3'd2, {32'd0, 32'(id)}, 8'h0F);
          env.axi_send(PortImsic, wake_it);
        end
        cause_done = 1'b1;
      end
    join_none
    env.qch.drv.request_at(1 + rnd(int'(env.aon_ps) - 2), accepted);
    if (accepted) begin
      n_accept++;
      all_done = 1'b1;
      foreach (items[i]) if (!items[i].done) all_done = 1'b0;
      check(all_done, $sformatf(
            "accepted with the %s still in progress (QREQn in beat %0d)", kind_name(k), n));
      stop_fabric();
      for (int unsigned a = 0; a < DwellAon && env.qch_vif.qactive !== 1'b1; a++) wait_aon(1);
      if (cause_done && stopped_at_cause && edge_cause) begin
        n_stopped_cause++;
        check(env.qch_vif.qactive === 1'b1 && aon_now() - a_cause <= QactiveAon, $sformatf(
              "a wired edge in deep idle: QACTIVE %b %0d always-on cycles after it",
              env.qch_vif.qactive,
              aon_now() - a_cause
              ));
      end
    end else begin
      n_deny++;
    end
    while (!cause_done) wait_aon(1);
    leave();
    t_run = longint'($time);
    if (t_cause > t_run) t_run = t_cause;
    foreach (items[i]) while (!items[i].done) env.wait_fabric(1);
    if (!edge_cause) while (!wake_it.done) env.wait_fabric(1);
    for (int unsigned a = 0; a < WakeAon && env.wake.rise_time[cluster] <= t_run; a++) begin
      wait_aon(1);
    end
    check(env.wake.rise_time[cluster] > t_cause, $sformatf(
          "%s, QREQn in beat %0d, %s racing: no wake request for the sleeping cluster",
          kind_name(
              k
          ),
          n,
          edge_cause ? "a wired edge" : "an MSI"
          ));
    $display("TEST pwr_burst_wake: %s beat %0d, %s %0d A after QREQn: %s%s", kind_name(k), n,
             edge_cause ? "wired edge" : "MSI", delay, accepted ? "accepted" : "denied",
             stopped_at_cause ? ", the cause in Q_STOPPED" : "");
    for (int unsigned a = 0; a < 400 && !env.wake.powered[cluster]; a++) wait_aon(1);
    if (!env.wake.powered[cluster]) env.wake.power_up(cluster);
    wake_up(cluster);
    env.wait_quiet();
    env.check_lines();
    env.topei(hart, esk_pkg::FileM, 1'b1, got);
    if (edge_cause) env.wire_set(src, 1'b0, 1'b1);
    wait_aon(6);
    env.wait_quiet();
    env.check_lines();
    wait_qactive_low();
  endtask

  virtual task body();
    hart    = cfg.NumHarts - 1;
    cluster = hart / cfg.HartsPerCluster;
    src     = cfg.NumSources;
    // Sources 1..16 detached so that their targets are stored (the bursts); source Src in Edge1
    // aimed at hart's supervisor file; the root in MSI mode with interrupts enabled.
    env.msiaddr_own();
    domaincfg(0, 1'b1, 1'b1);
    for (int unsigned s = 1; s <= 16 && s < src; s++) begin
      env.aplic_write(0, OffSourcecfg + 4 * (s - 1), 32'(esk_pkg::SmDetached));
    end
    setup_source(0, src, esk_pkg::SmEdge1, hart, 0, 1);
    // The stream's file is not delivering (eidelivery 0), so that only the step's cause can wake
    // the cluster (at bring-up hart 0 shares it).
    enable_all_ids(0, esk_pkg::FileS);
    open_file(hart, esk_pkg::FileM, 1);
    enable_all_ids(hart, esk_pkg::FileM);
    env.wait_quiet();
    wait_qactive_low();
    // Every kind, every beat and both causes, each point in one shard (every point unless
    // +shards). The cause's delay in always-on cycles, from the request's engagement to past
    // its accept (about 12 A), steps through 0..DelayMaxAon over the points (7 and
    // DelayMaxAon + 1 have no common factor), the same at every configuration and seed.
    for (int unsigned k = 0; k < 3; k++) begin
      for (int unsigned n = 0; n < Beats; n++) begin
        for (int unsigned c = 0; c < 2; c++) begin
          automatic int unsigned p = (k * Beats + n) * 2 + c;
          if (in_shard(p)) one(kind_e'(k), n, c == 0, (p * 7) % (DelayMaxAon + 1));
        end
      end
    end
    env.claim_all(0, esk_pkg::FileS);
    env.wait_quiet();
    $display("TEST pwr_burst_wake: %0d accepted, %0d denied, %0d wired edges in Q_STOPPED",
             n_accept, n_deny, n_stopped_cause);
    check(n_accept != 0 && n_deny != 0, "the sweep needs both accepts and denies");
    // The whole sweep (one shard) must meet a wired edge in deep idle.
    if (shards == 1) check(n_stopped_cause != 0, "no wired edge came in Q_STOPPED");
  endtask

endclass
