// esk_axi_sub_driver: AXI4 subordinate responder for the block's MSI manager port.
//
// Function: accepts AW and W with random ready, pairs each write's last W beat with its AW (in
// order, W may come first), and returns a B for it after a random delay: OKAY, or the next
// entry of resp_q (a test's forced responses), or SLVERR / DECERR with slverr_pct / decerr_pct
// percent; in completion order, or (b_ooo) any write whose ID has no older write waiting (out of
// order across IDs, in order within one ID, as AXI requires). Reads are not expected on this
// port: each AR is answered with one DECERR beat per beat of the burst (the monitor's
// subscribers see the AR and report it). It records every completed write (AW and its beats)
// in writes for tests that look at the raw traffic; the scoreboard takes the writes from the
// monitor.
// Knobs: awready_pct and wready_pct (chance per cycle that AW and W ready are high), b_max_delay
// (cycles from the write's completion to B valid, uniform in 0..b_max_delay), stall_pct and
// stall_max (chance per B of a long stall of up to stall_max cycles before it), hold_aw (AW and
// W ready held low: the target takes nothing) and hold_b (no B leaves: every write stays
// outstanding) while set. Every B sent is recorded with its write (b_sent, b_sent_resp).
// Targets (per_target, off unless a test sets it): each write's B is scheduled by the 4 KiB
// page of its AW address: target_delay[page] -1 (the target never answers: the write stays
// owed until release_target(page)) or N (the B is due N cycles after the write completed),
// pages not in the map as above (0..b_max_delay); target_resp[page] the response of that
// target's B (else resp_q and the percentages). Every cycle the oldest owed write that is due and
// has no older owed write of its ID gets its B, so B stays in order within an ID (AMBA AXI and
// ACE Protocol Specification, chapter "Transaction Identifiers") and a late or never answering
// target holds back only later writes of the same ID. id_reuse counts AWs whose ID already had a
// write without its B (reuse_log their addresses); idle() ignores writes to targets that never
// answer (owed_never() counts them).
// Timing: drives on the rising clock edge with nonblocking assignments.
class esk_axi_sub_driver;

  virtual esk_axi_if vif;
  int unsigned awready_pct;
  int unsigned wready_pct;
  int unsigned b_max_delay;
  int unsigned slverr_pct;
  int unsigned decerr_pct;
  int unsigned stall_pct;
  int unsigned stall_max;
  bit b_ooo;
  bit hold_aw;
  bit hold_b;
  logic [1:0] resp_q[$];  // forced responses of the next B, oldest first
  esk_pkg::axi_ax_chan_t aw_q[$];  // AW handshaken, W not complete
  int unsigned w_orphans;  // W bursts completed before their AW
  esk_pkg::axi_ax_chan_t b_q[$];  // writes complete, B not yet sent
  esk_pkg::axi_ax_chan_t b_sent[$];  // writes whose B was handshaken, in that order
  logic [1:0] b_sent_resp[$];
  esk_pkg::axi_ax_chan_t writes[$];  // every completed write, for tests
  esk_pkg::axi_ax_chan_t ar_q[$];
  // Targets by page (per_target)
  bit per_target;
  int target_delay[longint unsigned];
  logic [1:0] target_resp[longint unsigned];
  typedef struct {
    esk_pkg::axi_ax_chan_t aw;
    longint unsigned       due;    // cycle from which the B may go
    bit                    never;  // the target does not answer until released
  } owed_t;
  owed_t owed[$];  // writes complete, B not sent (per_target), in completion order
  longint unsigned cycle;
  int unsigned id_open[int unsigned];  // per ID: AWs handshaken whose B has not been sent
  int unsigned id_reuse;
  esk_pkg::axi_addr_t reuse_log[$];

  function new(virtual esk_axi_if vif_in);
    vif         = vif_in;
    awready_pct = 70;
    wready_pct  = 70;
    b_max_delay = 6;
    slverr_pct  = 0;
    decerr_pct  = 0;
    stall_pct   = 0;
    stall_max   = 0;
    b_ooo       = 1'b0;
    hold_aw     = 1'b0;
    hold_b      = 1'b0;
    w_orphans   = 0;
    per_target  = 1'b0;
    cycle       = 0;
    id_reuse    = 0;
  endfunction

  function int unsigned owed_never();
    owed_never = 0;
    foreach (owed[k]) if (owed[k].never) owed_never++;
  endfunction

  function bit idle();
    return aw_q.size() == 0 && b_q.size() == 0 && w_orphans == 0 && ar_q.size() == 0 &&
        owed.size() == owed_never();
  endfunction

  static function longint unsigned page_of(esk_pkg::axi_addr_t a);
    return longint'(a >> 12);
  endfunction

  // The target at page answers from now on after delay cycles (-1: never).
  function void set_target(esk_pkg::axi_addr_t a, int delay);
    target_delay[page_of(a)] = delay;
  endfunction

  // Writes owed by the target at page a's address are due now, and it answers from now on.
  function void release_target(esk_pkg::axi_addr_t a);
    target_delay.delete(page_of(a));
    foreach (owed[k]) begin
      if (page_of(owed[k].aw.addr) == page_of(a) && owed[k].never) begin
        owed[k].never = 1'b0;
        owed[k].due   = cycle;
      end
    end
  endfunction

  // Writes to the target at a's page that have no B yet.
  function int unsigned owed_to(esk_pkg::axi_addr_t a);
    owed_to = 0;
    foreach (owed[k]) if (page_of(owed[k].aw.addr) == page_of(a)) owed_to++;
    foreach (b_q[k]) if (page_of(b_q[k].addr) == page_of(a)) owed_to++;
    foreach (aw_q[k]) if (page_of(aw_q[k].addr) == page_of(a)) owed_to++;
  endfunction

  task start();
    vif.rsp <= '0;
    fork
      aw_w_loop();
      b_loop();
      r_loop();
    join_none
  endtask

  // Pairs a W burst completed before its AW with the next AW.
  function void complete_writes();
    while (w_orphans != 0 && aw_q.size() != 0) begin
      w_orphans--;
      writes.push_back(aw_q[0]);
      b_q.push_back(aw_q[0]);
      void'(aw_q.pop_front());
    end
  endfunction

  task aw_w_loop();
    forever begin
      vif.rsp.aw_ready <= !hold_aw && ($urandom_range(99) < awready_pct);
      vif.rsp.w_ready  <= !hold_aw && ($urandom_range(99) < wready_pct);
      vif.rsp.ar_ready <= 1'b1;
      @(posedge vif.clk_i);
      cycle++;
      if (vif.rst_ni !== 1'b1) begin
        aw_q.delete();
        b_q.delete();
        ar_q.delete();
        owed.delete();
        id_open.delete();
        w_orphans = 0;
      end else begin
        if (vif.req.aw_valid === 1'b1 && vif.rsp.aw_ready === 1'b1) begin
          aw_q.push_back(vif.req.aw);
          if (id_open.exists(32'(vif.req.aw.id)) && id_open[32'(vif.req.aw.id)] != 0) begin
            id_reuse++;
            reuse_log.push_back(vif.req.aw.addr);
          end
          if (!id_open.exists(32'(vif.req.aw.id))) id_open[32'(vif.req.aw.id)] = 0;
          id_open[32'(vif.req.aw.id)]++;
        end
        complete_writes();
        if (vif.req.w_valid === 1'b1 && vif.rsp.w_ready === 1'b1 && vif.req.w.last === 1'b1) begin
          if (aw_q.size() > w_orphans) begin
            writes.push_back(aw_q[w_orphans]);
            b_q.push_back(aw_q[w_orphans]);
            aw_q.delete(w_orphans);
          end else begin
            w_orphans++;
          end
        end
        if (vif.req.ar_valid === 1'b1 && vif.rsp.ar_ready === 1'b1) ar_q.push_back(vif.req.ar);
      end
    end
  endtask

  // The write whose B goes next: the oldest, or with b_ooo a random one whose ID has no older
  // write waiting.
  function int unsigned pick_b();
    int unsigned cand  [$];
    bit          older;
    if (!b_ooo) return 0;
    foreach (b_q[k]) begin
      older = 1'b0;
      for (int unsigned j = 0; j < k; j++) if (b_q[j].id == b_q[k].id) older = 1'b1;
      if (!older) cand.push_back(k);
    end
    return cand[$urandom_range(cand.size()-1)];
  endfunction

  function logic [1:0] pick_resp();
    int unsigned r;
    if (resp_q.size() != 0) return resp_q.pop_front();
    r = $urandom_range(99);
    if (r < slverr_pct) return esk_pkg::AxiRespSlverr;
    if (r < slverr_pct + decerr_pct) return esk_pkg::AxiRespDecerr;
    return esk_pkg::AxiRespOkay;
  endfunction

  // per_target: the completed writes enter owed with their due cycle.
  function void schedule_owed();
    owed_t o;
    int    d;
    while (b_q.size() != 0) begin
      o.aw = b_q.pop_front();
      d = target_delay.exists(page_of(o.aw.addr)) ? target_delay[page_of(o.aw.addr)] :
          int'($urandom_range(b_max_delay));
      o.never = (d < 0);
      o.due = cycle + ((d < 0) ? 0 : longint'(d));
      owed.push_back(o);
    end
  endfunction

  // per_target: the oldest owed write that is due and has no older owed write of its ID, or -1.
  function int pick_owed();
    bit older;
    foreach (owed[k]) begin
      older = 1'b0;
      for (int j = 0; j < k; j++) if (owed[j].aw.id == owed[k].aw.id) older = 1'b1;
      if (!older && !owed[k].never && owed[k].due <= cycle) return k;
    end
    return -1;
  endfunction

  task b_send(esk_pkg::axi_ax_chan_t aw, logic [1:0] resp);
    vif.rsp.b.id    <= aw.id;
    vif.rsp.b.resp  <= resp;
    vif.rsp.b_valid <= 1'b1;
    do @(posedge vif.clk_i); while (vif.req.b_ready !== 1'b1 && vif.rst_ni === 1'b1);
    if (vif.rst_ni === 1'b1) begin
      b_sent.push_back(aw);
      b_sent_resp.push_back(resp);
      if (id_open.exists(32'(aw.id)) && id_open[32'(aw.id)] != 0) id_open[32'(aw.id)]--;
    end
  endtask

  task b_loop();
    esk_pkg::axi_ax_chan_t       aw;
    int unsigned                 k;
    int                          ko;
    logic                  [1:0] resp;
    forever begin
      vif.rsp.b_valid <= 1'b0;
      @(posedge vif.clk_i);
      if (per_target && vif.rst_ni === 1'b1) begin
        schedule_owed();
        ko = hold_b ? -1 : pick_owed();
        if (ko >= 0) begin
          aw = owed[ko].aw;
          owed.delete(ko);
          resp = target_resp.exists(page_of(aw.addr)) ? target_resp[page_of(aw.addr)] : pick_resp();
          b_send(aw, resp);
        end
        continue;
      end
      if (b_q.size() != 0 && vif.rst_ni === 1'b1 && !hold_b) begin
        repeat ($urandom_range(b_max_delay)) @(posedge vif.clk_i);
        if (stall_max != 0 && $urandom_range(99) < stall_pct) begin
          repeat ($urandom_range(stall_max)) @(posedge vif.clk_i);
        end
        while (hold_b && vif.rst_ni === 1'b1) @(posedge vif.clk_i);
        if (b_q.size() == 0) continue;  // dropped by a reset
        k  = pick_b();
        aw = b_q[k];
        b_q.delete(k);
        resp = pick_resp();
        b_send(aw, resp);
      end
    end
  endtask

  // Only the ID and length of a read are needed to answer it.
  /* verilator lint_off UNUSEDSIGNAL */
  task r_loop();
    esk_pkg::axi_ax_chan_t ar;
    /* verilator lint_on UNUSEDSIGNAL */
    forever begin
      vif.rsp.r_valid <= 1'b0;
      @(posedge vif.clk_i);
      if (ar_q.size() != 0) begin
        ar = ar_q.pop_front();
        for (int unsigned n = 0; n <= 32'(ar.len); n++) begin
          vif.rsp.r.id    <= ar.id;
          vif.rsp.r.data  <= '0;
          vif.rsp.r.resp  <= esk_pkg::AxiRespDecerr;
          vif.rsp.r.last  <= (n == 32'(ar.len));
          vif.rsp.r_valid <= 1'b1;
          do @(posedge vif.clk_i); while (vif.req.r_ready !== 1'b1 && vif.rst_ni === 1'b1);
          if (vif.rst_ni !== 1'b1) break;
        end
      end
    end
  endtask

endclass
