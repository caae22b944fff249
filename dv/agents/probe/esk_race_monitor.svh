// esk_race_monitor: watches the design's internal handshakes (esk_probe_if) for the three
// corner cases of the architecture specification, sections "Hart CSR channel and claims" and
// "APLIC-to-file message path", records their timing for the directed tests that align to them,
// and samples the race covergroup of the coverage collector in every test.
//
// Function, at every rising fabric edge out of reset (cycle counts fabric edges):
//   * claim against set: each Clear row operation of a claim (the CSR row port handshake of a
//     Clear in the cycle of the claim notice, or after it while the claim's Clear waits for the
//     port) is paired with the set-port handshakes (port 0 and the direct channel) of the same
//     hart, file and row within -Window..+Window cycles; each pairing reports the offset
//     set cycle - Clear cycle (negative: the set entered the bank first);
//   * row order: for every row event the cycle, hart, file, row and whether it is the write-back
//     of a CSR row operation, so a test can see in which order the bank applied a Clear and a set;
//   * level drop: each fall of a rectified level, classified against the source's last scan read
//     and its last issue (sent notice): no message pending (idle), scanned but not issued, or
//     issued within the last Window * 3 cycles;
//   * configuration write with a message in flight: each sourcecfg/target notice (per source) and
//     domaincfg notice (per domain) classified the same way against every source scanned or
//     issued recently;
//   * withdrawn while eligible: per source, each cycle in which its eligibility for an MSI
//     (msi_pend, any domain) falls without a sent notice of the source in the cycle before, so
//     a register write took it away while its message had not been issued (withdrawn); the
//     clear-race test counts these for its coverage only;
//   * issue without pending: per source, the sent notices (the issue) in a cycle where the
//     APLIC's pending bit of the source was already clear (sent_unpending), which the commit
//     point forbids; the level-drop test fails on any.
// Debug: +race_debug prints the claim notices and CSR row port operations.
// Timing: the values at an edge are those before it, as for the other monitors.
class esk_race_monitor;

  localparam int Window = 3;  // claim/set offsets recorded: -Window..+Window
  localparam int Recent = 12;  // cycles after an issue in which a message counts as in flight

  typedef struct {
    longint unsigned cycle;
    int unsigned     hart;
    int unsigned     file;
    int unsigned     row;
    int unsigned     id;
  } set_evt_t;

  typedef struct {
    longint unsigned cycle;
    int unsigned     hart;
    int unsigned     file;
    int unsigned     row;
    bit              csr;
    bit              rescan;
  } row_evt_t;

  // Phase of a race against the notifier pipeline
  typedef enum int unsigned {
    PhIdle     = 0,  // no message of the source between scan and commit
    PhScanned  = 1,  // scanned, not issued yet
    PhInFlight = 2   // issued within the last Recent cycles
  } phase_e;

  virtual esk_probe_if vif;
  esk_coverage cov;
  int unsigned ids_per_row;
  int unsigned num_sources;
  longint unsigned cycle;
  bit debug;  // +race_debug: print every recorded event

  // Recent history (kept for 64 cycles)
  set_evt_t sets[$];
  set_evt_t clears[$];  // claim Clears at the CSR row port
  row_evt_t rows[$];  // row events, oldest first (kept until cleared)
  longint unsigned last_scan[];  // per source, 0 = never
  longint unsigned last_sent[];
  longint unsigned last_sent_ps[];  // simulation time of the last sent notice
  longint unsigned last_fall[];
  longint unsigned last_rise[];
  longint unsigned last_src_wr[];
  longint unsigned last_dom_wr[esk_pkg::MaxDomains];
  int unsigned sent_count[];  // per source: sent notices since reset
  // per source: sent notices in a cycle where the APLIC's pending bit of the source was already
  // clear (the issue stage re-checks pending in the issue cycle)
  int unsigned sent_unpending[];
  // per source: eligibility falls not caused by a send (withdrawn while eligible)
  int unsigned withdrawn[];
  logic [esk_pkg::MaxSources:0] msi_pend_q;
  bit claim_wait[256];  // by hart  // a claim's Clear not yet on the port
  int unsigned claim_wait_file[256];
  logic [esk_pkg::MaxSources:0] rect_q;
  // Offsets seen (index offset + Window), and the other phases, for the tests' own checks
  int unsigned offsets_seen[2*Window+1];
  int unsigned drops_seen[3];
  int unsigned cfg_wr_seen[2][3];  // [domaincfg][phase]

  function new(virtual esk_probe_if vif_in, esk_coverage cov_in, int unsigned num_sources_in);
    vif            = vif_in;
    cov            = cov_in;
    num_sources    = num_sources_in;
    ids_per_row    = 64;
    debug          = $test$plusargs("race_debug");
    last_scan      = new[num_sources_in + 1];
    last_sent      = new[num_sources_in + 1];
    last_sent_ps   = new[num_sources_in + 1];
    last_fall      = new[num_sources_in + 1];
    last_rise      = new[num_sources_in + 1];
    last_src_wr    = new[num_sources_in + 1];
    sent_count     = new[num_sources_in + 1];
    sent_unpending = new[num_sources_in + 1];
    withdrawn      = new[num_sources_in + 1];
    clear_state();
    foreach (offsets_seen[k]) offsets_seen[k] = 0;
    foreach (drops_seen[k]) drops_seen[k] = 0;
    foreach (cfg_wr_seen[a, b]) cfg_wr_seen[a][b] = 0;
  endfunction

  function void clear_state();
    cycle = 0;
    sets.delete();
    clears.delete();
    rows.delete();
    foreach (last_scan[s]) begin
      last_scan[s]      = 0;
      last_sent[s]      = 0;
      last_sent_ps[s]   = 0;
      last_fall[s]      = 0;
      last_rise[s]      = 0;
      last_src_wr[s]    = 0;
      sent_count[s]     = 0;
      sent_unpending[s] = 0;
      withdrawn[s]      = 0;
    end
    msi_pend_q = '0;
    foreach (last_dom_wr[d]) last_dom_wr[d] = 0;
    foreach (claim_wait[h]) claim_wait[h] = 1'b0;
    rect_q = '0;
  endfunction

  task start();
    fork
      run();
    join_none
  endtask

  task run();
    forever begin
      @(posedge vif.clk_i);
      if (vif.rst_ni !== 1'b1) clear_state();
      else sample ();
    end
  endtask

  // Phase of source s at the current cycle.
  function phase_e phase_of(int unsigned s);
    if (last_sent[s] != 0 && last_sent[s] >= last_scan[s] &&
        cycle - last_sent[s] <= 64'(Recent)) begin
      return PhInFlight;
    end
    if (last_scan[s] != 0 && last_scan[s] > last_sent[s] &&
        cycle - last_scan[s] <= 64'(4 * Recent)) begin
      return PhScanned;
    end
    return PhIdle;
  endfunction

  // The most advanced phase over every source (for a domaincfg write).
  function phase_e phase_any();
    phase_e p;
    phase_e best;
    best = PhIdle;
    for (int unsigned s = 1; s <= num_sources; s++) begin
      if (last_scan[s] == 0 && last_sent[s] == 0) continue;
      p = phase_of(s);
      if (p > best) best = p;
    end
    return best;
  endfunction

  function void pair(set_evt_t st, set_evt_t cl);
    int off;
    if (st.hart != cl.hart || st.file != cl.file || st.row != cl.row) return;
    off = int'(st.cycle) - int'(cl.cycle);
    if (off < -Window || off > Window) return;
    offsets_seen[off+Window]++;
    cov.sample_claim_set(off);
  endfunction

  function void sample ();
    set_evt_t e;
    row_evt_t r;
    phase_e   p;
    cycle++;
    // Set ports
    if (vif.set0_valid === 1'b1 && vif.set0_ready === 1'b1) begin
      e.cycle = cycle;
      e.hart  = 32'(vif.set0_hart);
      e.file  = 32'(vif.set0_file);
      e.id    = 32'(vif.set0_id);
      e.row   = 32'(vif.set0_id) / ids_per_row;
      sets.push_back(e);
      foreach (clears[k]) pair(e, clears[k]);
    end
    if (vif.set1_valid === 1'b1) begin
      e.cycle = cycle;
      e.hart  = 32'(vif.set1_hart);
      e.file  = 32'(vif.set1_file);
      e.id    = 32'(vif.set1_id);
      e.row   = 32'(vif.set1_id) / ids_per_row;
      sets.push_back(e);
      foreach (clears[k]) pair(e, clears[k]);
    end
    if (debug && (vif.claim_valid === 1'b1 || vif.bank_csr_valid === 1'b1)) begin
      $display({"RACE %0d: claim %b hart %0d file %0d; row port valid %b ready %b func %0d ",
                "hart %0d file %0d row %0d"}, cycle, vif.claim_valid, vif.claim_hart,
                 vif.claim_file, vif.bank_csr_valid, vif.bank_csr_ready, vif.bank_csr_func,
                 vif.bank_csr_hart, vif.bank_csr_file, vif.bank_csr_row);
    end
    // Claims: the notice, then the Clear at the CSR row port
    if (vif.claim_valid === 1'b1) begin
      claim_wait[vif.claim_hart]      = 1'b1;
      claim_wait_file[vif.claim_hart] = 32'(vif.claim_file);
    end
    if (vif.bank_csr_valid === 1'b1 && vif.bank_csr_ready === 1'b1 &&
        vif.bank_csr_func == 2'(esk_pkg::BankFuncClear) && claim_wait[vif.bank_csr_hart] &&
        claim_wait_file[vif.bank_csr_hart] == 32'(vif.bank_csr_file)) begin
      claim_wait[vif.bank_csr_hart] = 1'b0;
      e.cycle                       = cycle;
      e.hart                        = 32'(vif.bank_csr_hart);
      e.file                        = 32'(vif.bank_csr_file);
      e.row                         = 32'(vif.bank_csr_row);
      e.id                          = 0;
      clears.push_back(e);
      // sets of this cycle and of the Window cycles before
      foreach (sets[k]) if (sets[k].cycle + 64'(Window) >= cycle) pair(sets[k], e);
    end
    // Row events
    for (int unsigned b = 0; b < vif.MaxBanks; b++) begin
      if (vif.evt_valid[b] === 1'b1) begin
        r.cycle  = cycle;
        r.hart   = 32'(vif.evt_hart[b]);
        r.file   = 32'(vif.evt_file[b]);
        r.row    = 32'(vif.evt_row[b]);
        r.csr    = vif.evt_csr[b];
        r.rescan = vif.evt_rescan[b];
        rows.push_back(r);
      end
    end
    // Eligibility withdrawn: a fall in this cycle without the source's sent notice in the
    // cycle before (a send clears pending at the end of its cycle); checked before this cycle's
    // sent notices are recorded.
    for (int unsigned s = 1; s <= num_sources; s++) begin
      if (msi_pend_q[s] === 1'b1 && vif.msi_pend_any[s] === 1'b0 && last_sent[s] + 1 != cycle) begin
        withdrawn[s]++;
      end
    end
    msi_pend_q = vif.msi_pend_any;
    // Notifier: scans and issues
    if (vif.tgt_rd_valid === 1'b1 && vif.tgt_rd_ready === 1'b1 &&
        32'(vif.tgt_rd_src) <= num_sources) begin
      last_scan[vif.tgt_rd_src] = cycle;
    end
    if (vif.sent_valid === 1'b1 && 32'(vif.sent_src) <= num_sources) begin
      last_sent[vif.sent_src]    = cycle;
      last_sent_ps[vif.sent_src] = longint'($time);
      sent_count[vif.sent_src]++;
      if (vif.aplic_pending[10'(vif.sent_src)] !== 1'b1) sent_unpending[vif.sent_src]++;
    end
    // Level changes at the APLIC
    for (int unsigned s = 1; s <= num_sources; s++) begin
      if (vif.rect_level[s] === 1'b1 && rect_q[s] !== 1'b1) last_rise[s] = cycle;
      if (vif.rect_level[s] === 1'b0 && rect_q[s] === 1'b1) begin
        last_fall[s] = cycle;
        p            = phase_of(s);
        drops_seen[p]++;
        cov.sample_level_drop(int'(p));
      end
    end
    rect_q = vif.rect_level;
    // Configuration writes
    if (vif.src_cfg_wr_valid === 1'b1 && 32'(vif.src_cfg_wr_src) <= num_sources) begin
      last_src_wr[vif.src_cfg_wr_src] = cycle;
      p                               = phase_of(32'(vif.src_cfg_wr_src));
      cfg_wr_seen[0][p]++;
      cov.sample_cfg_write(1'b0, int'(p));
    end
    for (int unsigned d = 0; d < esk_pkg::MaxDomains; d++) begin
      if (vif.dom_cfg_wr[d] === 1'b1) begin
        last_dom_wr[d] = cycle;
        p              = phase_any();
        cfg_wr_seen[1][p]++;
        cov.sample_cfg_write(1'b1, int'(p));
      end
    end
    // History: 64 cycles of sets and clears; row events are cleared by the tests
    while (sets.size() != 0 && sets[0].cycle + 64 < cycle) void'(sets.pop_front());
    while (clears.size() != 0 && clears[0].cycle + 64 < cycle) void'(clears.pop_front());
    while (rows.size() > 4096) void'(rows.pop_front());
  endfunction

endclass
