`default_nettype none
// tb_esk_file_bank: self-checking unit test of esk_file_bank, written from "Esker-AIA
// architecture" (sections "Interfaces", "File bank and the throughput argument" and "Latency
// budgets") and "Esker-AIA register specification" (eip and eie), not from the RTL.
//
// A behavioural model holds the eip and eie rows of every (hart, file, row). Each row event is
// matched to the operation it reports (in its bank: the oldest CSR operation, a rescan read of
// that row, or the head of the port-0 or port-1 set order), the model applies the operation, and
// the event's nonempty and first, every CSR response (the row before the operation, in request
// order per bank), every set_done (once per tag, not before its row event), every port-1 credit
// (never above DirectDepth) and the readiness rules after reset are checked against it.
// Phases, each directed then constrained-random with random valid gaps: reset and RAM clear,
// idle latencies, identity 0, back-to-back updates of one row, set and clear of one bit in
// consecutive cycles, claims against sets of the same identity at offsets -3..3, one-bank
// conflicts and their update rate, port 0 under saturating CSR traffic, port-1 credits, the CSR
// starvation guard and rescan priority under saturating sets, rescans interleaved, random
// traffic, reset under traffic. The bounds follow from the scheduling rule (see localparams).
// Ends with PASS, or FAIL: reason and a non-zero exit. Seed: +verilator+seed+<n>. The
// configuration comes from +define+ESK_DEFAULT_CFG; the tensor-array run is shorter.
`include "esk_typedef.svh"
`include "esk_cfg_default.svh"
module tb_esk_file_bank;

  localparam esk_pkg::esk_cfg_t Cfg = `ESK_DEFAULT_CFG;
  `ESK_TYPEDEF_ALL(Cfg)

  localparam int unsigned NumBanks = Cfg.NumBanks;
  localparam int unsigned NumHarts = Cfg.NumHarts;
  // Files and rows typed from the register specification: M, S and NumGuests guest files per
  // hart, identities 0..NumIds in 64-bit rows.
  localparam int unsigned FilesPerHart = Cfg.NumGuests + 2;
  localparam int unsigned RowsPerFile = (Cfg.NumIds + 1) / 64;
  localparam int unsigned RowsPerHart = FilesPerHart * RowsPerFile;
  localparam int unsigned NumRows = NumHarts * RowsPerHart;
  localparam int unsigned NumTags = esk_pkg::set_tags(Cfg);
  localparam int unsigned Credits = Cfg.DirectDepth;
  localparam int unsigned HartW = esk_pkg::hart_w(Cfg);
  localparam int unsigned FileW = esk_pkg::file_w(Cfg);
  localparam int unsigned RowW = esk_pkg::row_w(Cfg);
  localparam int unsigned IdW = esk_pkg::id_w(Cfg);
  localparam int unsigned TagW = esk_pkg::set_tag_w(Cfg);
  // Row key and bank, typed from the file bank unit page, section "Banking": the row key of
  // identity i of file f of hart h is {h, f, i >> 6}, the file field wide enough for M, S and
  // the guests, the row field padded to a power of two and absent for a file of one row, the
  // hart field absent for one hart; the bank is the XOR of all log2(NumBanks)-bit fields of the
  // key from the lowest (the top one narrower), the address the key without those low bits.
  localparam int unsigned SpecBankBits = $clog2(NumBanks);
  localparam int unsigned SpecHartBits = (NumHarts <= 1) ? 0 : $clog2(NumHarts);
  localparam int unsigned SpecFileBits = (FilesPerHart <= 1) ? 1 : $clog2(FilesPerHart);
  localparam int unsigned SpecRowBits = (RowsPerFile <= 1) ? 0 : $clog2(RowsPerFile);
  localparam int unsigned SpecKeyBits = SpecHartBits + SpecFileBits + SpecRowBits;
  localparam int unsigned BankDepth = 1 << (SpecKeyBits - SpecBankBits);
  // Addresses in use per bank (file bank unit page, sections "Banking" and "RAM layout"): with
  // a row field of at least log2(NumBanks) bits the address is {file, hart, upper row bits} and
  // the existing files fill the low addresses; otherwise every address of the bank is in use.
  localparam int unsigned SpecBankRows = (SpecRowBits >= SpecBankBits) ?
      FilesPerHart * (1 << (SpecHartBits + SpecRowBits - SpecBankBits)) : BankDepth;
  // RAM rows per RAM (same page, "RAM layout"): the used addresses are cut into groups of a
  // power-of-two size; at least two RAMs, each of twice the group size (eip rows of one group,
  // eie rows of the next). The size leaves the fewest RAM rows unused, the larger on a tie,
  // among the sizes that give RAMs of at least 128 rows where the bank has 128 addresses or
  // more. The post-reset sweep clears one RAM row per cycle: SpecRamRows cycles ("Reset sweep").
  function automatic int unsigned spec_ram_rows();
    int unsigned best_rows;
    int unsigned best_waste;
    bit          have;
    have       = 1'b0;
    best_rows  = 0;
    best_waste = 0;
    for (int unsigned g = 1; g <= SpecBankRows; g = g * 2) begin
      int unsigned groups;
      int unsigned rams;
      int unsigned waste;
      groups = 0;
      for (int unsigned a = 0; a < SpecBankRows; a = a + g) groups++;
      rams  = (groups < 2) ? 2 : groups;
      waste = rams * 2 * g - 2 * SpecBankRows;
      if (SpecBankRows < 128 || 2 * g >= 128) begin
        if (!have || waste <= best_waste) begin
          have       = 1'b1;
          best_rows  = 2 * g;
          best_waste = waste;
        end
      end
    end
    return best_rows;
  endfunction
  localparam int unsigned SpecRamRows = spec_ram_rows();
  // The tensor-array build and simulation are slow: fewer random cycles per phase.
  localparam bit Short = NumBanks > 2;
  localparam int unsigned RandCycles = Short ? 3000 : 8000;
  // Starvation guard: a CSR operation that has waited 32 cycles takes the next free slot; then
  // S1 to S3 and the response. Bound from the request handshake to the response.
  localparam int unsigned GuardWait = 32;
  localparam int unsigned CsrGuardBound = GuardWait + 8;
  // Any CSR operation: the guard bound plus the response arbitration over the banks.
  localparam int unsigned CsrBound = CsrGuardBound + NumBanks + 8;
  // A rescan read has priority over set traffic: before its S1 it waits at most for a reserved
  // write slot and an urgent CSR operation; then S1 to S3. Bound from handshake to row event.
  localparam int unsigned RescanBound = 10;
  // No operation may stay outstanding longer than this (a lost or stuck operation).
  localparam int unsigned StuckLimit = 600;
  // Drain bound: a read-back of every row through the CSR port at tensor-array takes thousands.
  localparam int unsigned DrainLimit = 4000 + 8 * NumRows;
  localparam int unsigned WatchdogCycles = Short ? 160000 : 200000;

  // Target modes of the random traffic
  localparam int unsigned ModeAny = 0;  // any row
  localparam int unsigned ModeRow = 1;  // one row
  localparam int unsigned ModeBank = 2;  // rows of one bank
  localparam int unsigned ModeSpread = 3;  // sets rotate over the banks, CSR and rescan any row
  localparam int unsigned ModeHot = 4;  // four rows in two banks
  // Traffic sources
  localparam int unsigned SrcSet0 = 0;
  localparam int unsigned SrcSet1 = 1;
  localparam int unsigned SrcCsr = 2;
  localparam int unsigned SrcRescan = 3;

  typedef enum logic [1:0] {
    OpSet0,
    OpSet1,
    OpCsr,
    OpRescan
  } op_kind_e;

  // One operation as the testbench tracks it.
  typedef struct packed {
    op_kind_e                kind;
    logic [31:0]             idx;   // row index (hart * RowsPerHart + file * RowsPerFile + row)
    logic [5:0]              bitn;  // set: bit of the identity in its row
    logic [7:0]              tag;   // set: tag
    esk_pkg::esk_bank_func_e func;  // CSR
    logic                    eie;   // CSR: the eie row
    logic [63:0]             data;  // CSR
    logic [63:0]             mask;  // CSR
    logic [31:0]             cyc;   // directed: earliest offer cycle; queued: handshake cycle
  } op_t;

  logic                             clk;
  logic                             rst_n;
  int unsigned                      cycle;

  // Ports of the design
  esk_set_req_t                     set0_req;
  logic                             set0_valid;
  logic                             set0_ready;
  logic              [ NumTags-1:0] set0_done;
  esk_set_req_t                     set1_req;
  logic                             set1_valid;
  logic                             set1_credit;
  logic              [ NumTags-1:0] set1_done;
  esk_bank_csr_req_t                csr_req;
  logic                             csr_valid;
  logic                             csr_ready;
  esk_bank_csr_rsp_t                csr_rsp;
  logic                             csr_rsp_valid;
  esk_rescan_req_t                  rs_req;
  logic                             rs_valid;
  logic                             rs_ready;
  logic              [NumBanks-1:0] rs_free;
  esk_row_evt_t                     row_evt           [NumBanks];
  logic                             row_evt_valid     [NumBanks];
  logic                             init_done;
  logic                             idle;
  // The design's per-bank CSR ports and its claim port. The testbench drives one CSR stream;
  // the hookup routes it to the port of the request's bank. The claim port is not driven here
  // (claims are CSR Clears of one eip bit in this testbench).
  esk_bank_csr_req_t                csr_req_bank      [NumBanks];
  logic              [NumBanks-1:0] csr_valid_bank;
  logic              [NumBanks-1:0] csr_ready_bank;
  esk_claim_req_t                   claim_req;
  logic              [NumBanks-1:0] claim_ready;
  logic              [NumHarts-1:0] claim_done;
  logic                             clk_req;
  int unsigned                      csr_req_bank_idx;
  // Port 0 of the file bank is one port per bank; the stream below routes to its bank.
  esk_set_req_t                     set0_req_bank     [NumBanks];
  logic              [NumBanks-1:0] set0_valid_bank;
  logic              [NumBanks-1:0] set0_ready_bank;
  int unsigned                      set0_req_bank_idx;

  function automatic int unsigned spec_key(int unsigned h, int unsigned f, int unsigned r);
    return (((h << SpecFileBits) | f) << SpecRowBits) | r;
  endfunction
  function automatic int unsigned spec_bank(int unsigned h, int unsigned f, int unsigned r);
    int unsigned key;
    int unsigned bank;
    key  = spec_key(h, f, r);
    bank = 0;
    for (int unsigned lsb = 0; lsb < SpecKeyBits; lsb += SpecBankBits) begin
      bank = bank ^ ((key >> lsb) & (NumBanks - 1));
    end
    return bank;
  endfunction

  assign claim_req = '0;
  always_comb begin : p_csr_route
    csr_req_bank_idx =
        spec_bank(32'(csr_req.hart), 32'(csr_req.file), (RowsPerFile > 1) ? 32'(csr_req.row) : 0);
    for (int unsigned b = 0; b < NumBanks; b++) begin
      csr_req_bank[b]   = csr_req;
      csr_valid_bank[b] = csr_valid && (csr_req_bank_idx == b);
    end
    csr_ready = csr_ready_bank[csr_req_bank_idx];
  end

  always_comb begin : p_set0_route
    set0_req_bank_idx = spec_bank(32'(set0_req.hart), 32'(set0_req.file),
                                  (RowsPerFile > 1) ? 32'(set0_req.id) / 64 : 0);
    for (int unsigned b = 0; b < NumBanks; b++) begin
      set0_req_bank[b]   = set0_req;
      set0_valid_bank[b] = set0_valid && (set0_req_bank_idx == b);
    end
    set0_ready = set0_ready_bank[set0_req_bank_idx];
  end

  esk_file_bank #(
      .Cfg           (Cfg),
      .set_req_t     (esk_set_req_t),
      .bank_csr_req_t(esk_bank_csr_req_t),
      .bank_csr_rsp_t(esk_bank_csr_rsp_t),
      .claim_req_t   (esk_claim_req_t),
      .row_evt_t     (esk_row_evt_t),
      .rescan_req_t  (esk_rescan_req_t)
  ) i_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .set0_req_i     (set0_req_bank),
      .set0_valid_i   (set0_valid_bank),
      .set0_ready_o   (set0_ready_bank),
      .set0_done_o    (set0_done),
      .set1_req_i     (set1_req),
      .set1_valid_i   (set1_valid),
      .set1_credit_o  (set1_credit),
      .set1_done_o    (set1_done),
      .claim_req_i    (claim_req),
      .claim_valid_i  (1'b0),
      .claim_ready_o  (claim_ready),
      .claim_done_o   (claim_done),
      .csr_req_i      (csr_req_bank),
      .csr_valid_i    (csr_valid_bank),
      .csr_ready_o    (csr_ready_bank),
      .csr_rsp_o      (csr_rsp),
      .csr_rsp_valid_o(csr_rsp_valid),
      .rescan_req_i   (rs_req),
      .rescan_valid_i (rs_valid),
      .rescan_ready_o (rs_ready),
      .rescan_free_o  (rs_free),
      .row_evt_o      (row_evt),
      .row_evt_valid_o(row_evt_valid),
      // No claims here: every cluster idle.
      .cluster_idle_i ('1),
      .init_done_o    (init_done),
      .idle_o         (idle),
      .clk_req_o      (clk_req)
  );

  task automatic fail(input string msg);
    $display("FAIL: [cycle %0d] %s", cycle, msg);
    $fatal(1, "FAIL: %s", msg);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Row indices, banks and bit helpers (the bank mapping typed from the specification above)
  // ---------------------------------------------------------------------------------------------
  function automatic int unsigned idx_of(int unsigned h, int unsigned f, int unsigned r);
    return h * RowsPerHart + f * RowsPerFile + r;
  endfunction
  function automatic int unsigned hart_of(int unsigned idx);
    return idx / RowsPerHart;
  endfunction
  function automatic int unsigned file_of(int unsigned idx);
    return (idx % RowsPerHart) / RowsPerFile;
  endfunction
  function automatic int unsigned row_of(int unsigned idx);
    return idx % RowsPerFile;
  endfunction
  function automatic int unsigned bank_of(int unsigned idx);
    return spec_bank(hart_of(idx), file_of(idx), row_of(idx));
  endfunction
  // The typed mapping against the unit page's statements: the concrete formulas of the two
  // shipped configurations (section "Banking") and, for every key, one row per bank and address
  // (the bijection; rows of files that do not exist leave addresses unused).
  task automatic check_bank_mapping();
    int unsigned h;
    int unsigned f;
    int unsigned r;
    int unsigned want;
    bit          used [int unsigned];
    int unsigned slot;
    for (int unsigned i = 0; i < NumRows; i++) begin
      h = hart_of(i);
      f = file_of(i);
      r = row_of(i);
      if (NumBanks == 8 && NumHarts == 32 && SpecFileBits == 3 && SpecRowBits == 3) begin
        want = (r ^ f ^ (h & 7) ^ (h >> 3)) & 7;
        if (bank_of(i) != want)
          fail($sformatf("bank mapping: row %0d in bank %0d, not %0d", i, bank_of(i), want));
      end
      if (NumBanks == 2 && NumHarts == 2 && SpecFileBits == 2 && SpecRowBits == 0) begin
        want = (h ^ f ^ (f >> 1)) & 1;
        if (bank_of(i) != want)
          fail($sformatf("bank mapping: row %0d in bank %0d, not %0d", i, bank_of(i), want));
      end
      slot = (spec_key(h, f, r) >> SpecBankBits) * NumBanks + bank_of(i);
      if (used.exists(slot))
        fail($sformatf(
             "bank mapping: two rows at bank %0d address %0d",
             bank_of(
                 i
             ),
             spec_key(
                 h, f, r
             ) >> SpecBankBits
             ));
      if ((spec_key(h, f, r) >> SpecBankBits) >= BankDepth) fail("bank mapping: address too deep");
      used[slot] = 1'b1;
    end
  endtask
  // The j-th row of an order in which consecutive rows belong to different harts and, where a
  // file has several rows, to different banks (a bijection on 0..NumRows-1).
  function automatic int unsigned spread_idx(int unsigned j);
    int unsigned h;
    int unsigned rest;
    h    = j % NumHarts;
    rest = j / NumHarts;
    return idx_of(h, rest / RowsPerFile, (rest % RowsPerFile + h) % RowsPerFile);
  endfunction
  function automatic int unsigned lowest(logic [63:0] v);
    for (int unsigned k = 0; k < 64; k++) begin
      if (v[k]) return k;
    end
    return 0;
  endfunction
  function automatic string row_name(int unsigned idx);
    return $sformatf("(hart %0d file %0d row %0d)", hart_of(idx), file_of(idx), row_of(idx));
  endfunction
  // Bits the CSR path may change: the engine clears the mask bit of identity 0 in row 0.
  function automatic logic [63:0] legal_mask(int unsigned idx, logic [63:0] m);
    return (row_of(idx) == 0) ? (m & ~64'd1) : m;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Model and scoreboard state
  // ---------------------------------------------------------------------------------------------
  logic [63:0] m_eip[NumRows];
  logic [63:0] m_eie[NumRows];
  int unsigned bank_rows[NumBanks][$];
  int unsigned hot_rows[$];
  // Accepted operations whose row event has not been seen, per bank
  op_t q_set0[NumBanks][$];
  op_t q_set1[NumBanks][$];
  op_t q_csr[NumBanks][$];
  op_t q_rs[NumBanks][$];
  // Harts whose CSR operation produced its event and awaits its response, per bank in order
  int unsigned q_rsp[NumBanks][$];
  // Tags: in use (presented, done not yet seen), event seen
  bit tag_busy[2][NumTags];
  bit tag_evt[2][NumTags];
  int unsigned tag_cyc[2][NumTags];
  // CSR operation per hart (one outstanding): presented, event seen, expected rdata, bank
  bit hart_busy[NumHarts];
  bit hart_evt[NumHarts];
  logic [63:0] hart_exp[NumHarts];
  int unsigned hart_bank[NumHarts];
  int unsigned hart_vcyc[NumHarts];
  int unsigned hart_acc[NumHarts];
  int credits;
  // Directed operations, offered in order from their cycle on
  op_t d_set0[$];
  op_t d_set1[$];
  op_t d_csr[$];
  op_t d_rs[$];

  // Reset and init tracking
  bit seen_reset;
  bit in_init;
  int unsigned init_cycles;
  // Rescan skid register as the ports show it: a read waits in it, for the bank below
  bit rs_skid;
  int unsigned rs_skid_bank;
  int unsigned cnt_skid;
  int unsigned init_count;

  // Knobs written by the sequence, read by the driver
  bit rand_on;
  int unsigned mode;
  int unsigned mode_idx;
  int unsigned mode_bank;
  int unsigned few_bits;  // 1: sets and one-hot CSR data use bits 1..3 only
  int unsigned pct[4];
  int unsigned set0_period;  // ModeSpread: a port-0 offer every set0_period cycles
  int unsigned claim_pct;  // share of CSR operations that are claims
  int unsigned csr_eie_pct;  // share of other CSR operations on eie rows
  int unsigned spread_ctr[2];
  int unsigned csr_bound;
  bit rescan_bound_on;

  // Measurement and coverage
  bit measure;
  int unsigned m_offers0;
  int unsigned m_stalls0;
  int unsigned m_evt_set[2];
  int unsigned m_evt_bank;
  int unsigned m_credit_zero;
  int unsigned cnt_evt[4];
  int unsigned cnt_done;
  int unsigned cnt_rsp;
  int unsigned cnt_credit;
  int unsigned cnt_ambiguous;
  int unsigned cnt_fwd_row;  // events of one row in consecutive cycles
  int unsigned last_evt_idx[NumBanks];
  int unsigned last_evt_cyc[NumBanks];
  int unsigned max_csr_lat;
  int unsigned min_csr_lat;
  // Idle-bank latencies of the specification's latency budgets (section "Latency budgets"):
  // port 0 handshake to row event 2 cycles, port-1 send and CSR handshake to row event 3.
  bit lat_check;
  int unsigned lat_seen[4];
  int unsigned max_rs_lat;
  // Claim race: the order of the set (S) and the Clear (C) of the watched bit
  bit race_on;
  int unsigned race_idx;
  logic [5:0] race_bit;
  string race_log;
  int unsigned race_orders[2][7][2];

  // Next values of the driven signals, computed by the step, assigned at its end
  esk_set_req_t nx_set0_req;
  logic nx_set0_valid;
  esk_set_req_t nx_set1_req;
  logic nx_set1_valid;
  esk_bank_csr_req_t nx_csr_req;
  logic nx_csr_valid;
  esk_rescan_req_t nx_rs_req;
  logic nx_rs_valid;
  op_t cur_set0;
  op_t cur_set1;
  op_t cur_csr;
  op_t cur_rs;

  // ---------------------------------------------------------------------------------------------
  // Model reset: the RAM clear sweep leaves every row zero; operations in flight are dropped.
  // ---------------------------------------------------------------------------------------------
  task automatic reset_model();
    for (int unsigned i = 0; i < NumRows; i++) begin
      m_eip[i] = '0;
      m_eie[i] = '0;
    end
    for (int unsigned b = 0; b < NumBanks; b++) begin
      q_set0[b].delete();
      q_set1[b].delete();
      q_csr[b].delete();
      q_rs[b].delete();
      q_rsp[b].delete();
      last_evt_cyc[b] = 0;
    end
    for (int unsigned p = 0; p < 2; p++) begin
      for (int unsigned t = 0; t < NumTags; t++) begin
        tag_busy[p][t] = 1'b0;
        tag_evt[p][t]  = 1'b0;
      end
    end
    for (int unsigned h = 0; h < NumHarts; h++) begin
      hart_busy[h] = 1'b0;
      hart_evt[h]  = 1'b0;
    end
    credits = int'(Credits);
    d_set0.delete();
    d_set1.delete();
    d_csr.delete();
    d_rs.delete();
  endtask

  // ---------------------------------------------------------------------------------------------
  // Row events
  // ---------------------------------------------------------------------------------------------
  function automatic bit evt_matches(esk_row_evt_t ev, logic [63:0] pe);
    if (ev.nonempty != (pe != '0)) return 1'b0;
    if (pe != '0 && 32'(ev.first) != lowest(pe)) return 1'b0;
    return 1'b1;
  endfunction

  task automatic race_note(int unsigned idx, string what);
    if (race_on && idx == race_idx) race_log = {race_log, what};
  endtask

  task automatic apply_set(op_t op);
    int unsigned p;
    p                       = (op.kind == OpSet1) ? 1 : 0;
    m_eip[op.idx][op.bitn]  = 1'b1;
    tag_evt[p][32'(op.tag)] = 1'b1;
    if (op.bitn == race_bit) race_note(op.idx, "S");
    if (measure) m_evt_set[p]++;
  endtask

  task automatic process_event(int unsigned b, esk_row_evt_t ev);
    int unsigned        idx;
    int unsigned        k;
    int unsigned        lat;
    logic        [63:0] old;
    logic        [63:0] dm;
    op_t                op;
    op_t                c0;
    op_t                c1;
    bit                 has0;
    bit                 has1;
    bit                 ok0;
    bit                 ok1;
    bit                 pick1;
    string              rn;
    string              on;
    if (32'(ev.hart) >= NumHarts || 32'(ev.file) >= FilesPerHart
        || 32'(ev.row) >= RowsPerFile) begin
      fail($sformatf(
           "bank %0d: row event names a row that does not exist: hart %0d file %0d row %0d",
           b,
           ev.hart,
           ev.file,
           ev.row
           ));
    end
    idx = idx_of(32'(ev.hart), 32'(ev.file), 32'(ev.row));
    rn  = row_name(idx);
    if (bank_of(idx) != b) begin
      fail($sformatf("bank %0d: row event of %s, which is in bank %0d", b, rn, bank_of(idx)));
    end
    if (ev.rescan && ev.csr) fail($sformatf("bank %0d: row event with both rescan and csr", b));
    if (last_evt_cyc[b] + 1 == cycle && last_evt_idx[b] == idx) cnt_fwd_row++;
    last_evt_cyc[b] = cycle;
    last_evt_idx[b] = idx;
    if (ev.csr) begin
      if (q_csr[b].size() == 0) begin
        fail($sformatf("bank %0d: csr row event of %s with no CSR operation outstanding", b, rn));
      end
      op = q_csr[b].pop_front();
      if (op.idx != idx) begin
        on = row_name(op.idx);
        fail($sformatf("bank %0d: csr row event of %s, the oldest CSR operation is on %s", b, rn, on
             ));
      end
      old = op.eie ? m_eie[idx] : m_eip[idx];
      dm  = op.data & op.mask;
      case (op.func)
        esk_pkg::BankFuncWrite: dm = (old & ~op.mask) | dm;
        esk_pkg::BankFuncSet:   dm = old | dm;
        esk_pkg::BankFuncClear: dm = old & ~dm;
        default:                dm = old;
      endcase
      if (op.eie) m_eie[idx] = dm;
      else m_eip[idx] = dm;
      if (!op.eie && op.func != esk_pkg::BankFuncRead && old[race_bit] && !dm[race_bit]) begin
        race_note(idx, "C");
      end
      if (lat_check && cycle - op.cyc != 3) begin
        fail($sformatf(
             "idle bank: CSR row event %0d cycles after the handshake, expected 3", cycle - op.cyc
             ));
      end
      if (lat_check) lat_seen[SrcCsr]++;
      hart_exp[hart_of(idx)] = old;
      hart_evt[hart_of(idx)] = 1'b1;
      q_rsp[b].push_back(hart_of(idx));
      cnt_evt[SrcCsr]++;
    end else if (ev.rescan) begin
      k = q_rs[b].size();
      for (int unsigned j = 0; j < q_rs[b].size(); j++) begin
        if (q_rs[b][j].idx == idx) begin
          k = j;
          break;
        end
      end
      if (k == q_rs[b].size()) begin
        fail($sformatf(
             "bank %0d: rescan row event of %s with no rescan of that row outstanding", b, rn));
      end
      op = q_rs[b][k];
      q_rs[b].delete(k);
      lat = cycle - op.cyc;
      if (lat > max_rs_lat) max_rs_lat = lat;
      if (rescan_bound_on && lat > RescanBound) begin
        fail($sformatf(
             "rescan of %s: row event %0d cycles after its handshake (bound %0d)",
             rn,
             lat,
             RescanBound
             ));
      end
      cnt_evt[SrcRescan]++;
    end else begin
      // A set: the head of this bank's port-0 or port-1 order. When both heads are on this row,
      // the done mask of this cycle, then the event's content, tells which one was applied.
      has0 = q_set0[b].size() != 0 && q_set0[b][0].idx == idx;
      has1 = q_set1[b].size() != 0 && q_set1[b][0].idx == idx;
      if (!has0 && !has1) begin
        fail($sformatf(
             "bank %0d: set row event of %s matches neither the port-0 nor the port-1 %s",
             b,
             rn,
             "head set of the bank (lost order or spurious event)"
             ));
      end
      pick1 = has1 && !has0;
      if (has0 && has1) begin
        c0 = q_set0[b][0];
        c1 = q_set1[b][0];
        if (set0_done[32'(c0.tag)] != set1_done[32'(c1.tag)]) begin
          pick1 = set1_done[32'(c1.tag)];
        end else begin
          old          = m_eip[idx];
          old[c0.bitn] = 1'b1;
          ok0          = evt_matches(ev, old & m_eie[idx]);
          old          = m_eip[idx];
          old[c1.bitn] = 1'b1;
          ok1          = evt_matches(ev, old & m_eie[idx]);
          pick1        = ok1 && !ok0;
          if (ok0 && ok1 && c0.bitn != c1.bitn) cnt_ambiguous++;
        end
      end
      if (pick1) op = q_set1[b].pop_front();
      else op = q_set0[b].pop_front();
      if (lat_check && cycle - op.cyc != (pick1 ? 3 : 2)) begin
        fail($sformatf(
             "idle bank: port %0d set row event %0d cycles after the %s, expected %0d",
             pick1,
             cycle - op.cyc,
             pick1 ? "send" : "handshake",
             pick1 ? 3 : 2
             ));
      end
      if (lat_check) lat_seen[pick1?SrcSet1 : SrcSet0]++;
      apply_set(op);
      if (measure && b == mode_bank) m_evt_bank++;
      cnt_evt[pick1?SrcSet1 : SrcSet0]++;
    end
    if (!evt_matches(ev, m_eip[idx] & m_eie[idx])) begin
      fail($sformatf(
           "bank %0d: row event of %s (rescan %0d csr %0d): nonempty %0d first %0d, %s %h",
           b,
           rn,
           ev.rescan,
           ev.csr,
           ev.nonempty,
           ev.first,
           "model eip & eie",
           m_eip[idx] & m_eie[idx]
           ));
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Completions: set_done, credits, CSR responses
  // ---------------------------------------------------------------------------------------------
  task automatic process_done(int unsigned p, logic [NumTags-1:0] done);
    for (int unsigned t = 0; t < NumTags; t++) begin
      if (done[t]) begin
        if (!tag_busy[p][t]) begin
          fail($sformatf("port %0d: set_done of tag %0d, which is not in use", p, t));
        end
        if (!tag_evt[p][t]) begin
          fail($sformatf("port %0d: set_done of tag %0d before the row event of its set", p, t));
        end
        tag_busy[p][t] = 1'b0;
        tag_evt[p][t]  = 1'b0;
        cnt_done++;
      end
    end
  endtask

  task automatic process_rsp(esk_bank_csr_rsp_t rsp);
    int unsigned h;
    int unsigned b;
    int unsigned lat;
    h = 32'(rsp.hart);
    if (h >= NumHarts) fail($sformatf("CSR response for hart %0d, which does not exist", h));
    if (!hart_busy[h] || !hart_evt[h]) begin
      fail($sformatf("CSR response for hart %0d, whose operation has not produced its row event", h
           ));
    end
    b = hart_bank[h];
    if (q_rsp[b].size() == 0 || q_rsp[b][0] != h) begin
      fail($sformatf("CSR response for hart %0d out of request order in bank %0d", h, b));
    end
    void'(q_rsp[b].pop_front());
    if (rsp.rdata != hart_exp[h]) begin
      fail($sformatf(
           "CSR response for hart %0d: rdata %h, expected (row before the operation) %h",
           h,
           rsp.rdata,
           hart_exp[h]
           ));
    end
    lat = cycle - hart_acc[h];
    if (lat > max_csr_lat) max_csr_lat = lat;
    if (lat < min_csr_lat) min_csr_lat = lat;
    if (lat > csr_bound) begin
      fail($sformatf(
           "CSR response for hart %0d %0d cycles after its handshake (bound %0d)", h, lat, csr_bound
           ));
    end
    hart_busy[h] = 1'b0;
    hart_evt[h]  = 1'b0;
    cnt_rsp++;
  endtask

  // ---------------------------------------------------------------------------------------------
  // Stimulus generation
  // ---------------------------------------------------------------------------------------------
  function automatic int unsigned pick_row(int unsigned src);
    int unsigned b;
    case (mode)
      ModeRow:  return mode_idx;
      ModeBank: return bank_rows[mode_bank][$urandom_range(bank_rows[mode_bank].size()-1)];
      ModeHot:  return hot_rows[$urandom_range(hot_rows.size()-1)];
      ModeSpread: begin
        if (src > SrcSet1) return $urandom_range(NumRows - 1);
        b = (spread_ctr[src] + src * (NumBanks / 2)) % NumBanks;
        spread_ctr[src]++;
        return bank_rows[b][$urandom_range(bank_rows[b].size()-1)];
      end
      default:  return $urandom_range(NumRows - 1);
    endcase
  endfunction

  function automatic int unsigned pick_bit(int unsigned idx);
    if (few_bits != 0) return $urandom_range(3, 1);
    if (row_of(idx) == 0) return $urandom_range(63, 1);
    return $urandom_range(63);
  endfunction

  function automatic op_t make_set(op_kind_e kind, int unsigned idx, int unsigned bitn);
    op_t op;
    op      = '0;
    op.kind = kind;
    op.idx  = idx;
    op.bitn = 6'(bitn);
    return op;
  endfunction

  function automatic op_t make_csr(int unsigned idx, esk_pkg::esk_bank_func_e func, bit eie,
                                   logic [63:0] data, logic [63:0] mask);
    op_t        op;
    logic [1:0] half_en;
    // The CSR row request carries an XLEN-bit operand, repeated over the row at XLEN 32, and an
    // enable per 32-bit half: the operation is made one that the request can carry.
    half_en = {|mask[63:32], |mask[31:0]};
    if (Cfg.HartXlen == 32) data = {data[31:0], data[31:0]};
    op      = '0;
    op.kind = OpCsr;
    op.idx  = idx;
    op.func = func;
    op.eie  = eie;
    op.data = data;
    op.mask = legal_mask(idx, {{32{half_en[1]}}, {32{half_en[0]}}});
    return op;
  endfunction

  function automatic int unsigned rand_sel(int unsigned max);
    return $urandom_range(max);
  endfunction
  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic logic [63:0] rand_pattern(int unsigned idx);
    int unsigned sel;
    sel = rand_sel(4);
    case (sel)
      0:       return {$urandom, $urandom};
      1:       return 64'd1 << pick_bit(idx);
      2:       return '1;
      3:       return '0;
      default: return {$urandom, $urandom} & {$urandom, $urandom};
    endcase
  endfunction

  function automatic op_t rand_csr(int unsigned idx);
    logic                    [63:0] pe;
    esk_pkg::esk_bank_func_e        func;
    int unsigned                    sel;
    logic                    [63:0] data;
    logic                    [63:0] mask;
    int unsigned                    r;
    r = $urandom_range(99);
    if (r < claim_pct) begin
      // A claim: Clear of the lowest pending-and-enabled bit as the model holds it now.
      pe = m_eip[idx] & m_eie[idx];
      return make_csr(
          idx, esk_pkg::BankFuncClear, 1'b0, 64'd1 << ((pe != '0) ? lowest(pe) : pick_bit(idx)), '1
      );
    end
    if ($urandom_range(99) < csr_eie_pct) begin
      // eie: mostly Set, so that events keep carrying pending-and-enabled state
      sel = rand_sel(3);
      case (sel)
        0:       return make_csr(idx, esk_pkg::BankFuncWrite, 1'b1, rand_pattern(idx), '1);
        1:       return make_csr(idx, esk_pkg::BankFuncClear, 1'b1, 64'd1 << pick_bit(idx), '1);
        default: return make_csr(idx, esk_pkg::BankFuncSet, 1'b1, rand_pattern(idx), '1);
      endcase
    end
    func = esk_pkg::esk_bank_func_e'($urandom_range(3));
    data = rand_pattern(idx);
    mask = ($urandom_range(1) == 0) ? '1 : rand_pattern(idx);
    return make_csr(idx, func, 1'b0, data, mask);
  endfunction

  function automatic int free_tag(int unsigned p);
    int unsigned start;
    start = $urandom_range(NumTags - 1);
    for (int unsigned j = 0; j < NumTags; j++) begin
      if (!tag_busy[p][(start+j)%NumTags]) return int'((start + j) % NumTags);
    end
    return -1;
  endfunction

  function automatic esk_set_req_t set_req_of(op_t op);
    esk_set_req_t r;
    r.hart = HartW'(hart_of(op.idx));
    r.file = FileW'(file_of(op.idx));
    r.id   = IdW'(row_of(op.idx) * 64 + 32'(op.bitn));
    r.tag  = TagW'(op.tag);
    return r;
  endfunction

  function automatic esk_bank_csr_req_t csr_req_of(op_t op);
    esk_bank_csr_req_t r;
    r.hart    = HartW'(hart_of(op.idx));
    r.file    = FileW'(file_of(op.idx));
    r.row     = RowW'(row_of(op.idx));
    r.eie     = op.eie;
    r.func    = op.func;
    r.data    = $bits(r.data)'(op.data);
    r.half_en = {|op.mask[63:32], |op.mask[31:0]};
    return r;
  endfunction

  function automatic esk_rescan_req_t rs_req_of(op_t op);
    esk_rescan_req_t r;
    r.hart = HartW'(hart_of(op.idx));
    r.file = FileW'(file_of(op.idx));
    r.row  = RowW'(row_of(op.idx));
    return r;
  endfunction

  // Port 0: valid/ready; the request holds until its handshake.
  task automatic drive_set0(bit accepted);
    op_t op;
    int  t;
    bit  have;
    bit  due;
    if (set0_valid && !accepted) return;
    // ModeSpread offers a port-0 request every set0_period cycles.
    due           = mode != ModeSpread || cycle % set0_period == 0;
    nx_set0_valid = 1'b0;
    have          = 1'b0;
    if (d_set0.size() != 0 && d_set0[0].cyc <= cycle) begin
      op   = d_set0[0];
      have = 1'b1;
    end else if (rand_on && due && chance(pct[SrcSet0])) begin
      op      = make_set(OpSet0, 0, 0);
      op.idx  = pick_row(SrcSet0);
      op.bitn = 6'(pick_bit(op.idx));
      have    = 1'b1;
    end
    if (!have) return;
    t = free_tag(0);
    if (t < 0) return;
    if (d_set0.size() != 0 && d_set0[0].cyc <= cycle) void'(d_set0.pop_front());
    op.tag         = 8'(t);
    tag_busy[0][t] = 1'b1;
    tag_evt[0][t]  = 1'b0;
    tag_cyc[0][t]  = cycle;
    cur_set0       = op;
    nx_set0_req    = set_req_of(op);
    nx_set0_valid  = 1'b1;
  endtask

  // Port 1: credited, one request per cycle while a credit is held.
  task automatic drive_set1();
    op_t op;
    int  t;
    bit  have;
    nx_set1_valid = 1'b0;
    if (credits == 0) begin
      m_credit_zero++;
      return;
    end
    have = 1'b0;
    if (d_set1.size() != 0 && d_set1[0].cyc <= cycle) begin
      op   = d_set1[0];
      have = 1'b1;
    end else if (rand_on && pct[SrcSet1] != 0 && chance(pct[SrcSet1])) begin
      op      = make_set(OpSet1, 0, 0);
      op.idx  = pick_row(SrcSet1);
      op.bitn = 6'(pick_bit(op.idx));
      have    = 1'b1;
    end
    if (!have) return;
    t = free_tag(1);
    if (t < 0) return;
    if (d_set1.size() != 0 && d_set1[0].cyc <= cycle) void'(d_set1.pop_front());
    op.tag         = 8'(t);
    tag_busy[1][t] = 1'b1;
    tag_evt[1][t]  = 1'b0;
    tag_cyc[1][t]  = cycle;
    credits--;
    cur_set1      = op;
    nx_set1_req   = set_req_of(op);
    nx_set1_valid = 1'b1;
  endtask

  // CSR row port: valid/ready, one operation outstanding per hart.
  task automatic drive_csr(bit accepted);
    op_t op;
    int  k;
    bit  have;
    if (csr_valid && !accepted) return;
    nx_csr_valid = 1'b0;
    have         = 1'b0;
    k            = -1;
    for (int unsigned j = 0; j < d_csr.size() && j < 64; j++) begin
      if (d_csr[j].cyc <= cycle && !hart_busy[hart_of(d_csr[j].idx)]) begin
        k = int'(j);
        break;
      end
    end
    if (k >= 0) begin
      op = d_csr[k];
      d_csr.delete(k);
      have = 1'b1;
    end else if (d_csr.size() == 0 && rand_on && pct[SrcCsr] != 0 && chance(pct[SrcCsr])) begin
      op   = rand_csr(pick_row(SrcCsr));
      have = !hart_busy[hart_of(op.idx)];
    end
    if (!have) return;
    hart_busy[hart_of(op.idx)] = 1'b1;
    hart_evt[hart_of(op.idx)]  = 1'b0;
    hart_vcyc[hart_of(op.idx)] = cycle + 1;
    cur_csr                    = op;
    nx_csr_req                 = csr_req_of(op);
    nx_csr_valid               = 1'b1;
  endtask

  // Rescan port: valid/ready.
  task automatic drive_rs(bit accepted);
    op_t op;
    bit  have;
    if (rs_valid && !accepted) return;
    nx_rs_valid = 1'b0;
    have        = 1'b0;
    if (d_rs.size() != 0 && d_rs[0].cyc <= cycle) begin
      op   = d_rs.pop_front();
      have = 1'b1;
    end else if (d_rs.size() == 0 && rand_on && pct[SrcRescan] != 0 && chance(pct[SrcRescan])) begin
      op      = '0;
      op.kind = OpRescan;
      op.idx  = pick_row(SrcRescan);
      have    = 1'b1;
    end
    if (!have) return;
    cur_rs      = op;
    nx_rs_req   = rs_req_of(op);
    nx_rs_valid = 1'b1;
  endtask

  // ---------------------------------------------------------------------------------------------
  // One clock edge: check the outputs of the cycle that ends, update the model, drive the next
  // ---------------------------------------------------------------------------------------------
  function automatic bit outstanding_older(int unsigned age);
    for (int unsigned b = 0; b < NumBanks; b++) begin
      if (q_set0[b].size() != 0 && cycle - q_set0[b][0].cyc >= age) return 1'b1;
      if (q_set1[b].size() != 0 && cycle - q_set1[b][0].cyc >= age) return 1'b1;
      if (q_csr[b].size() != 0 && cycle - q_csr[b][0].cyc >= age) return 1'b1;
      if (q_rs[b].size() != 0 && cycle - q_rs[b][0].cyc >= age) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic check_stuck();
    if (outstanding_older(StuckLimit)) begin
      fail($sformatf("an accepted operation has produced no row event for %0d cycles", StuckLimit));
    end
    for (int unsigned p = 0; p < 2; p++) begin
      for (int unsigned t = 0; t < NumTags; t++) begin
        if (tag_busy[p][t] && cycle - tag_cyc[p][t] > StuckLimit) begin
          fail($sformatf("port %0d: no set_done of tag %0d for %0d cycles", p, t, StuckLimit));
        end
      end
    end
    for (int unsigned h = 0; h < NumHarts; h++) begin
      if (hart_busy[h] && cycle - hart_vcyc[h] > StuckLimit) begin
        fail($sformatf("hart %0d: no CSR response for %0d cycles", h, StuckLimit));
      end
    end
  endtask

  task automatic step();
    bit          acc0;
    bit          acc_csr;
    bit          acc_rs;
    int unsigned b;
    nx_set0_req   = set0_req;
    nx_set0_valid = set0_valid;
    nx_set1_req   = set1_req;
    nx_set1_valid = 1'b0;
    nx_csr_req    = csr_req;
    nx_csr_valid  = csr_valid;
    nx_rs_req     = rs_req;
    nx_rs_valid   = rs_valid;
    if (!rst_n) begin
      seen_reset  = 1'b1;
      in_init     = 1'b1;
      rs_skid     = 1'b0;
      init_cycles = 0;
      reset_model();
      nx_set0_valid = 1'b0;
      nx_csr_valid  = 1'b0;
      nx_rs_valid   = 1'b0;
      return;
    end
    if (!seen_reset) begin
      nx_set0_valid = 1'b0;
      nx_csr_valid  = 1'b0;
      nx_rs_valid   = 1'b0;
      return;
    end
    // Post-reset sweep: no port ready, no output valid, for at least one cycle per RAM row.
    if (in_init) begin
      if (!init_done) begin
        init_cycles++;
        if (set0_ready || csr_ready || rs_ready) begin
          fail($sformatf(
               "a port is ready before init_done_o (set0 %0d csr %0d rescan %0d)",
               set0_ready,
               csr_ready,
               rs_ready
               ));
        end
        if (set0_done != '0 || set1_done != '0 || csr_rsp_valid) begin
          fail("a completion during the post-reset sweep");
        end
        for (int unsigned k = 0; k < NumBanks; k++) begin
          if (row_evt_valid[k]) fail("a row event during the post-reset sweep");
        end
        if (init_cycles > SpecRamRows + 8) begin
          fail($sformatf(
               "init_done_o still low %0d cycles after reset (%0d RAM rows per RAM)",
               init_cycles,
               SpecRamRows
               ));
        end
      end else begin
        if (init_cycles + 1 < SpecRamRows) begin
          fail($sformatf(
               "init_done_o after %0d cycles: the sweep clears one RAM row per cycle, %s",
               init_cycles,
               $sformatf(
                   "so it needs one cycle per RAM row (%0d)", SpecRamRows
               )
               ));
        end
        in_init = 1'b0;
        init_count++;
      end
    end
    // The rescan port (file bank unit page, "Ports" and "Pipeline"): the port takes a read while
    // its skid register is empty and the sweep is over; a read taken while its bank's holding
    // register is busy (rescan_free_o bit low) waits in the skid register, which its bank takes
    // in the first cycle its rescan_free_o bit is high. The skid register is rebuilt here from
    // the ports only; rescan_ready_o must equal "sweep over and skid register empty".
    if (rs_ready != (init_done && !rs_skid)) begin
      fail($sformatf(
           "rescan_ready_o %0d, expected %0d (sweep over %0d, a read waiting in the skid %s",
           rs_ready,
           init_done && !rs_skid,
           init_done,
           $sformatf(
               "register %0d)", rs_skid
           )
           ));
    end
    if (rs_skid) begin
      if (rs_free[rs_skid_bank]) begin
        rs_skid = 1'b0;
        cnt_skid++;
      end
    end else if (rs_valid && rs_ready) begin
      rs_skid_bank =
          spec_bank(32'(rs_req.hart), 32'(rs_req.file), (RowsPerFile > 1) ? 32'(rs_req.row) : 0);
      rs_skid = !rs_free[rs_skid_bank];
    end
    // Row events, then the done masks (a done may come with its event), then the response.
    for (int unsigned k = 0; k < NumBanks; k++) begin
      if (row_evt_valid[k]) process_event(k, row_evt[k]);
    end
    process_done(0, set0_done);
    process_done(1, set1_done);
    if (set1_credit) begin
      credits++;
      cnt_credit++;
      if (credits > int'(Credits)) begin
        fail($sformatf("port 1: credit returned with all %0d credits held by the sender", Credits));
      end
    end
    if (csr_rsp_valid) process_rsp(csr_rsp);
    // Handshakes of this edge.
    acc0 = set0_valid && set0_ready;
    if (measure && set0_valid) begin
      m_offers0++;
      if (!set0_ready) m_stalls0++;
    end
    if (acc0) begin
      cur_set0.cyc = cycle;
      q_set0[bank_of(cur_set0.idx)].push_back(cur_set0);
    end
    if (set1_valid) begin
      cur_set1.cyc = cycle;
      q_set1[bank_of(cur_set1.idx)].push_back(cur_set1);
    end
    acc_csr = csr_valid && csr_ready;
    if (acc_csr) begin
      cur_csr.cyc = cycle;
      b           = bank_of(cur_csr.idx);
      q_csr[b].push_back(cur_csr);
      hart_bank[hart_of(cur_csr.idx)] = b;
      hart_acc[hart_of(cur_csr.idx)]  = cycle;
    end
    acc_rs = rs_valid && rs_ready;
    if (acc_rs) begin
      cur_rs.cyc = cycle;
      q_rs[bank_of(cur_rs.idx)].push_back(cur_rs);
    end
    check_stuck();
    if (idle && outstanding_older(3)) begin
      fail("idle_o high with an operation accepted three or more cycles ago and not finished");
    end
    drive_set0(acc0);
    drive_set1();
    drive_csr(acc_csr);
    drive_rs(acc_rs);
  endtask

  initial begin : p_clock
    clk = 1'b0;
    forever #1ns clk = ~clk;
  end

  initial
    forever begin : p_engine
      @(posedge clk);
      cycle <= cycle + 1;
      step();
      set0_req   <= nx_set0_req;
      set0_valid <= nx_set0_valid;
      set1_req   <= nx_set1_req;
      set1_valid <= nx_set1_valid;
      csr_req    <= nx_csr_req;
      csr_valid  <= nx_csr_valid;
      rs_req     <= nx_rs_req;
      rs_valid   <= nx_rs_valid;
    end

  initial begin : p_watchdog
    wait (cycle == WatchdogCycles);
    fail("watchdog: cycle limit reached");
  end

  // ---------------------------------------------------------------------------------------------
  // Sequence helpers
  // ---------------------------------------------------------------------------------------------
  task automatic traffic_off();
    rand_on = 1'b0;
    for (int unsigned s = 0; s < 4; s++) pct[s] = 0;
  endtask

  function automatic bit all_quiet();
    if (d_set0.size() != 0 || d_set1.size() != 0 || d_csr.size() != 0 || d_rs.size() != 0) begin
      return 1'b0;
    end
    // The driven valids and their next values (the step of this edge may have run already).
    if (set0_valid || set1_valid || csr_valid || rs_valid) return 1'b0;
    if (nx_set0_valid || nx_set1_valid || nx_csr_valid || nx_rs_valid) return 1'b0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      if (q_set0[b].size() != 0 || q_set1[b].size() != 0 || q_csr[b].size() != 0
          || q_rs[b].size() != 0 || q_rsp[b].size() != 0) begin
        return 1'b0;
      end
    end
    for (int unsigned p = 0; p < 2; p++) begin
      for (int unsigned t = 0; t < NumTags; t++) begin
        if (tag_busy[p][t]) return 1'b0;
      end
    end
    for (int unsigned h = 0; h < NumHarts; h++) begin
      if (hart_busy[h]) return 1'b0;
    end
    return credits == int'(Credits);
  endfunction

  // Stop the random traffic and wait until every operation has completed and every credit is
  // back; then idle_o must be high.
  task automatic drain(string what);
    int unsigned n;
    traffic_off();
    n = 0;
    while (!all_quiet()) begin
      @(posedge clk);
      n++;
      if (n > DrainLimit) begin
        fail($sformatf(
             "%s: not drained after %0d cycles (credits %0d of %0d)",
             what,
             DrainLimit,
             credits,
             Credits
             ));
      end
    end
    repeat (4) @(posedge clk);
    if (!idle) fail($sformatf("%s: idle_o low four cycles after the last completion", what));
  endtask

  task automatic wait_init();
    int unsigned n;
    n = 0;
    while (in_init || !init_done) begin
      @(posedge clk);
      n++;
      if (n > SpecRamRows + 20) fail("init_done_o never rose");
    end
  endtask

  task automatic do_reset(int unsigned hold);
    @(posedge clk);
    #(1ns / 4);
    rst_n = 1'b0;
    repeat (hold) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // Read every eip and eie row through the CSR port; the model checks each response.
  task automatic readback(string what);
    for (int unsigned j = 0; j < NumRows; j++) begin
      d_csr.push_back(make_csr(spread_idx(j), esk_pkg::BankFuncRead, 1'b0, '0, '0));
      d_csr.push_back(make_csr(spread_idx(j), esk_pkg::BankFuncRead, 1'b1, '0, '0));
    end
    drain(what);
    // The model never lets identity 0 become pending or enabled; the responses matched it.
    for (int unsigned i = 0; i < NumRows; i++) begin
      if (row_of(i) == 0 && (m_eip[i][0] || m_eie[i][0])) begin
        fail($sformatf("%s: identity 0 of %s is set in the model", what, row_name(i)));
      end
    end
    $display("%s: %0d rows read back", what, NumRows);
  endtask

  task automatic csr_at(int unsigned idx, esk_pkg::esk_bank_func_e func, bit eie, logic [63:0] data,
                        logic [63:0] mask, int unsigned at);
    op_t op;
    op     = make_csr(idx, func, eie, data, mask);
    op.cyc = at;
    d_csr.push_back(op);
  endtask

  task automatic set_at(int unsigned port, int unsigned idx, int unsigned bitn, int unsigned at);
    op_t op;
    op     = make_set((port == 0) ? OpSet0 : OpSet1, idx, bitn);
    op.cyc = at;
    if (port == 0) d_set0.push_back(op);
    else d_set1.push_back(op);
  endtask

  task automatic rescan_at(int unsigned idx, int unsigned at);
    op_t op;
    op      = '0;
    op.kind = OpRescan;
    op.idx  = idx;
    op.cyc  = at;
    d_rs.push_back(op);
  endtask

  task automatic knobs(int unsigned m, int unsigned p0, int unsigned p1, int unsigned pc,
                       int unsigned pr);
    mode           = m;
    pct[SrcSet0]   = p0;
    pct[SrcSet1]   = p1;
    pct[SrcCsr]    = pc;
    pct[SrcRescan] = pr;
  endtask

  task automatic run_random(string what, int unsigned cycles);
    int unsigned e0;
    e0      = cnt_evt[0] + cnt_evt[1] + cnt_evt[2] + cnt_evt[3];
    rand_on = 1'b1;
    repeat (cycles) @(posedge clk);
    drain(what);
    $display("%s: %0d cycles, %0d row events", what, cycles,
             cnt_evt[0] + cnt_evt[1] + cnt_evt[2] + cnt_evt[3] - e0);
  endtask

  // Random traffic with random knobs (valid gaps), re-drawn every 256 cycles.
  task automatic run_mixed(string what, int unsigned cycles, int unsigned m);
    for (int unsigned n = 0; n < cycles; n += 256) begin
      knobs(m, $urandom_range(100, 10), $urandom_range(100, 10), $urandom_range(90, 10),
            $urandom_range(40));
      few_bits  = ($urandom_range(3) == 0) ? 1 : 0;
      mode_bank = $urandom_range(NumBanks - 1);
      mode_idx  = $urandom_range(NumRows - 1);
      claim_pct = $urandom_range(60);
      rand_on   = 1'b1;
      repeat (256) @(posedge clk);
    end
    drain(what);
    $display("%s: %0d cycles", what, cycles);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------------------------
  task automatic phase_identity0();
    int unsigned i;
    // The CSR path writes all ones under a mask without identity 0 (as the engine does), and sets
    // of identities 1, 63 and 64 (bit 0 of row 1 where a file has two rows or more).
    for (int unsigned h = 0; h < NumHarts; h++) begin
      for (int unsigned f = 0; f < FilesPerHart; f++) begin
        i = idx_of(h, f, 0);
        csr_at(i, esk_pkg::BankFuncWrite, 1'b1, '1, '1, 0);
        csr_at(i, esk_pkg::BankFuncRead, 1'b0, '0, '0, 0);
      end
    end
    drain("identity 0: eie");
    i = idx_of(0, 0, 0);
    set_at(0, i, 1, cycle + 2);
    set_at(1, i, 63, cycle + 2);
    drain("identity 0: sets");
    csr_at(i, esk_pkg::BankFuncWrite, 1'b0, '1, '1, 0);
    csr_at(i, esk_pkg::BankFuncRead, 1'b0, '0, '0, 0);
    csr_at(i, esk_pkg::BankFuncClear, 1'b0, 64'd2, '1, 0);
    csr_at(i, esk_pkg::BankFuncRead, 1'b1, '0, '0, 0);
    if (RowsPerFile > 1) begin
      set_at(0, idx_of(0, 0, 1), 0, cycle + 2);
      set_at(1, idx_of(NumHarts - 1, FilesPerHart - 1, 1), 0, cycle + 2);
      csr_at(idx_of(0, 0, 1), esk_pkg::BankFuncSet, 1'b1, 64'd1, '1, cycle + 2);
    end
    drain("identity 0: CSR");
    readback("identity 0: readback");
    // Clear the rows again for the next phases (eip), keep the enables.
    for (int unsigned j = 0; j < NumRows; j++) begin
      csr_at(spread_idx(j), esk_pkg::BankFuncWrite, 1'b0, '0, '1, 0);
    end
    drain("identity 0: clear");
  endtask

  // Each bank idle: one set per port, one CSR operation and one rescan, timed.
  task automatic phase_latency();
    int unsigned i;
    lat_check = 1'b1;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      i = bank_rows[b][$urandom_range(bank_rows[b].size()-1)];
      set_at(0, i, pick_bit(i), cycle + 2);
      drain("latency: port 0");
      set_at(1, i, pick_bit(i), cycle + 2);
      drain("latency: port 1");
      csr_at(i, esk_pkg::BankFuncSet, 1'b1, '1, '1, cycle + 2);
      drain("latency: CSR");
      max_rs_lat = 0;
      rescan_at(i, cycle + 2);
      drain("latency: rescan");
    end
    lat_check = 1'b0;
    if (lat_seen[SrcSet0] != NumBanks || lat_seen[SrcSet1] != NumBanks
        || lat_seen[SrcCsr] != NumBanks) begin
      fail($sformatf(
           "latency: timed operations seen: set0 %0d set1 %0d csr %0d of %0d each",
           lat_seen[SrcSet0],
           lat_seen[SrcSet1],
           lat_seen[SrcCsr],
           NumBanks
           ));
    end
    $display("PERF file_bank idle_latency set0=2 set1=3 csr=3 rescan=%0d (handshake to event)",
             max_rs_lat);
  endtask

  // Enables: most rows all enabled, a quarter with a random pattern.
  task automatic setup_enables();
    for (int unsigned j = 0; j < NumRows; j++) begin
      csr_at(spread_idx(j), esk_pkg::BankFuncWrite, 1'b1, ($urandom_range(3
             ) == 0) ? {$urandom, $urandom} : '1, '1, 0);
    end
    drain("enables");
  endtask

  task automatic phase_b2b();
    int unsigned i;
    int unsigned c;
    // Both ports every cycle to one row, distinct and repeated bits, with CSR operations and
    // rescans of the same row in between.
    i = hot_rows[0];
    c = cycle + 3;
    for (int unsigned n = 0; n < 40; n++) begin
      set_at(0, i, 1 + (n * 7) % 63, c + n);
      set_at(1, i, 1 + (n * 5) % 63, c + n);
      if (n % 6 == 0) csr_at(i, esk_pkg::BankFuncRead, 1'b0, '0, '0, c + n);
      if (n % 6 == 3) csr_at(i, esk_pkg::BankFuncClear, 1'b0, 64'hFF00_FF00_FF00_FF00, '1, c + n);
      if (n % 5 == 2) rescan_at(i, c + n);
    end
    drain("back-to-back: directed");
    mode_idx  = hot_rows[1];
    few_bits  = 0;
    claim_pct = 30;
    knobs(ModeRow, 100, 100, 60, 20);
    run_random("back-to-back: random one row", RandCycles);
    few_bits = 1;
    knobs(ModeRow, 80, 80, 80, 20);
    run_random("back-to-back: random one row, bits 1..3", RandCycles / 2);
  endtask

  // A claim (Clear of one eip bit) against a set of the same identity: the set offered off
  // cycles after the claim (off -3..3), through port 0 or port 1, with the bit pending before
  // (a real claim) or not. The identity ends pending exactly when the set was applied last.
  task automatic phase_claim_race();
    int unsigned i;
    int unsigned k;
    int unsigned c;
    int          off;
    bit          pending;
    bit          final_bit;
    int unsigned nsets;
    int unsigned o;
    for (int unsigned rep = 0; rep < 2; rep++) begin
      for (int unsigned port = 0; port < 2; port++) begin
        for (int offi = 0; offi < 7; offi++) begin
          off     = offi - 3;
          pending = rep == 0;
          i       = hot_rows[$urandom_range(hot_rows.size()-1)];
          k       = pick_bit(i);
          csr_at(i, esk_pkg::BankFuncSet, 1'b1, 64'd1 << k, '1, 0);
          csr_at(i, pending ? esk_pkg::BankFuncSet : esk_pkg::BankFuncClear, 1'b0, 64'd1 << k, '1,
                 0);
          drain("claim race: setup");
          race_on  = 1'b1;
          race_idx = i;
          race_bit = 6'(k);
          race_log = "";
          c        = cycle + 4;
          csr_at(i, esk_pkg::BankFuncClear, 1'b0, 64'd1 << k, '1, c);
          set_at(port, i, k, 32'(int'(c) + off));
          drain("claim race");
          race_on = 1'b0;
          // Exactly one set and one clearing event of the bit (a Clear of a bit that is not
          // pending clears nothing: then only S shows, and the bit stays set).
          nsets   = 0;
          for (int unsigned j = 0; j < race_log.len(); j++) begin
            if (race_log[j] == "S") nsets++;
          end
          if (nsets != 1) begin
            fail($sformatf(
                 "claim race port %0d offset %0d: %0d set events, expected one", port, off, nsets));
          end
          final_bit = race_log[race_log.len()-1] == "S";
          if (m_eip[i][k] != final_bit) begin
            fail($sformatf(
                 "claim race port %0d offset %0d: order %s but model bit %0d",
                 port,
                 off,
                 race_log,
                 m_eip[i][k]
                 ));
          end
          o = (race_log == "CS" || (!pending && race_log == "S")) ? 1 : 0;
          race_orders[port][offi][o]++;
          csr_at(i, esk_pkg::BankFuncRead, 1'b0, '0, '0, 0);
          drain("claim race: read");
        end
      end
    end
    for (int unsigned port = 0; port < 2; port++) begin
      $display("claim race port %0d, offsets -3..3: set first / clear first:", port);
      for (int offi = 0; offi < 7; offi++) begin
        $display("  offset %0d: %0d / %0d", offi - 3, race_orders[port][offi][0],
                 race_orders[port][offi][1]);
      end
      if (race_orders[port][0][0] == 0 || race_orders[port][6][1] == 0) begin
        fail($sformatf(
             "claim race port %0d: a set 3 cycles before the claim must apply first, %s",
             port,
             "3 cycles after it last"
             ));
      end
    end
    // Set and clear of one bit in consecutive cycles, in both orders and through both ports.
    for (int unsigned n = 0; n < 16; n++) begin
      i = hot_rows[n%hot_rows.size()];
      k = pick_bit(i);
      c = cycle + 3;
      if (n % 2 == 0) begin
        set_at(n / 2 % 2, i, k, c);
        csr_at(i, esk_pkg::BankFuncClear, 1'b0, 64'd1 << k, '1, c + 1);
      end else begin
        csr_at(i, esk_pkg::BankFuncClear, 1'b0, 64'd1 << k, '1, c);
        set_at(n / 2 % 2, i, k, c + 1);
        set_at(1 - n / 2 % 2, i, k, c + 2);
      end
      drain("set and clear in consecutive cycles");
    end
    // Random claims and sets on the hot rows, bits 1..3.
    few_bits  = 1;
    claim_pct = 70;
    knobs(ModeHot, 70, 70, 90, 10);
    run_random("claim race: random", RandCycles);
    few_bits = 0;
  endtask

  // All traffic to one bank: the bank sustains one update every two cycles and alternates the
  // ports when both wait.
  task automatic phase_bank_conflict();
    int unsigned w;
    mode_bank = $urandom_range(NumBanks - 1);
    few_bits  = 0;
    knobs(ModeBank, 100, 100, 0, 0);
    rand_on = 1'b1;
    repeat (60) @(posedge clk);
    w            = 800;
    m_evt_set[0] = 0;
    m_evt_set[1] = 0;
    m_evt_bank   = 0;
    measure      = 1'b1;
    repeat (w) @(posedge clk);
    measure = 1'b0;
    drain("one bank: rate");
    $display("PERF file_bank one_bank_update_rate=%0.3f port0=%0d port1=%0d cycles=%0d",
             real'(m_evt_bank) / real'(w), m_evt_set[0], m_evt_set[1], w);
    if (m_evt_bank + 4 < w / 2) begin
      fail($sformatf(
           "one bank: %0d updates in %0d cycles, below one every two cycles", m_evt_bank, w));
    end
    if (m_evt_set[0] + w / 16 < w / 4 || m_evt_set[1] + w / 16 < w / 4) begin
      fail($sformatf(
           "one bank: port 0 %0d and port 1 %0d updates in %0d cycles: %s",
           m_evt_set[0],
           m_evt_set[1],
           w,
           "the ports do not alternate"
           ));
    end
    claim_pct = 30;
    knobs(ModeBank, 90, 90, 50, 20);
    run_random("one bank: random with CSR and rescans", RandCycles);
    knobs(ModeAny, 90, 90, 50, 20);
    run_random("random banks", RandCycles);
  endtask

  // Port 0 with the CSR port saturated: sets spread over the banks are taken in the cycle they
  // are offered. Tensor-array: one per cycle (with port 1 also one per cycle); bring-up (two
  // banks, whose slots one set per cycle would fill): one every other cycle.
  task automatic phase_no_backpressure();
    int unsigned w;
    w           = Short ? 1500 : 3000;
    claim_pct   = 30;
    csr_eie_pct = 25;
    set0_period = Short ? 1 : 2;
    knobs(ModeSpread, 100, Short ? 100 : 0, 100, 0);
    rand_on = 1'b1;
    repeat (40) @(posedge clk);
    m_offers0 = 0;
    m_stalls0 = 0;
    measure   = 1'b1;
    repeat (w) @(posedge clk);
    measure = 1'b0;
    drain("port 0 under CSR traffic");
    $display("PERF file_bank port0_accept_under_csr=%0.4f offers=%0d stalls=%0d cycles=%0d",
             real'(m_offers0 - m_stalls0) / real'(m_offers0), m_offers0, m_stalls0, w);
    if (m_offers0 < w / set0_period - 8) begin
      fail($sformatf("port 0 under CSR traffic: only %0d offers in %0d cycles", m_offers0, w));
    end
    if (m_stalls0 != 0) begin
      fail($sformatf(
           "port 0 under CSR traffic: %0d of %0d offers not taken in their cycle",
           m_stalls0,
           m_offers0
           ));
    end
    set0_period = 1;
  endtask

  // Port 1 alone, saturating one bank (the credits run out), then spread; after a reset the
  // sender holds DirectDepth credits again and may send during the sweep.
  task automatic phase_credits();
    int unsigned z;
    mode_bank = $urandom_range(NumBanks - 1);
    knobs(ModeBank, 0, 100, 0, 0);
    z = m_credit_zero;
    run_random("credits: one bank", 400);
    // With no more tags than credits (bring-up) the sender cannot run out of credits.
    if (NumTags > Credits && m_credit_zero == z) begin
      fail("credits: the sender never ran out of credits on one bank");
    end
    $display("credits: %0d cycles without a credit on one bank", m_credit_zero - z);
    knobs(ModeAny, 0, 100, 0, 0);
    run_random("credits: any bank", 400);
    knobs(ModeAny, 60, 60, 40, 10);
    run_random("credits: mixed", 400);
  endtask

  // CSR operations of a bank that both set ports saturate are served within the guard bound;
  // rescans of that bank within their bound.
  task automatic phase_starvation();
    int unsigned i;
    mode_bank = $urandom_range(NumBanks - 1);
    few_bits  = 0;
    knobs(ModeBank, 100, 100, 0, 0);
    rand_on = 1'b1;
    repeat (40) @(posedge clk);
    max_csr_lat = 0;
    min_csr_lat = '1;
    csr_bound   = CsrGuardBound;
    for (int unsigned n = 0; n < 12; n++) begin
      i = bank_rows[mode_bank][$urandom_range(bank_rows[mode_bank].size()-1)];
      d_csr.push_back(rand_csr(i));
      while (d_csr.size() != 0 || csr_valid || hart_busy[hart_of(i)]) @(posedge clk);
    end
    $display("PERF file_bank csr_latency_saturated_bank_max=%0d min=%0d bound=%0d", max_csr_lat,
             min_csr_lat, CsrGuardBound);
    // Sets go first: under saturating sets each CSR operation waits for the guard.
    if (min_csr_lat < GuardWait) begin
      fail($sformatf(
           "starvation: a CSR operation answered %0d cycles after its handshake %s",
           min_csr_lat,
           "although sets of its bank were waiting"
           ));
    end
    max_rs_lat      = 0;
    rescan_bound_on = 1'b1;
    for (int unsigned n = 0; n < 12; n++) begin
      rescan_at(bank_rows[mode_bank][$urandom_range(bank_rows[mode_bank].size()-1)], 0);
      repeat (RescanBound + 2) @(posedge clk);
    end
    drain("starvation guard");
    rescan_bound_on = 1'b0;
    csr_bound       = CsrBound;
    $display("PERF file_bank rescan_latency_saturated_bank_max=%0d bound=%0d", max_rs_lat,
             RescanBound);
  endtask

  task automatic phase_rescan();
    claim_pct = 40;
    knobs(ModeHot, 60, 60, 40, 60);
    run_random("rescans interleaved: hot rows", RandCycles);
    knobs(ModeAny, 60, 60, 40, 60);
    run_random("rescans interleaved: any row", RandCycles);
  endtask

  // Reset at a random point of random traffic; traffic goes on through the sweep (only port 1
  // may deliver, into the direct FIFO), then the RAMs must read zero apart from what was applied
  // after the sweep. With mid_sweep, a second reset falls inside the first sweep.
  task automatic phase_reset(int unsigned n, bit mid_sweep);
    knobs(ModeHot, 80, 80, 60, 20);
    claim_pct = 30;
    rand_on   = 1'b1;
    repeat ($urandom_range(300, 50)) @(posedge clk);
    do_reset($urandom_range(4, 1));
    @(posedge clk);
    knobs(ModeAny, 50, 100, 50, 20);
    if (mid_sweep) begin
      repeat ($urandom_range(SpecRamRows / 2)) @(posedge clk);
      if (init_done) fail("reset in the sweep: init_done_o high right after reset");
      do_reset(1);
      @(posedge clk);
    end
    wait_init();
    repeat (100) @(posedge clk);
    drain($sformatf("reset under traffic %0d", n));
    readback($sformatf("reset under traffic %0d: readback", n));
  endtask

  initial begin : p_main
    op_t op;
    cycle           = 0;
    seen_reset      = 1'b0;
    in_init         = 1'b0;
    init_count      = 0;
    rs_skid         = 1'b0;
    rs_skid_bank    = 0;
    cnt_skid        = 0;
    rand_on         = 1'b0;
    measure         = 1'b0;
    race_on         = 1'b0;
    race_bit        = '0;
    race_idx        = 0;
    mode            = ModeAny;
    mode_idx        = 0;
    mode_bank       = 0;
    few_bits        = 0;
    set0_period     = 1;
    claim_pct       = 30;
    csr_eie_pct     = 20;
    csr_bound       = CsrBound;
    rescan_bound_on = 1'b0;
    max_csr_lat     = 0;
    min_csr_lat     = '1;
    max_rs_lat      = 0;
    lat_check       = 1'b0;
    m_credit_zero   = 0;
    cnt_done        = 0;
    cnt_rsp         = 0;
    cnt_credit      = 0;
    cnt_ambiguous   = 0;
    cnt_fwd_row     = 0;
    for (int unsigned s = 0; s < 4; s++) begin
      pct[s]      = 0;
      cnt_evt[s]  = 0;
      lat_seen[s] = 0;
    end
    spread_ctr[0] = 0;
    spread_ctr[1] = 0;
    for (int unsigned p = 0; p < 2; p++) begin
      for (int unsigned o = 0; o < 7; o++) begin
        race_orders[p][o][0] = 0;
        race_orders[p][o][1] = 0;
      end
    end
    for (int unsigned i = 0; i < NumRows; i++) bank_rows[bank_of(i)].push_back(i);
    check_bank_mapping();
    for (int unsigned b = 0; b < 2; b++) begin
      for (int unsigned j = 0; j < 2 && j < bank_rows[b].size(); j++) begin
        hot_rows.push_back(bank_rows[b][j]);
      end
    end
    set0_valid = 1'b0;
    set1_valid = 1'b0;
    csr_valid  = 1'b0;
    rs_valid   = 1'b0;
    set0_req   = '0;
    set1_req   = '0;
    csr_req    = '0;
    rs_req     = '0;
    reset_model();
    $display("tb_esk_file_bank: %0d harts, %0d files per hart, %0d rows per file, %0d banks of %0d",
             NumHarts, FilesPerHart, RowsPerFile, NumBanks, BankDepth,
             " rows, %0d tags, %0d credits", NumTags, Credits);
    // Reset: high, low, high. The RAMs start from random contents; the sweep must clear them.
    // The reset falls before the first clock edge, so no edge sees the random state.
    rst_n = 1'b1;
    #(300ps);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    // Requests offered during the sweep wait (port 0, CSR, rescan) or sit in the direct FIFO.
    @(posedge clk);
    d_set0.push_back(make_set(OpSet0, hot_rows[0], 5));
    d_set1.push_back(make_set(OpSet1, hot_rows[1], 6));
    op = make_csr(hot_rows[2], esk_pkg::BankFuncRead, 1'b0, '0, '0);
    d_csr.push_back(op);
    op      = '0;
    op.kind = OpRescan;
    op.idx  = hot_rows[3];
    d_rs.push_back(op);
    wait_init();
    drain("first sweep");
    readback("after reset");
    phase_latency();
    phase_identity0();
    setup_enables();
    phase_b2b();
    phase_claim_race();
    phase_bank_conflict();
    phase_no_backpressure();
    phase_credits();
    phase_starvation();
    phase_rescan();
    run_mixed("random: any row", 2 * RandCycles, ModeAny);
    run_mixed("random: hot rows", 2 * RandCycles, ModeHot);
    phase_reset(1, 1'b0);
    setup_enables();
    phase_reset(2, 1'b1);
    run_mixed("random after resets", RandCycles, ModeAny);
    readback("final readback");
    $display("events: set0 %0d set1 %0d csr %0d rescan %0d; dones %0d, responses %0d, %s %0d",
             cnt_evt[0], cnt_evt[1], cnt_evt[2], cnt_evt[3], cnt_done, cnt_rsp, "credits",
             cnt_credit);
    $display("events of one row in consecutive cycles: %0d; ambiguous set orders: %0d; %s %0d",
             cnt_fwd_row, cnt_ambiguous, "sweeps", init_count);
    $display("max CSR latency %0d (bound %0d), max rescan latency %0d; cycles %0d", max_csr_lat,
             CsrBound, max_rs_lat, cycle);
    $display("rescan reads that waited in the skid register: %0d", cnt_skid);
    if (cnt_fwd_row == 0) fail("coverage: no back-to-back events of one row");
    if (cnt_skid == 0) fail("coverage: no rescan read waited in the skid register");
    if (init_count != 3) fail($sformatf("coverage: %0d sweeps seen, expected 3", init_count));
    $display("PASS");
    $finish;
  end

endmodule

`default_nettype wire
