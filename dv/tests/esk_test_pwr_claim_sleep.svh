// esk_test_pwr_claim_sleep: a cluster going to sleep with a claim crossing, both configurations.
//
// Stimulus: the first hart of the first cluster and the last hart of the last cluster, each with
// identities pending and enabled in its M, S and last guest file (MSIs). Per step one access to
// one file (a claim; a topei read; an eip read, eie Set or eip Set of a bit already 1) and
// SLEEP = 1 in clctrl at -PreCycles..PostCycles fabric cycles from the access's start (a claim
// and another access at every offset; at tensor-array a claim at every offset of the window
// WinFirst..WinLast and every fourth outside, another access at every eighth, both set by
// plusargs, claim_every and other_every; with +shards=<n> every offset, each step in shard
// (step index) % n: the tensor-array entries of dv/tests.list run the bring-up density so);
// the answer taken at once, after a random ready hold,
// or not at all (breaking the integration guide's port rule, so that the quiesce's stop
// time-out may withdraw the answer: the CSR monitor allows that only after the time-out). Then,
// as the register specification's
// "Cluster sleep" says: ASLEEP, power-down (hart clock stopped, reset held), an MSI, the wake
// responder's power-up, a second MSI, SLEEP = 0, ASLEEP low, every file claimed until topei is 0.
// In quiet steps only the accessed file has eidelivery 1 and one identity: a wake is due at
// ASLEEP exactly when its claim did not take effect.
// Oracles at the ports: a claim answer taken is never delivered again and its bit reads 0 after
// the wake; one not taken leaves the identity pending, delivered once (architecture
// specification, "Power and quiesce interfaces"; hart CSR channel unit page, "Clocks, resets,
// quiesce and rollback"): a ledger of the identities sent (B seen) per file must be delivered by
// taken answers exactly once, a claim answering the file's lowest. A wake request at once if the
// model has an interrupt deliverable at ASLEEP, else none until the MSI, which raises one; after
// its acknowledge, with the cluster still ASLEEP and the second MSI deliverable, a new one
// (register specification, "Cluster sleep"; power controller unit page, "Cluster sleep and
// wake"). Every
// answer taken is the model's; the model abandons an access not answered (a claim rolled back),
// exact since every access used is a read, a claim or a Set of bits already set.
// Coverage (probes of the quiesce request and the hart-port enable): claims inside the crossing
// at the quiesce request, where each access was at the port close; fails if no claim was inside
// at either moment, none waited at the port close, or none was taken or none rolled back.
class esk_test_pwr_claim_sleep extends esk_test_pwr_base;

  localparam int unsigned PreCycles = 24;  // SLEEP = 1 this many fabric cycles before the access
  localparam int unsigned PostCycles = 40;  // up to this many after it
  localparam int unsigned NumFiles = 3;  // the M, S and last guest file of a test hart
  localparam int unsigned NoWakeAon = 24;  // always-on cycles watched for a wrong wake
  localparam int unsigned WakeAon = 40;  // always-on cycles a due wake may take (6 F + 4 A)
  localparam int unsigned MaxIdsAll = 512;
  localparam int unsigned BigHarts = 8;  // above: the tensor-array sizing of the sweep
  // The cluster quiesce's stop time-out (hart CSR channel unit page, StopTimeout): an answer the
  // hart leaves untaken longer than that may be withdrawn.
  localparam int unsigned WithdrawAfterF = 128;
  // The offsets around the claim's crossing (the quiesce request from about 5 fabric cycles
  // before the request to the answer's handshake at the port, hart clocks of the test list):
  // every offset there has a claim, also where claim_every thins the sweep.
  localparam int WinFirst = -12;
  localparam int WinLast = 14;

  typedef enum int unsigned {
    AccClaim,
    AccTopeiRead,
    AccEipRead,
    AccEieSet,
    AccEipSet
  } acc_e;

  // Where the access was at the hart edge that closed the port.
  typedef enum int unsigned {
    PlNone,  // not yet presented
    PlPort,  // request valid, not taken at the port
    PlCrossing,  // request taken, no answer at the port yet
    PlAnswer,  // answer valid at the port, not taken
    PlTaken,  // answer taken
    PlUnseen  // no closing edge seen
  } place_e;
  localparam int unsigned NumPlaces = 6;

  int unsigned files[NumFiles];
  bit ledger[2][NumFiles][MaxIdsAll];  // identities pending by the test
  bit line_on[2][NumFiles];  // eidelivery as last written

  // State of the running step, shared with its forked processes.
  esk_csr_item st_it;
  int unsigned st_hart;
  int unsigned st_cluster;
  bit st_stop;
  bit st_watch_done;
  longint unsigned st_t_start;  // the fabric edge at which the access is handed to the driver
  longint unsigned st_t_present;
  longint unsigned st_t_answer;
  longint unsigned st_t_qreq;
  place_e st_place;
  int unsigned st_rises;  // wake request rises of the step's cluster
  int unsigned st_avoid;  // an identity the step's MSIs must not use (the claimed one)
  bit st_started;  // the access has been handed to the driver
  bit st_ready_done;

  // Summary counts.
  int unsigned n_steps;
  int unsigned n_taken[5];
  int unsigned n_rolled[5];  // request taken at the port, answer not taken
  int unsigned n_discarded[5];  // request never taken at the port
  int unsigned n_place[5][NumPlaces];
  int min_off;
  int max_off;
  int unsigned n_wake_at_once;
  int unsigned n_in_window;  // claims between request and answer handshake at the quiesce
  int unsigned other_every;  // a topei read or an ordinary access at every other_every-th offset
  int unsigned claim_every;  // a claim at every claim_every-th offset outside the window
  int unsigned n_points;  // steps of the whole sweep so far, each run in shard n_points % shards
  int unsigned n_wake_on_msi;

  function new(esk_env env_in);
    int unsigned v;
    super.new(env_in, "pwr_claim_sleep");
    claim(ChkAxiB);
    claim(ChkCsr);
    claim(ChkLine);
    watchdog_cycles = 3000000;
    // Thinner at tensor-array in one run; split over shards (+shards) every offset is swept.
    other_every     = (cfg.NumHarts > BigHarts && shards == 1) ? 8 : 1;
    claim_every     = (cfg.NumHarts > BigHarts && shards == 1) ? 4 : 1;
    if ($value$plusargs("claim_sleep_other_every=%d", v)) other_every = (v == 0) ? 1 : v;
    if ($value$plusargs("claim_sleep_claim_every=%d", v)) claim_every = (v == 0) ? 1 : v;
    n_points = 0;
    files[0] = esk_pkg::FileM;
    files[1] = esk_pkg::FileS;
    files[2] = esk_pkg::FileS + cfg.NumGuests;
    foreach (ledger[s, f, i]) ledger[s][f][i] = 1'b0;
    foreach (line_on[s, f]) line_on[s][f] = 1'b0;
    n_steps        = 0;
    min_off        = 1 << 30;
    max_off        = -(1 << 30);
    n_wake_at_once = 0;
    n_wake_on_msi  = 0;
    n_in_window    = 0;
    foreach (n_taken[k]) begin
      n_taken[k]     = 0;
      n_rolled[k]    = 0;
      n_discarded[k] = 0;
      for (int unsigned p = 0; p < NumPlaces; p++) n_place[k][p] = 0;
    end
  endfunction

  static function string acc_name(acc_e k);
    case (k)
      AccClaim:     return "claim";
      AccTopeiRead: return "topei read";
      AccEipRead:   return "eip read";
      AccEieSet:    return "eie set";
      default:      return "eip set";
    endcase
  endfunction

  static function esk_pkg::esk_csr_op_e acc_op(acc_e k);
    if (k == AccClaim) return esk_pkg::CsrOpWrite;
    if (k == AccTopeiRead || k == AccEipRead) return esk_pkg::CsrOpRead;
    return esk_pkg::CsrOpSet;
  endfunction

  static function string place_name(place_e p);
    case (p)
      PlNone:     return "not presented";
      PlPort:     return "waiting at the port";
      PlCrossing: return "inside the crossing";
      PlAnswer:   return "answer waiting at the port";
      PlTaken:    return "answer taken";
      default:    return "no closing edge seen";
    endcase
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Ledger
  // ---------------------------------------------------------------------------------------------
  function int unsigned ledger_count(int unsigned s, int unsigned f);
    int unsigned n;
    n = 0;
    for (int unsigned i = 1; i <= cfg.NumIds; i++) if (ledger[s][f][i]) n++;
    return n;
  endfunction

  // The lowest identity of the ledger (the top of a file with every identity enabled and
  // eithreshold 0), 0 when empty.
  function int unsigned ledger_top(int unsigned s, int unsigned f);
    for (int unsigned i = 1; i <= cfg.NumIds; i++) if (ledger[s][f][i]) return i;
    return 0;
  endfunction

  // An MSI of a new identity to file f of the test hart of slot s; the identity joins the ledger
  // once its B has arrived.
  task send_new(int unsigned s, int unsigned h, int unsigned f, output int unsigned id);
    do id = rand_id(); while (ledger[s][f][id] || id == st_avoid);
    env.imsic_msi(h, files[f], id);
    ledger[s][f][id] = 1'b1;
  endtask

  task set_delivery(int unsigned s, int unsigned h, int unsigned f, bit on);
    if (line_on[s][f] == on) return;
    env.ireg_write(h, files[f], esk_pkg::IselEidelivery, 64'(on));
    line_on[s][f] = on;
  endtask

  // A claim answer taken at the port (or in the drain): the identity must be in the ledger.
  function void ledger_take(int unsigned s, int unsigned h, int unsigned f, int unsigned got,
                            string when);
    if (got == 0) return;
    if (got > cfg.NumIds || !ledger[s][f][got]) begin
      check(1'b0, $sformatf(
            "hart %0d file %0d: %s delivered identity %0d, which is not pending by the test %s",
            h,
            files[f],
            when,
            got,
            "(delivered twice, or never sent)"
            ));
      return;
    end
    ledger[s][f][got] = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Processes of a step
  // ---------------------------------------------------------------------------------------------
  // The wake request rises of every cluster, counted at the always-on edges.
  task wake_watch(int unsigned c);
    bit prev;
    prev = 1'b0;
    forever begin
      @(posedge env.wake_vif.clk_aon_i);
      if (c == st_cluster && env.wake_vif.wake_req[c] === 1'b1 && !prev) st_rises++;
      prev = (env.wake_vif.wake_req[c] === 1'b1);
    end
  endtask

  // The hart side's place at the hart edge that closed the port (first edge with the port
  // enable seen low after it was seen high), and the first edges of request and answer valid.
  task port_watch();
    virtual esk_csr_if vif;
    bit                was_open;
    vif      = env.csr_vifs[st_hart];
    was_open = 1'b0;
    st_place = PlUnseen;
    while (!st_stop) begin
      @(posedge vif.clk_i);
      if (st_stop) break;
      if (st_t_present == 0 && vif.req_valid === 1'b1) st_t_present = longint'($time);
      if (st_t_answer == 0 && vif.rsp_valid === 1'b1) st_t_answer = longint'($time);
      if (env.pwr_probe_vif.port_en[st_cluster] === 1'b1) was_open = 1'b1;
      else if (was_open) begin
        if (st_it.done && !st_it.aborted) st_place = PlTaken;
        else if (st_t_answer != 0) st_place = PlAnswer;
        else if (st_it.req_time != 0) st_place = PlCrossing;
        else if (st_t_present != 0) st_place = PlPort;
        else st_place = PlNone;
        break;
      end
    end
    st_watch_done = 1'b1;
  endtask

  // The first rise of the cluster quiesce request (free-running fabric clock).
  task qreq_watch();
    while (!st_stop && st_t_qreq == 0) begin
      @(posedge env.imsic_vif.clk_i);
      if (env.pwr_probe_vif.quiesce_req[st_cluster] === 1'b1) st_t_qreq = longint'($time);
    end
  endtask

  // Response ready held low until hold hart cycles after the answer appears at the port.
  task ready_release(int unsigned hold);
    virtual esk_csr_if vif;
    vif = env.csr_vifs[st_hart];
    while (!st_stop && !st_it.done) begin
      @(posedge vif.clk_i);
      if (vif.rsp_valid === 1'b1) begin
        repeat (hold) @(posedge vif.clk_i);
        if (!st_stop) env.csr[st_hart].drv.rsp_ready_pct = 100;
        break;
      end
    end
    st_ready_done = 1'b1;
  endtask

  // clstatus of cluster c polled, with the scoreboard holding the reads (PENDING follows the
  // rollback, which the model takes from the port only after ASLEEP), until ASLEEP is value.
  task wait_asleep_held(int unsigned c, bit value);
    logic [31:0] v;
    bit          held;
    held = env.sb.hold_reads[PortAplic];
    for (int unsigned n = 0; n < PollLimit; n++) begin
      env.sb.hold_reads[PortAplic] = 1'b1;
      csp_read(OffClstatus + 8 * c, v);
      env.sb.hold_reads[PortAplic] = held;
      if (v[0] == value) return;
      env.wait_fabric(4);
    end
    $display("FAIL: cluster %0d: ASLEEP did not become %0d", c, value);
    $fatal(1, "FAIL");
  endtask

  // ---------------------------------------------------------------------------------------------
  // One step
  // ---------------------------------------------------------------------------------------------
  // Slot s (test hart h, cluster c): an access of kind k to file f with SLEEP = 1 written
  // off fabric cycles after the access starts; ready 0 takes the answer at once, 1 after a
  // random hold, 2 never (until the power-down); quiet as in the header.
  task step(int unsigned s, int unsigned h, acc_e k, int unsigned f, int off, int unsigned ready,
            bit quiet);
    int unsigned                  c;
    int unsigned                  id;
    int unsigned                  top;
    int unsigned                  got;
    int unsigned                  r0;
    int unsigned                  w0;
    int                           qoff;
    bit                           taken;
    bit                           pend;
    int unsigned                  cnt;
    bit                           p;
    logic                  [63:0] v;
    esk_pkg::esk_csr_reg_e        csr;
    logic                  [11:0] isel;
    logic                  [63:0] wdata;
    c        = h / cfg.HartsPerCluster;
    st_avoid = 0;

    // Pending state: every file of the hart empty at the start of a step.
    for (int unsigned g = 0; g < NumFiles; g++) begin
      set_delivery(s, h, g, !quiet || g == f);
      cnt = (g == f) ? (quiet ? 1 : 1 + rnd(2)) : 1 + rnd(1);
      for (int unsigned n = 0; n < cnt; n++) send_new(s, h, g, id);
    end
    top = ledger_top(s, f);
    if (k == AccClaim) st_avoid = top;
    env.wait_quiet();
    env.check_lines();

    // The access, and SLEEP = 1 at the offset.
    csr = (k <= AccTopeiRead) ? esk_pkg::CsrRegTopei : esk_pkg::CsrRegIreg;
    isel = (k <= AccTopeiRead) ? 12'h000 : ireg_sel(top, k == AccEieSet);
    wdata = (k <= AccEipRead) ? 64'd0 : 64'd1 << ireg_bit(top);
    st_it = new(acc_op(k), csr, esk_env::file_priv(files[f]), esk_env::file_vgein(files[f]), isel,
                wdata);
    st_hart = h;
    st_cluster = c;
    st_stop = 1'b0;
    st_watch_done = 1'b0;
    st_t_present = 0;
    st_t_start = 0;
    st_t_answer = 0;
    st_t_qreq = 0;
    st_rises = 0;
    st_started = 1'b0;
    st_ready_done = (ready != 1);
    cluster_asleep[c] = 1'b1;
    for (int unsigned j = 0; j < cfg.HartsPerCluster; j++) begin
      env.sb.hold_lines[c*cfg.HartsPerCluster+j] = 1'b1;
    end
    // A hart that never takes its answer breaks the port rule of the quiesce (integration
    // guide, "Reset-domain crossings"): the stop time-out may withdraw that answer.
    if (ready == 2)
      env.csr[h].mon.withdraw_after_ps = WithdrawAfterF * env.fabric_ps - 4 * env.hart_ps;
    env.wake.hold_ack[c]         = 1'b1;
    w0                           = env.wake.wakes[c];
    env.csr[h].drv.think_max     = 0;
    env.csr[h].drv.rsp_ready_pct = (ready == 0) ? 100 : 0;
    env.aplic.drv.gap_pct        = 0;
    fork
      port_watch();
      qreq_watch();
    join_none
    if (ready == 1) begin
      fork
        ready_release(rnd(12));
      join_none
    end
    fork
      begin
        env.wait_fabric(PreCycles);
        st_started = 1'b1;
        st_t_start = longint'($time);
        env.csr[h].access(st_it);
      end
    join_none
    env.wait_fabric(int'(PreCycles) + off);
    csp_write(OffClctrl + 8 * c, 32'd1);
    wait_asleep_held(c, 1'b1);

    // ASLEEP: the port is closed and every answer's fate is final.
    taken = st_it.done && !st_it.aborted;
    if (!taken) env.sb.csr_abandon(h);
    if (taken) n_taken[k]++;
    else if (st_it.req_time != 0) n_rolled[k]++;
    else n_discarded[k]++;
    if (k == AccClaim && taken) begin
      got = 32'(st_it.rsp.rdata[26:16]);
      check(got == top, $sformatf(
            "hart %0d file %0d: the claim before the sleep answered %0d, the file's top is %0d",
            h,
            files[f],
            got,
            top
            ));
      ledger_take(s, h, f, got, "the claim before the sleep");
    end
    pend = env.sb.model.cluster_pending(c);

    // Power-down; a wake is due at once exactly when an interrupt is deliverable.
    while (!st_started) env.wait_fabric(1);
    env.wake.power_down(c);
    if (!st_it.done) env.csr[h].drv.flush();
    if (pend) begin
      for (int unsigned n = 0; n < WakeAon && st_rises == 0; n++) wait_aon(1);
      check(st_rises == 1, $sformatf(
            "cluster %0d: %0d wake requests for an interrupt deliverable at ASLEEP (1 due)",
            c,
            st_rises
            ));
      n_wake_at_once++;
    end else begin
      wait_aon(NoWakeAon);
      check(st_rises == 0, $sformatf(
            "cluster %0d: a wake request with no interrupt deliverable at ASLEEP", c));
    end
    r0 = st_rises;
    send_new(s, h, f, id);
    if (!pend) begin
      for (int unsigned n = 0; n < WakeAon && st_rises == r0; n++) wait_aon(1);
      check(st_rises == r0 + 1, $sformatf(
            "cluster %0d: no wake request for an MSI to a sleeping hart's file", c));
      n_wake_on_msi++;
    end
    env.wake.hold_ack[c] = 1'b0;
    for (int unsigned n = 0; n < 400 && env.wake.wakes[c] == w0; n++) wait_aon(1);
    check(env.wake.wakes[c] == w0 + 1, $sformatf("cluster %0d: the wake handshake did not end", c));
    // The cluster is powered, still ASLEEP, with interrupts deliverable: a new wake request
    // follows the acknowledge (power controller unit page, "Cluster sleep and wake").
    r0 = st_rises;
    send_new(s, h, f, id);
    for (int unsigned n = 0; n < WakeAon && st_rises == r0; n++) wait_aon(1);
    check(st_rises > r0, $sformatf(
          "cluster %0d: no new wake request after the acknowledge while ASLEEP and deliverable", c
          ));
    if (!env.wake.powered[c]) begin
      check(1'b0, $sformatf("cluster %0d: not powered up by its wake", c));
      env.wake.power_up(c);
    end
    while (!st_it.done) env.wait_fabric(1);
    st_stop = 1'b1;
    while (!st_watch_done || !st_ready_done) env.wait_fabric(1);
    env.csr[h].mon.withdraw_after_ps = 0;
    env.csr[h].drv.think_max         = 6;
    env.csr[h].drv.rsp_ready_pct     = 60;
    env.aplic.drv.gap_pct            = 25;
    wake_up(c);

    // Coverage and the step's line.
    n_place[k][st_place]++;
    if (k == AccClaim && st_it.req_time != 0 && st_t_qreq != 0 && st_it.req_time < st_t_qreq &&
        (!taken || st_it.rsp_time > st_t_qreq)) begin
      n_in_window++;
    end
    qoff = (st_t_qreq == 0) ? 0 : int'(
        (longint'(st_t_qreq) - longint'(st_t_start)) / longint'(env.fabric_ps));
    if (k == AccClaim && st_t_qreq != 0) begin
      if (qoff < min_off) min_off = qoff;
      if (qoff > max_off) max_off = qoff;
    end
    $display("%s",
             $sformatf(
                 {"TEST pwr_claim_sleep: hart %0d %s file %0d offset %0d ready %0d quiet %0b: ",
                  "quiesce request %0d F from the access's start, port closed with %s; taken %0b"},
                   h, acc_name(k), files[f], off, ready, quiet, qoff, place_name(st_place), taken));

    // After the wake: the claimed identity's bit, the other files' enables, the drain.
    if (k == AccClaim) begin
      eip_bit_unchecked(h, files[f], top, p);
      check(p == !taken, $sformatf(
            "hart %0d file %0d: identity %0d reads %0b after the wake (claim answer taken %0b)",
            h,
            files[f],
            top,
            p,
            taken
            ));
    end
    for (int unsigned g = 0; g < NumFiles; g++) begin
      env.ireg_read(h, files[g], esk_pkg::IselEidelivery, v);
      env.ireg_read(h, files[g], ireg_sel(top, 1'b1), v);
    end
    for (int unsigned g = 0; g < NumFiles; g++) begin
      for (int unsigned n = 0; n <= cfg.NumIds; n++) begin
        env.topei(h, files[g], 1'b1, got);
        if (got == 0) break;
        ledger_take(s, h, g, got, "the drain after the wake");
      end
      check(ledger_count(s, g) == 0, $sformatf(
            "hart %0d file %0d: %0d identities never delivered (first %0d)",
            h,
            files[g],
            ledger_count(
                s, g
            ),
            ledger_top(
                s, g
            )
            ));
      for (int unsigned i = 1; i <= cfg.NumIds; i++) ledger[s][g][i] = 1'b0;
    end
    env.wait_quiet();
    env.check_lines();
    n_steps++;
  endtask

  // The sweep of one test hart: a claim at every offset of the window and at every
  // claim_every-th outside it (file, ready and quiet varying), and at every other_every-th
  // offset a topei read or an ordinary access, in turn.
  task sweep(int unsigned s, int unsigned h);
    int unsigned       base;
    int unsigned       nc;
    int unsigned       idx;
    esk_pkg::csr_rsp_t rsp;
    for (int unsigned g = 0; g < NumFiles; g++) enable_all_ids(h, files[g]);
    // The guest file's line counts for the wake rule only with its hgeie bit set.
    env.csr_access(h, esk_pkg::CsrOpSet, esk_pkg::CsrRegHgeie, esk_pkg::PrivM, 0, '0,
                   64'd1 << cfg.NumGuests, rsp);
    // The ready behaviour of the claims follows the offset from a random start, so that the
    // different seeds give an offset different ones.
    base = rnd(2);
    idx  = 0;
    nc   = 0;
    for (int off = -int'(PreCycles); off <= int'(PostCycles); off++) begin
      if ((off >= WinFirst && off <= WinLast) || idx % claim_every == 0) begin
        if (in_shard(n_points++)) begin
          step(s, h, AccClaim, nc % NumFiles, off, (nc / NumFiles + base) % 3, rnd(1) == 1);
        end
        nc++;
      end
      if (idx % other_every == 0 && in_shard(n_points++)) begin
        if ((idx / other_every) % 2 == 0) begin
          step(s, h, AccTopeiRead, (idx / other_every / 2) % NumFiles, off, rnd(2), rnd(1) == 1);
        end else begin
          step(s, h, acc_e'(AccEipRead + (idx / other_every / 2) % 3),
               (idx / other_every / 2) % NumFiles, off, rnd(2), rnd(1) == 1);
        end
      end
      idx++;
    end
  endtask

  virtual task body();
    for (int unsigned c = 0; c < cfg.NumClusters; c++) begin
      fork
        automatic int unsigned cc = c;
        wake_watch(cc);
      join_none
    end
    env.wait_quiet();
    sweep(0, 0);
    sweep(1, cfg.NumHarts - 1);
    $display("TEST pwr_claim_sleep: %0d steps; claims: quiesce request from %0d to %0d F %s",
             n_steps, min_off, max_off, "from the access's start");
    for (int unsigned k = 0; k < 5; k++) begin
      $display("%s",
               $sformatf(
                   {"TEST pwr_claim_sleep: %s: %0d taken, %0d rolled back (answer not taken), ",
                    "%0d discarded (request not taken); port closed: %0d not presented, %0d at ",
                    "the port, %0d inside the crossing, %0d answer waiting, %0d taken, %0d unseen"
                     }, acc_name(acc_e'(k)), n_taken[k], n_rolled[k], n_discarded[k],
                     n_place[k][PlNone], n_place[k][PlPort], n_place[k][PlCrossing],
                     n_place[k][PlAnswer], n_place[k][PlTaken], n_place[k][PlUnseen]));
    end
    $display("TEST pwr_claim_sleep: wakes at once %0d, on an MSI %0d", n_wake_at_once,
             n_wake_on_msi);
    $display("TEST pwr_claim_sleep: %0d claims inside the crossing at the quiesce request %s",
             n_in_window, "(request taken at the port, answer not yet taken)");
    check(n_in_window != 0, "no claim was inside the crossing at the quiesce request");
    check(n_place[AccClaim][PlCrossing] != 0, "no claim was inside the crossing at the port close");
    check(n_place[AccClaim][PlAnswer] != 0, "no claim's answer was waiting at the port close");
    check(n_rolled[AccClaim] != 0 && n_taken[AccClaim] != 0, $sformatf(
          "claims: %0d taken, %0d rolled back: both must happen",
          n_taken[AccClaim],
          n_rolled[AccClaim]
          ));
  endtask

endclass
