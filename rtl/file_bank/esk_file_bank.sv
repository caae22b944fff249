`default_nettype none
// esk_file_bank: the interrupt file bank: eip and eie of every interrupt file in NumBanks
// single-port SRAM banks, each with its own read-modify-write pipeline (esk_file_bank_bank).
// Function: after reset a sweep writes zero to every row of every RAM of all banks in
// parallel (esk_pkg::bank_ram_rows cycles); then init_done_o rises and the ports become ready. Each request
// goes to the bank of its row (esk_pkg::row_bank of esk_pkg::row_key). Port 0 comes as one
// port per bank (the MSI ingress's per-bank queues) and pushes into that bank's port-0 queue;
// port 1 is credited and goes through the direct FIFO
// (esk_file_bank_direct) into the bank's port-1 queue. A claim (one per cycle) and a rescan are
// captured in their bank's holding register; CSR row operations come on one port per bank. CSR
// responses of several banks are arbitrated round-robin.
// Latency (idle bank): set at port 0 in t: S1 in t, row event and done in t + 2; port 1: S1 in
// t + 1, event and done in t + 3, credit in t + 1. Claim captured in t: S1 in t + 1, event and
// claim done in t + 3. Rescan offered in t: S1 in t, event in t + 2. CSR accepted in t: S1 in
// t + 1, event and CSR response in t + 3.
// Handshakes: set0[b] valid/ready per bank, ready from registers; rescan valid/ready, ready
// from a register (the rescan skid register is empty); both low until init_done_o. A claim is
// sent only while claim_ready_o of its bank is high (registers), so it is captured in its
// cycle. csr[b] valid/ready per bank. Port 1 is credited: one credit pulse per entry popped
// from the direct FIFO. Dones, row events and CSR responses are valid-only. No path from an input to an
// output: clk_req_o is the previous cycle's need, registered; the top level adds the inputs.
module esk_file_bank #(
    parameter  esk_pkg::esk_cfg_t Cfg            = esk_pkg::EskCfgTensorArray,
    parameter  type               set_req_t      = logic,
    parameter  type               bank_csr_req_t = logic,
    parameter  type               bank_csr_rsp_t = logic,
    parameter  type               claim_req_t    = logic,
    parameter  type               row_evt_t      = logic,
    parameter  type               rescan_req_t   = logic,
    // Derived, do not override.
    localparam int unsigned       NumTags        = esk_pkg::set_tags(Cfg),
    localparam int unsigned       NumBanks       = Cfg.NumBanks,
    localparam int unsigned       NumHarts       = Cfg.NumHarts
) (
    input  logic                                clk_i,
    // Also read by the assertions' disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Set port 0 (aperture ingress), one port per bank (the request names a row of that bank)
    input  set_req_t                            set0_req_i     [    NumBanks],
    input  logic          [       NumBanks-1:0] set0_valid_i,
    output logic          [       NumBanks-1:0] set0_ready_o,
    output logic          [        NumTags-1:0] set0_done_o,
    // Set port 1 (direct channel): credited, no ready
    input  set_req_t                            set1_req_i,
    input  logic                                set1_valid_i,
    output logic                                set1_credit_o,
    output logic          [        NumTags-1:0] set1_done_o,
    // Claim port: one claim per cycle, sent only while its bank's claim_ready_o is high
    input  claim_req_t                          claim_req_i,
    input  logic                                claim_valid_i,
    output logic          [       NumBanks-1:0] claim_ready_o,
    output logic          [       NumHarts-1:0] claim_done_o,
    // CSR row ports, one per bank (the request names a row of that bank)
    input  bank_csr_req_t                       csr_req_i      [    NumBanks],
    input  logic          [       NumBanks-1:0] csr_valid_i,
    output logic          [       NumBanks-1:0] csr_ready_o,
    output bank_csr_rsp_t                       csr_rsp_o,
    output logic                                csr_rsp_valid_o,
    // Rescan port
    input  rescan_req_t                         rescan_req_i,
    input  logic                                rescan_valid_i,
    output logic                                rescan_ready_o,
    // Per bank: the bank's rescan holding register is free (registers), so the sender offers a
    // read only to a bank that takes it
    output logic          [       NumBanks-1:0] rescan_free_o,
    // Row events, one per bank
    output row_evt_t                            row_evt_o      [Cfg.NumBanks],
    output logic                                row_evt_valid_o[Cfg.NumBanks],
    // CSR channel: per cluster, no access in flight (registered there); a claim is sent only
    // while its cluster's bit is low
    input  logic          [Cfg.NumClusters-1:0] cluster_idle_i,
    // Status
    output logic                                init_done_o,
    output logic                                idle_o,
    // Clock request for the unit's clock gate for the work it holds: a register (the top level
    // adds the input valids of the cycle)
    output logic                                clk_req_o
);

  localparam int unsigned BankW = $clog2(NumBanks);
  // The sweep clears every row of the banks' RAMs (esk_file_bank_ram).
  localparam int unsigned RamRows = esk_pkg::bank_ram_rows(Cfg);
  localparam int unsigned RamAddrW = $clog2(RamRows);
  localparam int unsigned HartW = esk_pkg::hart_w(Cfg);
  localparam int unsigned FileW = esk_pkg::file_w(Cfg);
  localparam int unsigned RowW = esk_pkg::row_w(Cfg);
  localparam int unsigned IdW = esk_pkg::id_w(Cfg);
  localparam int unsigned TagW = esk_pkg::set_tag_w(Cfg);
  localparam int unsigned KeyW = esk_pkg::row_key_w(Cfg);
  localparam int unsigned RowPadW = esk_pkg::row_pad_w(Cfg);
  localparam int unsigned BitW = $clog2(esk_pkg::RowBits);

  // Bank of a row: the XOR of all BankW-bit fields of the row key (esk_pkg::row_bank).
  function automatic logic [BankW-1:0] bank_of(logic [HartW-1:0] hart, logic [FileW-1:0] file,
                                               logic [RowW-1:0] row);
    int unsigned key;
    // A file of one row has no row field in the key (its row is always 0).
    key = esk_pkg::row_key(Cfg, 32'(hart), 32'(file), (RowPadW == 0) ? 32'd0 : 32'(row));
    return BankW'(esk_pkg::row_bank(Cfg, key & ((32'd1 << KeyW) - 32'd1)));
  endfunction

  // Row of a set request: its identity without the bit field.
  function automatic logic [RowW-1:0] set_row(logic [IdW-1:0] id);
    return RowW'(32'(id) >> BitW);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Post-reset clear sweep
  // ---------------------------------------------------------------------------------------------
  logic                init_active_d;
  logic                init_active_q;
  logic [RamAddrW-1:0] init_addr_d;
  logic [RamAddrW-1:0] init_addr_q;

  always_comb begin : p_init_next
    init_active_d = init_active_q;
    init_addr_d   = init_addr_q;
    if (init_active_q) begin
      if (init_addr_q == RamAddrW'(RamRows - 1)) begin
        init_active_d = 1'b0;
      end else begin
        init_addr_d = init_addr_q + RamAddrW'(1);
      end
    end
  end

  assign init_done_o = ~init_active_q;

  // ---------------------------------------------------------------------------------------------
  // Request routing
  // ---------------------------------------------------------------------------------------------
  logic     [   BankW-1:0] head_bank;
  logic     [   BankW-1:0] claim_bank;
  logic     [   BankW-1:0] rescan_bank;
  logic                    head_valid;
  logic                    head_ready;
  set_req_t                head_req;
  logic                    direct_empty;

  logic     [NumBanks-1:0] bank_set0_ready;
  logic     [NumBanks-1:0] bank_set1_ready;
  logic     [NumBanks-1:0] bank_claim_ready;
  logic     [NumBanks-1:0] bank_rescan_ready;
  logic     [NumBanks-1:0] bank_set0_valid;
  logic     [NumBanks-1:0] bank_set1_valid;
  logic     [NumBanks-1:0] bank_claim_valid;
  logic     [NumBanks-1:0] bank_csr_valid;
  logic     [NumBanks-1:0] bank_rescan_valid;

  assign head_bank   = bank_of(head_req.hart, head_req.file, set_row(head_req.id));
  assign claim_bank  = bank_of(claim_req_i.hart, claim_req_i.file, set_row(claim_req_i.id));
  assign rescan_bank = bank_of(rescan_req_i.hart, rescan_req_i.file, rescan_req_i.row);

  // Rescan port. rescan_ready_o is a register, so that no path runs from the request to the
  // ready: the port takes a read whenever its skid register is empty. The read goes to its bank
  // in the same cycle; a bank whose holding register is busy does not take it, and the read
  // then waits in the skid register, which offers it to the bank until taken and holds the
  // port's ready low meanwhile. The top-identity engine offers a read only to a bank whose
  // rescan_free_o bit was high when it loaded the read, so with that sender every read is taken
  // in its cycle and the skid register stays empty.
  rescan_req_t             rescan_skid_d;
  rescan_req_t             rescan_skid_q;
  logic                    rescan_skid_valid_d;
  logic                    rescan_skid_valid_q;
  logic        [BankW-1:0] rescan_skid_bank_d;
  logic        [BankW-1:0] rescan_skid_bank_q;
  rescan_req_t             rescan_offer_req;
  logic        [BankW-1:0] rescan_offer_bank;
  logic                    rescan_offer_valid;
  logic                    rescan_offer_taken;

  assign rescan_offer_valid = init_done_o & (rescan_skid_valid_q | rescan_valid_i);
  assign rescan_offer_req   = rescan_skid_valid_q ? rescan_skid_q : rescan_req_i;
  assign rescan_offer_bank  = rescan_skid_valid_q ? rescan_skid_bank_q : rescan_bank;
  assign rescan_offer_taken = rescan_offer_valid & bank_rescan_ready[rescan_offer_bank];

  always_comb begin : p_rescan_skid_next
    rescan_skid_valid_d = rescan_skid_valid_q;
    rescan_skid_d       = rescan_skid_q;
    rescan_skid_bank_d  = rescan_skid_bank_q;
    if (rescan_skid_valid_q) begin
      rescan_skid_valid_d = ~rescan_offer_taken;
    end else if (rescan_offer_valid && !rescan_offer_taken) begin
      rescan_skid_valid_d = 1'b1;
      rescan_skid_d       = rescan_req_i;
      rescan_skid_bank_d  = rescan_bank;
    end
  end

  esk_file_bank_direct #(
      .Cfg      (Cfg),
      .set_req_t(set_req_t)
  ) i_direct (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .set1_valid_i(set1_valid_i),
      .set1_req_i  (set1_req_i),
      .credit_o    (set1_credit_o),
      .head_valid_o(head_valid),
      .head_req_o  (head_req),
      .head_ready_i(head_ready),
      .empty_o     (direct_empty)
  );

  // Ready is the target bank's queue or holding register state: a multiplexer of registers.
  assign set0_ready_o   = {NumBanks{init_done_o}} & bank_set0_ready;
  assign head_ready     = init_done_o & bank_set1_ready[head_bank];
  assign rescan_ready_o = init_done_o & ~rescan_skid_valid_q;
  assign rescan_free_o  = {NumBanks{init_done_o}} & bank_rescan_ready;
  // Per bank, from registers: the sender picks the claims it may send with these.
  assign claim_ready_o  = {NumBanks{init_done_o}} & bank_claim_ready;

  // A push is offered to the target bank only; the bank's ready completes the handshake.
  always_comb begin : p_bank_valid
    for (int unsigned b = 0; b < NumBanks; b++) begin
      bank_set0_valid[b]   = init_done_o & set0_valid_i[b];
      bank_set1_valid[b]   = init_done_o & head_valid & (head_bank == BankW'(b));
      bank_claim_valid[b]  = init_done_o & claim_valid_i & (claim_bank == BankW'(b));
      bank_csr_valid[b]    = init_done_o & csr_valid_i[b];
      bank_rescan_valid[b] = rescan_offer_valid & (rescan_offer_bank == BankW'(b));
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------------------------
  logic          [NumBanks-1:0]            bank_rsp_valid;
  logic          [NumBanks-1:0]            bank_rsp_gnt;
  bank_csr_rsp_t                           bank_rsp             [NumBanks];
  logic          [NumBanks-1:0]            bank_done_valid;
  logic          [NumBanks-1:0]            bank_done_port;
  logic          [NumBanks-1:0][ TagW-1:0] bank_done_tag;
  logic          [NumBanks-1:0]            bank_idle;
  logic          [NumBanks-1:0]            bank_claim_done;
  logic          [NumBanks-1:0][HartW-1:0] bank_claim_done_hart;
  logic          [NumBanks-1:0]            bank_csr_ready;

  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank
    esk_file_bank_bank #(
        .Cfg           (Cfg),
        .set_req_t     (set_req_t),
        .bank_csr_req_t(bank_csr_req_t),
        .bank_csr_rsp_t(bank_csr_rsp_t),
        .claim_req_t   (claim_req_t),
        .row_evt_t     (row_evt_t),
        .rescan_req_t  (rescan_req_t)
    ) i_bank (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .init_i           (init_active_q),
        .init_addr_i      (init_addr_q),
        .set0_valid_i     (bank_set0_valid[b]),
        .set0_ready_o     (bank_set0_ready[b]),
        .set0_req_i       (set0_req_i[b]),
        .set1_valid_i     (bank_set1_valid[b]),
        .set1_ready_o     (bank_set1_ready[b]),
        .set1_req_i       (head_req),
        .claim_valid_i    (bank_claim_valid[b]),
        .claim_ready_o    (bank_claim_ready[b]),
        .claim_req_i      (claim_req_i),
        .csr_valid_i      (bank_csr_valid[b]),
        .csr_ready_o      (bank_csr_ready[b]),
        .csr_req_i        (csr_req_i[b]),
        .csr_rsp_valid_o  (bank_rsp_valid[b]),
        .csr_rsp_o        (bank_rsp[b]),
        .csr_rsp_gnt_i    (bank_rsp_gnt[b]),
        .rescan_valid_i   (bank_rescan_valid[b]),
        .rescan_ready_o   (bank_rescan_ready[b]),
        .rescan_req_i     (rescan_offer_req),
        .row_evt_o        (row_evt_o[b]),
        .row_evt_valid_o  (row_evt_valid_o[b]),
        .done_valid_o     (bank_done_valid[b]),
        .done_port_o      (bank_done_port[b]),
        .done_tag_o       (bank_done_tag[b]),
        .claim_done_o     (bank_claim_done[b]),
        .claim_done_hart_o(bank_claim_done_hart[b]),
        .idle_o           (bank_idle[b])
    );
  end

  assign csr_ready_o = {NumBanks{init_done_o}} & bank_csr_ready;

  // ---------------------------------------------------------------------------------------------
  // Completion masks, CSR responses, status
  // ---------------------------------------------------------------------------------------------
  // Tags are unique per port among requests in flight, so each bit has at most one source.
  always_comb begin : p_done_masks
    set0_done_o = '0;
    set1_done_o = '0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      for (int unsigned t = 0; t < NumTags; t++) begin
        if (bank_done_valid[b] && (bank_done_tag[b] == TagW'(t))) begin
          set0_done_o[t] = set0_done_o[t] | ~bank_done_port[b];
          set1_done_o[t] = set1_done_o[t] | bank_done_port[b];
        end
      end
    end
  end

  // A hart has at most one claim in flight, so each bit has at most one source.
  always_comb begin : p_claim_done_mask
    claim_done_o = '0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      for (int unsigned h = 0; h < NumHarts; h++) begin
        if (bank_claim_done[b] && (bank_claim_done_hart[b] == HartW'(h))) begin
          claim_done_o[h] = 1'b1;
        end
      end
    end
  end

  logic [BankW-1:0] rsp_idx;
  logic             rsp_any;

  // At most one response per cycle; a bank that loses keeps its response in its buffer.
  esk_rr_arb #(
      .N(NumBanks)
  ) i_rsp_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (bank_rsp_valid),
      .ack_i      (rsp_any),
      .gnt_o      (bank_rsp_gnt),
      .gnt_idx_o  (rsp_idx),
      .gnt_valid_o(rsp_any)
  );

  assign csr_rsp_valid_o = rsp_any;
  assign csr_rsp_o       = bank_rsp[rsp_idx];

  // Registers only: a request accepted in this cycle shows in idle_o from the next cycle.
  assign idle_o          = init_done_o & direct_empty & ~rescan_skid_valid_q & (&bank_idle);

  // Clock request. The unit needs its clock in a cycle with an input valid and in every cycle in
  // which anything is queued, held or in flight (the sweep, the direct FIFO, the rescan skid
  // register, a bank). clk_req_o is the second part, registered: busy_d is the full need (every
  // input valid, idle_o low), with a whole cycle to settle. Work present in cycle t was present
  // in t - 1 or arrived in t - 1, so busy_q covers it; the clock runs one cycle longer than the
  // work. The first part, the input valids of the cycle, does not pass through the unit (no
  // path from an input to an output): the top level ORs the senders' valid registers (set ports
  // 0 and 1, the CSR ports, the rescan port) and, for claims, the CSR channel's cluster busy
  // levels into the gate's enable, so a request to a gated bank opens the gate in its own cycle.
  // claim_valid_i itself comes from the claim port's round-robin arbitration, too deep for the
  // gate; a claim leaves an engine that has been busy for at least one cycle, so its cluster's
  // idle bit, registered from the engine's state, is low in every cycle with a claim
  // (a_claim_cluster_busy here; the top level checks the gate on the ungated clock).
  logic any_valid;
  logic busy_d;
  logic busy_q;

  assign any_valid = (|set0_valid_i) | set1_valid_i | claim_valid_i | (|csr_valid_i) |
      rescan_valid_i;
  assign busy_d = any_valid | ~idle_o;
  assign clk_req_o = busy_q;

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ctrl_regs
    if (!rst_ni) begin
      init_active_q       <= 1'b1;
      init_addr_q         <= '0;
      busy_q              <= 1'b1;
      rescan_skid_valid_q <= 1'b0;
    end else begin
      init_active_q       <= init_active_d;
      init_addr_q         <= init_addr_d;
      busy_q              <= busy_d;
      rescan_skid_valid_q <= rescan_skid_valid_d;
    end
  end

  // Datapath registers: no reset; loaded with the read that waits.
  always_ff @(posedge clk_i) begin : p_data_regs
    rescan_skid_q      <= rescan_skid_d;
    rescan_skid_bank_q <= rescan_skid_bank_d;
  end

  localparam string CfgError = esk_pkg::cfg_error(Cfg);

  initial begin : p_param_check
    if (CfgError != "") begin
      $fatal(1, "esk_file_bank %m: illegal configuration: %s", CfgError);
    end
    if ($bits(set0_req_i[0].id) != IdW || $bits(set0_req_i[0].tag) != TagW) begin
      $fatal(1, "esk_file_bank %m: set_req_t does not match the configuration");
    end
    if ($bits(claim_req_i.id) != IdW || $bits(claim_req_i.hart) != HartW) begin
      $fatal(1, "esk_file_bank %m: claim_req_t does not match the configuration");
    end
    if ($bits(csr_req_i[0].row) != RowW || $bits(rescan_req_i.row) != RowW) begin
      $fatal(1, "esk_file_bank %m: bank_csr_req_t or rescan_req_t does not match the config");
    end
  end

`ifndef SYNTHESIS
  // Checker state per port and tag: the request is in flight, and for how many cycles after
  // the sweep (direct-channel requests sent during the sweep wait for it).
  localparam int unsigned AgeW = 10;
  // A set completes within this many cycles while rescan reads leave its bank free slots.
  localparam int unsigned SetDoneBound = 256;
  logic [1:0][NumTags-1:0]           tag_busy_q;
  logic [1:0][NumTags-1:0][AgeW-1:0] tag_age_q;
  logic [1:0][NumTags-1:0]           tag_accept;
  logic [1:0][NumTags-1:0]           tag_done;

  always_comb begin : p_tag_events
    tag_accept = '0;
    tag_done   = {set1_done_o, set0_done_o};
    for (int unsigned b = 0; b < NumBanks; b++) begin
      if (set0_valid_i[b] && set0_ready_o[b]) begin
        tag_accept[0][set0_req_i[b].tag] = 1'b1;
      end
    end
    if (set1_valid_i) begin
      tag_accept[1][set1_req_i.tag] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_tag_check
    if (!rst_ni) begin
      tag_busy_q <= '0;
      tag_age_q  <= '0;
    end else begin
      for (int unsigned p = 0; p < 2; p++) begin
        for (int unsigned t = 0; t < NumTags; t++) begin
          if (tag_accept[p][t]) begin
            tag_busy_q[p][t] <= 1'b1;
            tag_age_q[p][t]  <= '0;
          end else if (tag_done[p][t]) begin
            tag_busy_q[p][t] <= 1'b0;
          end else if (tag_busy_q[p][t] && init_done_o && tag_age_q[p][t] != '1) begin
            tag_age_q[p][t] <= tag_age_q[p][t] + AgeW'(1);
          end
        end
      end
    end
  end

  // Checker state: how many banks finish a set of each port in this cycle.
  logic [1:0][NumTags-1:0][BankW:0] done_sources;
  always_comb begin : p_done_sources
    done_sources = '0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      if (bank_done_valid[b]) begin
        done_sources[bank_done_port[b]][bank_done_tag[b]] =
            done_sources[bank_done_port[b]][bank_done_tag[b]] + (BankW + 1)'(1);
      end
    end
  end

  // Checker state: the largest number of banks that finish a claim of one hart in this cycle.
  int unsigned claim_done_sources;
  always_comb begin : p_claim_done_sources
    claim_done_sources = 0;
    for (int unsigned h = 0; h < NumHarts; h++) begin
      int unsigned n;
      n = 0;
      for (int unsigned b = 0; b < NumBanks; b++) begin
        if (bank_claim_done[b] && bank_claim_done_hart[b] == HartW'(h)) n++;
      end
      if (n > claim_done_sources) claim_done_sources = n;
    end
  end

  default clocking cb_assert @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Handshakes: valid waits for ready with a stable payload (the senders' rule).
  // A claim is sent only to a bank that is ready for it: it is always captured.
  a_claim_to_ready_bank :
  assert property (claim_valid_i |-> claim_ready_o[claim_bank]);
  a_rescan_stable :
  assert property (rescan_valid_i && !rescan_ready_o |=> rescan_valid_i && $stable(rescan_req_i));
  // Requests in range: identities 1..NumIds, rows of a file, tags of the tag space.
  a_set1_id_nonzero :
  assert property (set1_valid_i |-> set1_req_i.id != '0);
  if (Cfg.NumIds + 1 < (1 << IdW)) begin : gen_id_range
    a_set1_id_range :
    assert property (set1_valid_i |-> 32'(set1_req_i.id) <= Cfg.NumIds);
  end
  if (NumTags < (1 << TagW)) begin : gen_tag_range
    a_set1_tag_range :
    assert property (set1_valid_i |-> 32'(set1_req_i.tag) < NumTags);
  end
  for (genvar b = 0; b < NumBanks; b++) begin : gen_set0_check
    set_req_t set0_req_prev_q;
    always_ff @(posedge clk_i) begin : p_set0_prev_reg
      set0_req_prev_q <= set0_req_i[b];
    end
    a_set0_stable :
    assert property (set0_valid_i[b] && !set0_ready_o[b] |=> set0_valid_i[b]
                     && set0_req_i[b] == set0_req_prev_q);
    a_set0_id_nonzero :
    assert property (set0_valid_i[b] |-> set0_req_i[b].id != '0);
    if (Cfg.NumIds + 1 < (1 << IdW)) begin : gen_id_range
      a_set0_id_range :
      assert property (set0_valid_i[b] |-> 32'(set0_req_i[b].id) <= Cfg.NumIds);
    end
    if (NumTags < (1 << TagW)) begin : gen_tag_range
      a_set0_tag_range :
      assert property (set0_valid_i[b] |-> 32'(set0_req_i[b].tag) < NumTags);
    end
    // Each bank's port 0 carries rows of that bank only.
    a_set0_in_bank :
    assert property (set0_valid_i[b] |-> bank_of(
        set0_req_i[b].hart, set0_req_i[b].file, set_row(set0_req_i[b].id)
    ) == BankW'(b));
  end
  for (genvar b = 0; b < NumBanks; b++) begin : gen_csr_check
    // The previous payload as an explicit register: Verilator 5.052 evaluates $stable wrongly
    // inside generate loops after the first iteration.
    bank_csr_req_t csr_req_prev_q;
    always_ff @(posedge clk_i) begin : p_csr_prev_reg
      csr_req_prev_q <= csr_req_i[b];
    end
    a_csr_stable :
    assert property (csr_valid_i[b] && !csr_ready_o[b] |=> csr_valid_i[b]
                     && csr_req_i[b] == csr_req_prev_q);
    a_csr_row_range :
    assert property (csr_valid_i[b] |-> 32'(csr_req_i[b].row) < esk_pkg::rows_per_file(Cfg));
    // Each bank's CSR port carries rows of that bank only.
    a_csr_in_bank :
    assert property (csr_valid_i[b] |-> bank_of(
        csr_req_i[b].hart, csr_req_i[b].file, csr_req_i[b].row
    ) == BankW'(b));
  end
  // A hart has one claim in flight: at most one bank finishes a claim of a hart in a cycle.
  a_claim_done_one_source :
  assert property (claim_done_sources <= 1);
  a_rescan_row_range :
  assert property (rescan_valid_i |-> 32'(rescan_req_i.row) < esk_pkg::rows_per_file(Cfg));
  // Ports closed during the sweep.
  a_closed_in_sweep :
  assert property (!init_done_o |-> set0_ready_o == '0 && csr_ready_o == '0 && claim_ready_o == '0
                   && !rescan_ready_o && rescan_free_o == '0 && !head_ready
                   && !set1_credit_o);
  // The clock request covers every valid-only output.
  a_clk_req_covers :
  assert property (!clk_req_o |-> !csr_rsp_valid_o && set0_done_o == '0 && set1_done_o == '0
                   && claim_done_o == '0 && !set1_credit_o);
  // The registered clock request covers every cycle that is not idle (the input valids of the
  // cycle are the top level's part of the request).
  a_clk_req_busy :
  assert property (!idle_o |-> clk_req_o);
  // The environment rule behind the claim term: a claim only while its cluster is busy.
  a_claim_cluster_busy :
  assert property (claim_valid_i |-> !(&cluster_idle_i));
  // A read that waits in the rescan skid register is offered to its bank until taken.
  a_rescan_skid_stable :
  assert property (rescan_skid_valid_q && !rescan_offer_taken |=> rescan_skid_valid_q && $stable(
      rescan_skid_q
  ) && $stable(
      rescan_skid_bank_q
  ));
  a_init_done_stays :
  assert property (init_done_o |=> init_done_o);
  // One-hot routing of the shared ports (port 0 is one port per bank: several may be valid).
  a_route_onehot :
  assert property ($onehot0(
      bank_set1_valid
  ) && $onehot0(
      bank_claim_valid
  ) && $onehot0(
      bank_rescan_valid
  ));
  a_rsp_gnt_onehot :
  assert property ($onehot0(bank_rsp_gnt) && ((bank_rsp_gnt & ~bank_rsp_valid) == '0));
  // Tags: not reused before done (the senders' rule), done only for a tag in flight, within
  // the bound, and from one bank at a time.
  for (genvar p = 0; p < 2; p++) begin : gen_tag_check
    for (genvar t = 0; t < NumTags; t++) begin : gen_tag
      a_tag_not_reused :
      assert property (tag_accept[p][t] |-> !tag_busy_q[p][t] || tag_done[p][t]);
      a_done_in_flight :
      assert property (tag_done[p][t] |-> tag_busy_q[p][t]);
      a_done_bounded :
      assert property (32'(tag_age_q[p][t]) < SetDoneBound);
      a_done_one_source :
      assert property (32'(done_sources[p][t]) <= 1);
    end
  end
  a_known_after_reset :
  assert property (!$isunknown(
      {
        set0_ready_o,
        set0_done_o,
        set1_credit_o,
        set1_done_o,
        csr_ready_o,
        csr_rsp_valid_o,
        claim_ready_o,
        claim_done_o,
        rescan_ready_o,
        rescan_free_o,
        init_done_o,
        idle_o,
        clk_req_o
      }
  ));
  a_known_rsp :
  assert property (csr_rsp_valid_o |-> !$isunknown(csr_rsp_o));
`endif

endmodule
`default_nettype wire
