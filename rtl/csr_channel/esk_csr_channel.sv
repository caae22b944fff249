`default_nettype none
// esk_csr_channel: the hart CSR channel (architecture specification, section "Hart CSR channel
// and claims").
// Function: per hart an esk_cdc_req_rsp crossing (hart clock to the free-running fabric clock),
// an esk_csr_engine on the cluster's gated fabric clock (its accept stage on the free-running
// one) and the answer-taken toggles; one round-robin CSR row port per bank (esk_csr_arb_port);
// the claim port (esk_csr_claim_port); the interrupt-register port; per cluster the quiesce
// sequence (esk_csr_quiesce) and the crossing resets: the fabric halves reset on fabric clock
// edges (esk_rst_req_sync), the hart halves at once and until the fabric halves are through.
// Lines pass esk_sync in the hart clock; sgeip is registered here on clk_i.
// Latency: claim response, idle: request toggle 2 to 3 fabric cycles, engine 3, claim capture
// 1, response toggle 2 to 3 hart cycles: 7 to 8 hart cycles at 2.0 ns / 2.22 ns; notice 1 cycle
// after the capture. Lines 2 to 3 hart cycles (sgeip one fabric cycle more).
// Handshakes: hart ports valid/ready, one access outstanding, an answer held until taken; bank
// ports valid/ready; a claim only to a bank with claim_ready_i high; ireg valid only, response
// one cycle later. cluster_quiesce_ack_o[c] rises with the cluster's crossings drained, its ports
// closed (between answers), the claims not taken rolled back and the crossings held in reset, and
// falls after the request has fallen and both halves have left reset. cluster_clk_req_o,
// cluster_idle_o (fabric clock) and hart_req_active_o (hart clock) are flops.
module esk_csr_channel #(
    parameter  esk_pkg::esk_cfg_t Cfg            = esk_pkg::EskCfgTensorArray,
    parameter  type               csr_req_t      = esk_pkg::csr_req_t,
    parameter  type               csr_rsp_t      = esk_pkg::csr_rsp_t,
    parameter  type               bank_csr_req_t = logic,
    parameter  type               bank_csr_rsp_t = logic,
    parameter  type               claim_req_t    = logic,
    parameter  type               ireg_req_t     = logic,
    parameter  type               ireg_rsp_t     = logic,
    // Derived, do not override.
    localparam int unsigned       NumHarts       = Cfg.NumHarts,
    localparam int unsigned       NumClusters    = Cfg.NumClusters,
    localparam int unsigned       NumBanks       = Cfg.NumBanks,
    localparam int unsigned       NumGuests      = Cfg.NumGuests,
    localparam int unsigned       FilesPerHart   = esk_pkg::files_per_hart(Cfg),
    localparam int unsigned       HartW          = esk_pkg::hart_w(Cfg),
    localparam int unsigned       FileW          = esk_pkg::file_w(Cfg),
    localparam int unsigned       IdW            = esk_pkg::id_w(Cfg)
) (
    // Fabric clock (free running) and reset (released in the fabric clock)
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // Gated fabric clock of each cluster's engines, and its request
    input  logic          [ NumClusters-1:0]          clk_cluster_i,
    output logic          [ NumClusters-1:0]          cluster_clk_req_o,
    // The fabric reset input before its synchronizer, asynchronous: asserts the crossings' reset
    input  logic                                      rst_fabric_ni,
    // Hart clock and asynchronous reset of each cluster
    input  logic          [ NumClusters-1:0]          clk_hart_i,
    input  logic          [ NumClusters-1:0]          rst_hart_ni,
    // Hart CSR ports, each in its cluster's hart clock
    input  csr_req_t                                  hart_req_i           [NumHarts],
    input  logic          [    NumHarts-1:0]          hart_req_valid_i,
    output logic          [    NumHarts-1:0]          hart_req_ready_o,
    output csr_rsp_t                                  hart_rsp_o           [NumHarts],
    output logic          [    NumHarts-1:0]          hart_rsp_valid_o,
    input  logic          [    NumHarts-1:0]          hart_rsp_ready_i,
    // Interrupt lines, each in its cluster's hart clock; hart_geip_o bit g-1 is guest g
    output logic          [    NumHarts-1:0]          hart_meip_o,
    output logic          [    NumHarts-1:0]          hart_seip_o,
    output logic          [   NumGuests-1:0]          hart_geip_o          [NumHarts],
    output logic          [    NumHarts-1:0]          hart_sgeip_o,
    // CSR row ports to the file bank, one per bank
    output bank_csr_req_t                             bank_req_o           [NumBanks],
    output logic          [    NumBanks-1:0]          bank_valid_o,
    input  logic          [    NumBanks-1:0]          bank_ready_i,
    input  bank_csr_rsp_t                             bank_rsp_i,
    input  logic                                      bank_rsp_valid_i,
    // Claim port to the file bank: sent only to a bank whose claim_ready_i is high
    output claim_req_t                                claim_req_o,
    output logic                                      claim_req_valid_o,
    input  logic          [    NumBanks-1:0]          claim_ready_i,
    input  logic          [    NumHarts-1:0]          claim_done_i,
    // Interrupt-register port to the top-identity engine
    output ireg_req_t                                 ireg_req_o,
    output logic                                      ireg_valid_o,
    input  ireg_rsp_t                                 ireg_rsp_i,
    input  logic                                      ireg_rsp_valid_i,
    // Claim notice to the top-identity engine
    output logic                                      claim_valid_o,
    output logic          [       HartW-1:0]          claim_hart_o,
    output logic          [       FileW-1:0]          claim_file_o,
    // Top identities, busy and lines from the top-identity engine (registered there); geip_i
    // bit g-1 is guest g
    input  logic          [FilesPerHart-1:0][IdW-1:0] top_id_i             [NumHarts],
    input  logic          [FilesPerHart-1:0]          top_busy_i           [NumHarts],
    input  logic          [    NumHarts-1:0]          meip_i,
    input  logic          [    NumHarts-1:0]          seip_i,
    input  logic          [   NumGuests-1:0]          geip_i               [NumHarts],
    // |(hgeip & hgeie) per hart, fabric clock, registered (the wake rule)
    output logic          [    NumHarts-1:0]          fab_sgeip_o,
    // Power controller: no access of the cluster's harts in flight, nothing owed, the quiesce at
    // rest (a flop); cluster quiesce; per hart its request valid while its port is open (a flop
    // in the hart clock of its cluster, for the power controller's synchronizers)
    output logic          [ NumClusters-1:0]          cluster_idle_o,
    input  logic          [ NumClusters-1:0]          cluster_quiesce_req_i,
    output logic          [ NumClusters-1:0]          cluster_quiesce_ack_o,
    output logic          [    NumHarts-1:0]          hart_req_active_o
);

  localparam int unsigned HartsPerCluster = Cfg.HartsPerCluster;
  localparam int unsigned SyncStages = 2;
  // The cluster quiesce (esk_csr_quiesce): fabric cycles the stop waits for the hart ports to
  // close (a stopped hart clock never closes them), and fabric cycles from their closing to the
  // crossing reset (the last take is confirmed meanwhile).
  localparam int unsigned QuiesceStopTimeout = 128;
  localparam int unsigned QuiesceSettleCycles = 4;
  localparam int unsigned LineW = NumGuests + 3;  // {sgeip, geip, seip, meip}
  localparam int unsigned HgeW = (NumGuests < Cfg.HartXlen) ? NumGuests : Cfg.HartXlen - 1;
  localparam int unsigned BankW = $clog2(NumBanks);
  localparam int unsigned RowW = esk_pkg::row_w(Cfg);
  localparam int unsigned RowPadW = esk_pkg::row_pad_w(Cfg);
  localparam int unsigned KeyW = esk_pkg::row_key_w(Cfg);
  localparam int unsigned RowIdW = 6;  // identity bits within a row
  // esk_bank_csr_req_t: hart, file, row, eie, func, XLEN-bit data, two half enables.
  localparam int unsigned BankReqW = HartW + FileW + RowW + 1 + 2 + Cfg.HartXlen + 2;

  // Bank of a row of hart h's file f (the file bank's mapping, esk_pkg::row_bank).
  function automatic logic [BankW-1:0] bank_of(int unsigned hart, logic [FileW-1:0] file,
                                               logic [RowW-1:0] row);
    int unsigned key;
    key = esk_pkg::row_key(Cfg, hart, 32'(file), (RowPadW == 0) ? 32'd0 : 32'(row));
    return BankW'(esk_pkg::row_bank(Cfg, key & ((32'd1 << KeyW) - 32'd1)));
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Per cluster: resets of the crossings, hart-port enable
  // ---------------------------------------------------------------------------------------------
  // Reset domains (unit page, section "Clocks, resets, quiesce and rollback"). The cluster's
  // reset request (rst_fabric_ni && rst_hart_ni[c], two asynchronous inputs) is caught in the
  // fabric clock and reaches the fabric halves as a reset asserted and released on fabric clock
  // edges (esk_rst_req_sync), together with the quiesce's reset (from a fabric flop), so that
  // everything the engines read from the crossings changes only at fabric clock edges. The hart
  // halves are reset at once by the caught request and stay in reset until the fabric halves
  // have been reset and released (both halves are reset together, as the crossing's reset rule
  // requires, and no hart half leaves reset while its fabric half still holds a response toggle
  // from before the reset).
  logic [NumClusters-1:0] rst_req_n;  // asynchronous: both reset inputs
  logic [NumClusters-1:0] rst_caught_n;  // the request caught in clk_i (for the hart halves)
  logic [NumClusters-1:0] rst_xing_req_n;  // fabric clock: the request as a synchronous reset
  logic [NumClusters-1:0] quiesce_rst;
  logic [NumClusters-1:0] quiesce_rst_n;
  logic [NumClusters-1:0] rst_xing_qs_n;
  logic [NumClusters-1:0] rst_hart_req_n;  // the hart halves' reset request from the fabric side
  logic [NumClusters-1:0] rst_hart_in_n;  // hart clock: the reset inputs
  logic [NumClusters-1:0] rst_hart_xing_n;  // hart clock: the fabric side's request
  logic [NumClusters-1:0] quiesce_hold;
  // The quiesce's stop level (fabric flop) and as seen in the hart clock (reset value: stopped).
  logic [NumClusters-1:0] quiesce_stop;
  logic [NumClusters-1:0] stop_hart;
  // Fabric clock: the crossing halves are out of reset (cleared by their reset, which changes at
  // fabric clock edges) and its inverse; the hart ports' enable as seen in the fabric clock.
  logic [NumClusters-1:0] xing_up_q;
  logic [NumClusters-1:0] xing_down;
  logic [NumClusters-1:0] port_up;
  // Also read by the assertions' disable iff (here and in the crossing), which Verilator counts as a
  // synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  logic [NumClusters-1:0] rst_hart_n;
  logic [NumClusters-1:0] rst_xing_n;
  logic [NumClusters-1:0] rst_hart_own_n;  // hart clock: the cluster's own reset only
  // The cluster's reset input alone, for its own synchronizer (whose assertions sample it).
  logic [NumClusters-1:0] rst_own_req_n;
  /* verilator lint_on SYNCASYNCNET */
  // Hart clock: the cluster's ports are open; low in reset and while the quiesce's stop is seen,
  // but it falls only between answers (no answer on a port that is not taken in that edge). The
  // hart ports take no request and offer no answer while it is low.
  logic [NumClusters-1:0] port_en_q;
  logic [NumClusters-1:0] port_en_d;
  logic [NumClusters-1:0] rsp_held;  // an answer offered at a port of the cluster and not taken

  // ---------------------------------------------------------------------------------------------
  // Per hart
  // ---------------------------------------------------------------------------------------------
  logic [NumHarts-1:0] xing_req_valid;  // hart clock: request into the crossing
  logic [NumHarts-1:0] xing_req_ready;
  logic [NumHarts-1:0] xing_src_idle;
  logic [NumHarts-1:0] xing_rsp_valid;  // hart clock: answer from the crossing, before the port
  logic [NumHarts-1:0] src_idle_q;  // hart clock: registered copy for the synchronizer
  logic [NumHarts-1:0] src_idle_sync;  // fabric clock
  csr_req_t eng_req[NumHarts];
  logic [NumHarts-1:0] eng_req_valid;
  logic [NumHarts-1:0] eng_req_ready;
  csr_rsp_t eng_rsp[NumHarts];
  logic [NumHarts-1:0] eng_rsp_valid;
  logic [NumHarts-1:0] eng_rsp_ready;
  logic [NumHarts-1:0] xing_dst_idle;
  logic [NumHarts-1:0] eng_idle;
  logic [NumHarts-1:0] eng_owed;
  logic [NumHarts-1:0] hart_idle;  // fabric clock: nothing of this hart in flight
  bank_csr_req_t eng_bank_req[NumHarts];
  logic [NumHarts-1:0][BankW-1:0] eng_bank_bank;
  logic [NumHarts-1:0] eng_bank_valid;
  logic [NumHarts-1:0] eng_bank_taken;
  logic [NumBanks-1:0][NumHarts-1:0] bank_port_valid;
  logic [NumBanks-1:0][NumHarts-1:0] bank_port_taken;
  logic [NumHarts-1:0] eng_claim_valid;
  logic [NumHarts-1:0][IdW-1:0] eng_claim_id;
  logic [NumHarts-1:0][FileW-1:0] eng_claim_file;
  logic [NumHarts-1:0][BankW-1:0] eng_claim_bank;
  logic [NumHarts-1:0] eng_claim_taken;
  logic [NumHarts-1:0] claim_done_q;
  logic [NumHarts-1:0][HgeW-1:0] eng_hgeie;
  logic [NumHarts-1:0] sgeip_q;
  // Answer taken: hart-clock toggle per response taken at the hart port, its fabric-clock copy,
  // the fabric-clock toggle per response sent, and the two-cycle confirmation.
  logic [NumHarts-1:0] take_tgl_q;
  logic [NumHarts-1:0] take_tgl_sync;
  logic [NumHarts-1:0] send_tgl_q;
  logic [NumHarts-1:0] taken_now;
  logic [NumHarts-1:0] taken_q;
  logic [NumHarts-1:0] rsp_taken;
  logic [NumHarts-1:0] eng_bank_rsp_valid;
  ireg_req_t eng_ireg_req[NumHarts];
  logic [NumHarts-1:0] eng_ireg_valid;
  logic [NumHarts-1:0] eng_ireg_taken;
  logic [NumHarts-1:0] eng_ireg_rsp_valid;

  // ---------------------------------------------------------------------------------------------
  // Shared fabric ports
  // ---------------------------------------------------------------------------------------------
  // Bank and interrupt-register responses, registered (datapath with the valid as enable).
  logic bank_rsp_valid_q;
  bank_csr_rsp_t bank_rsp_q;
  logic ireg_rsp_valid_q;
  ireg_rsp_t ireg_rsp_q;
  logic [NumClusters-1:0] cluster_idle_d;
  logic [NumClusters-1:0] cluster_idle_q;
  logic [NumClusters-1:0] cluster_clk_req_d;
  logic [NumClusters-1:0] cluster_clk_req_q;
  logic [NumHarts-1:0] eng_accept;  // an engine takes an access from its crossing
  logic [NumHarts-1:0] req_active_q;  // hart clock: hart_req_active_o

  for (genvar c = 0; c < NumClusters; c++) begin : gen_cluster
    assign rst_req_n[c]     = rst_fabric_ni && rst_hart_ni[c];
    assign quiesce_rst_n[c] = !quiesce_rst[c];

    // The reset request caught in the fabric clock and turned into a reset of the fabric halves
    // that asserts and releases on fabric clock edges (the fabric clock runs; the fabric reset
    // itself asserts it at once, as every fabric flop).
    esk_rst_req_sync #(
        .Stages     (SyncStages),
        .CatchStages(SyncStages + 2)
    ) i_rst_xing (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .req_rst_ni(rst_req_n[c]),
        .caught_no (rst_caught_n[c]),
        .rst_no    (rst_xing_req_n[c])
    );

    // The quiesce reset of the fabric halves: from one fabric flop, so it also changes only at
    // fabric clock edges.
    esk_rst_sync #(
        .Stages(SyncStages)
    ) i_rst_sync_quiesce_xing (
        .clk_i (clk_i),
        .rst_ni(quiesce_rst_n[c]),
        .rst_no(rst_xing_qs_n[c])
    );

    // The fabric halves' reset: an AND of flops of clk_i.
    assign rst_xing_n[c]     = rst_xing_req_n[c] && rst_xing_qs_n[c];

    // The hart halves' reset request: low at once with the caught request (both reset inputs
    // reach it asynchronously) and with the fabric halves' reset (cluster request, quiesce), and
    // high only after the fabric halves have been reset and released. The caught level is
    // released only while the fabric halves' reset is asserted (esk_rst_req_sync), so the AND
    // has no gap. Released in the hart clock.
    assign rst_hart_req_n[c] = rst_caught_n[c] && rst_xing_n[c];

    esk_rst_sync #(
        .Stages(SyncStages)
    ) i_rst_sync_hart_xing (
        .clk_i (clk_hart_i[c]),
        .rst_ni(rst_hart_req_n[c]),
        .rst_no(rst_hart_xing_n[c])
    );

    // The reset inputs also reach the hart halves through a synchronizer of their own, which
    // asserts with the inputs whatever state the fabric side's catch flops start in.
    esk_rst_sync #(
        .Stages(SyncStages)
    ) i_rst_sync_hart (
        .clk_i (clk_hart_i[c]),
        .rst_ni(rst_req_n[c]),
        .rst_no(rst_hart_in_n[c])
    );

    // Each hart half's reset: the AND of two synchronizer outputs (flops) of its own clock.
    assign rst_hart_n[c]    = rst_hart_in_n[c] && rst_hart_xing_n[c];

    // The cluster's own reset in the hart clock: the line synchronizers, the stop's synchronizer
    // and the request-active flops, which neither the fabric reset nor the quiesce reaches.
    assign rst_own_req_n[c] = rst_hart_ni[c];

    esk_rst_sync #(
        .Stages(SyncStages)
    ) i_rst_sync_hart_own (
        .clk_i (clk_hart_i[c]),
        .rst_ni(rst_own_req_n[c]),
        .rst_no(rst_hart_own_n[c])
    );

    // The quiesce's stop, synchronized into the hart clock. It closes the ports at the first hart
    // edge with no answer waiting at any of them, after which no answer is taken, so that the
    // taken toggles are final when the quiesce decides which claims to roll back.
    esk_sync #(
        .Width     (1),
        .Stages    (SyncStages),
        .ResetValue(1'b1)
    ) i_sync_stop (
        .clk_i (clk_hart_i[c]),
        .rst_ni(rst_hart_own_n[c]),
        .d_i   (quiesce_stop[c]),
        .q_o   (stop_hart[c])
    );

    // An answer is held at a port until taken: the ports close only between answers. The wait is
    // bounded by the quiesce's stop time-out, after which the crossing reset ends it.
    assign rsp_held[c] = |(xing_rsp_valid[c*HartsPerCluster+:HartsPerCluster] &
                           ~hart_rsp_ready_i[c*HartsPerCluster+:HartsPerCluster]);
    assign port_en_d[c] = !stop_hart[c] || (port_en_q[c] && rsp_held[c]);

    // One flop per cluster, each in its own hart clock.
    logic port_en_flop_q;
    always_ff @(posedge clk_hart_i[c] or negedge rst_hart_n[c]) begin : p_port_en_reg
      if (!rst_hart_n[c]) begin
        port_en_flop_q <= 1'b0;
      end else begin
        port_en_flop_q <= port_en_d[c];
      end
    end
    assign port_en_q[c] = port_en_flop_q;

    // Cleared by the crossing reset (with the fabric halves and the toggles below, at one fabric
    // clock edge), so that no answer can be seen as taken from toggles that the reset has just
    // cleared.
    logic xing_up_flop_q;
    always_ff @(posedge clk_i or negedge rst_xing_n[c]) begin : p_xing_up_reg
      if (!rst_xing_n[c]) begin
        xing_up_flop_q <= 1'b0;
      end else begin
        xing_up_flop_q <= 1'b1;
      end
    end
    assign xing_up_q[c] = xing_up_flop_q;

    // The crossing reset as a level for the engines' rollback decision: xing_up_q changes only at
    // fabric clock edges, so it needs no synchronizer.
    assign xing_down[c] = !xing_up_q[c];

    // The hart ports' enable, as seen in the fabric clock.
    esk_sync #(
        .Width     (1),
        .Stages    (SyncStages),
        .ResetValue(1'b0)
    ) i_sync_port_up (
        .clk_i (clk_i),
        .rst_ni(rst_xing_n[c]),
        .d_i   (port_en_q[c]),
        .q_o   (port_up[c])
    );

    for (genvar j = 0; j < HartsPerCluster; j++) begin : gen_hart
      // Hart h of cluster c: h = c * HartsPerCluster + j (generate indexing, no divide).
      localparam int unsigned H = c * HartsPerCluster + j;

      // Hart clock side: the request, the answer and the answer's ready pass only while the port
      // is open.
      assign xing_req_valid[H]   = hart_req_valid_i[H] && port_en_q[c];
      assign hart_req_ready_o[H] = xing_req_ready[H] && port_en_q[c];
      assign hart_rsp_valid_o[H] = xing_rsp_valid[H] && port_en_q[c];

      esk_cdc_req_rsp #(
          .req_t     (csr_req_t),
          .rsp_t     (csr_rsp_t),
          .SyncStages(SyncStages)
      ) i_xing (
          .src_clk_i      (clk_hart_i[c]),
          .src_rst_ni     (rst_hart_n[c]),
          .src_req_i      (hart_req_i[H]),
          .src_req_valid_i(xing_req_valid[H]),
          .src_req_ready_o(xing_req_ready[H]),
          .src_rsp_o      (hart_rsp_o[H]),
          .src_rsp_valid_o(xing_rsp_valid[H]),
          .src_rsp_ready_i(hart_rsp_ready_i[H] && port_en_q[c]),
          .src_idle_o     (xing_src_idle[H]),
          .dst_clk_i      (clk_i),
          .dst_rst_ni     (rst_xing_n[c]),
          .dst_req_o      (eng_req[H]),
          .dst_req_valid_o(eng_req_valid[H]),
          .dst_req_ready_i(eng_req_ready[H]),
          .dst_rsp_i      (eng_rsp[H]),
          .dst_rsp_valid_i(eng_rsp_valid[H]),
          .dst_rsp_ready_o(eng_rsp_ready[H]),
          .dst_idle_o     (xing_dst_idle[H])
      );

      // The hart half's idle state crosses as a level from a flop.
      always_ff @(posedge clk_hart_i[c] or negedge rst_hart_n[c]) begin : p_src_idle_reg
        if (!rst_hart_n[c]) begin
          src_idle_q[H] <= 1'b1;
        end else begin
          src_idle_q[H] <= xing_src_idle[H];
        end
      end

      esk_sync #(
          .Width     (1),
          .Stages    (SyncStages),
          .ResetValue(1'b1)
      ) i_sync_src_idle (
          .clk_i (clk_i),
          .rst_ni(rst_xing_n[c]),
          .d_i   (src_idle_q[H]),
          .q_o   (src_idle_sync[H])
      );

      // Answer taken: the hart half's toggle flips at each response handshake at the hart port
      // and crosses as a level; the fabric toggle flips at each response the engine sends. Both
      // and the synchronizer are cleared by the cluster's crossing reset, together with
      // xing_up_q, which masks the comparison from that instant on.
      always_ff @(posedge clk_hart_i[c] or negedge rst_hart_n[c]) begin : p_take_tgl_reg
        if (!rst_hart_n[c]) begin
          take_tgl_q[H] <= 1'b0;
        end else if (hart_rsp_valid_o[H] && hart_rsp_ready_i[H]) begin
          take_tgl_q[H] <= ~take_tgl_q[H];
        end
      end

      esk_sync #(
          .Width     (1),
          .Stages    (SyncStages),
          .ResetValue(1'b0)
      ) i_sync_take (
          .clk_i (clk_i),
          .rst_ni(rst_xing_n[c]),
          .d_i   (take_tgl_q[H]),
          .q_o   (take_tgl_sync[H])
      );

      logic send_tgl_flop_q;
      always_ff @(posedge clk_i or negedge rst_xing_n[c]) begin : p_send_tgl_reg
        if (!rst_xing_n[c]) begin
          send_tgl_flop_q <= 1'b0;
        end else if (eng_rsp_valid[H] && eng_rsp_ready[H]) begin
          send_tgl_flop_q <= ~send_tgl_flop_q;
        end
      end
      assign send_tgl_q[H] = send_tgl_flop_q;

      // Confirmed over two cycles, so that the cycle in which the crossing reset clears the
      // toggles (asynchronously) can never confirm an answer that was not taken.
      assign taken_now[H]  = (send_tgl_q[H] == take_tgl_sync[H]) && xing_up_q[c];
      assign rsp_taken[H]  = taken_q[H] && taken_now[H];

      // sgeip = |(hgeip & hgeie), on the free-running clock: the wake rule reads it while the
      // cluster's clock is gated (hgeie is then stable).
      always_ff @(posedge clk_i or negedge rst_ni) begin : p_sgeip_reg
        if (!rst_ni) begin
          sgeip_q[H] <= 1'b0;
        end else begin
          sgeip_q[H] <= |(geip_i[H][HgeW-1:0] & eng_hgeie[H]);
        end
      end

      // Interrupt lines: each a registered fabric signal, synchronized bit by bit. Reset by the
      // cluster's own reset only: a fabric reset clears the lines at their fabric source, and the
      // synchronizer carries that into the hart clock like any other change.
      esk_sync #(
          .Width     (LineW),
          .Stages    (SyncStages),
          .ResetValue('0)
      ) i_sync_lines (
          .clk_i (clk_hart_i[c]),
          .rst_ni(rst_hart_own_n[c]),
          .d_i   ({sgeip_q[H], geip_i[H], seip_i[H], meip_i[H]}),
          .q_o   ({hart_sgeip_o[H], hart_geip_o[H], hart_seip_o[H], hart_meip_o[H]})
      );

      // Request active, for the power controller's QACTIVE and deny cause: the request valid
      // while the port is open, or while it waits to open after a reset (the fabric clock may
      // be stopped then and has to be restarted); low while the quiesce's stop is seen with the
      // port closed, and in the cluster's reset. A flop, so its synchronizer sees no glitch.
      logic req_active_flop_q;
      always_ff @(posedge clk_hart_i[c] or negedge rst_hart_own_n[c]) begin : p_req_active_reg
        if (!rst_hart_own_n[c]) begin
          req_active_flop_q <= 1'b0;
        end else begin
          req_active_flop_q <= hart_req_valid_i[H] && (port_en_q[c] || !stop_hart[c]);
        end
      end
      assign req_active_q[H]       = req_active_flop_q;

      // Fabric clock side
      assign eng_accept[H]         = eng_req_valid[H] && eng_req_ready[H];
      assign eng_bank_rsp_valid[H] = bank_rsp_valid_q && (bank_rsp_q.hart == HartW'(H));
      assign eng_ireg_rsp_valid[H] = ireg_rsp_valid_q && (ireg_rsp_q.hart == HartW'(H));
      assign hart_idle[H]          = src_idle_sync[H] && xing_dst_idle[H] && eng_idle[H];

      esk_csr_engine #(
          .Cfg           (Cfg),
          .csr_req_t     (csr_req_t),
          .csr_rsp_t     (csr_rsp_t),
          .bank_csr_req_t(bank_csr_req_t),
          .ireg_req_t    (ireg_req_t),
          .HartIdx       (H)
      ) i_engine (
          .clk_i           (clk_cluster_i[c]),
          .clk_free_i      (clk_i),
          .rst_ni          (rst_ni),
          .req_i           (eng_req[H]),
          .req_valid_i     (eng_req_valid[H]),
          .req_ready_o     (eng_req_ready[H]),
          .rsp_o           (eng_rsp[H]),
          .rsp_valid_o     (eng_rsp_valid[H]),
          .rsp_ready_i     (eng_rsp_ready[H]),
          .bank_req_o      (eng_bank_req[H]),
          .bank_valid_o    (eng_bank_valid[H]),
          .bank_taken_i    (eng_bank_taken[H]),
          .bank_rsp_valid_i(eng_bank_rsp_valid[H]),
          .bank_rsp_rdata_i(bank_rsp_q.rdata),
          .ireg_req_o      (eng_ireg_req[H]),
          .ireg_valid_o    (eng_ireg_valid[H]),
          .ireg_taken_i    (eng_ireg_taken[H]),
          .ireg_rsp_valid_i(eng_ireg_rsp_valid[H]),
          .ireg_rsp_rdata_i(ireg_rsp_q.rdata),
          .claim_valid_o   (eng_claim_valid[H]),
          .claim_id_o      (eng_claim_id[H]),
          .claim_file_o    (eng_claim_file[H]),
          .claim_taken_i   (eng_claim_taken[H]),
          .claim_done_i    (claim_done_q[H]),
          .rsp_taken_i     (rsp_taken[H]),
          .xing_down_i     (xing_down[c]),
          .hold_i          (quiesce_hold[c]),
          .top_id_i        (top_id_i[H]),
          .top_busy_i      (top_busy_i[H]),
          .geip_i          (geip_i[H]),
          .hgeie_o         (eng_hgeie[H]),
          .idle_o          (eng_idle[H]),
          .claim_owed_o    (eng_owed[H])
      );

      // Bank of the engine's row operation and of its claim: XORs of register bits.
      assign eng_bank_bank[H] = bank_of(H, eng_bank_req[H].file, eng_bank_req[H].row);
      if (IdW > RowIdW) begin : gen_claim_row
        assign eng_claim_bank[H] = bank_of(
            H, eng_claim_file[H], RowW'(eng_claim_id[H][IdW-1:RowIdW])
        );
      end else begin : gen_claim_row_zero
        assign eng_claim_bank[H] = bank_of(H, eng_claim_file[H], '0);
      end
    end

    // Idle: no access of the cluster's harts in flight, no answer owed (it may still need its
    // rollback), and the quiesce handshake at rest. Every term is a fabric-domain flop or changes
    // only at fabric clock edges.
    assign cluster_idle_d[c] = (&hart_idle[c*HartsPerCluster+:HartsPerCluster]) &&
        !(|eng_owed[c*HartsPerCluster+:HartsPerCluster]) &&
        (cluster_quiesce_req_i[c] == cluster_quiesce_ack_o[c]);

    // Quiesce of the cluster: hold the engines, drain, reset both crossing halves, roll back
    // the owed claims, acknowledge; release on the request's fall.
    esk_csr_quiesce #(
        .NumEngines  (HartsPerCluster),
        .StopTimeout (QuiesceStopTimeout),
        .SettleCycles(QuiesceSettleCycles)
    ) i_quiesce (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (cluster_quiesce_req_i[c]),
        .ack_o      (cluster_quiesce_ack_o[c]),
        .eng_idle_i (eng_idle[c*HartsPerCluster+:HartsPerCluster]),
        .eng_owed_i (eng_owed[c*HartsPerCluster+:HartsPerCluster]),
        .xing_down_i(xing_down[c]),
        .xing_up_i  (xing_up_q[c]),
        .port_up_i  (port_up[c]),
        .hold_o     (quiesce_hold[c]),
        .stop_o     (quiesce_stop[c]),
        .xing_rst_o (quiesce_rst[c])
    );

    // The cluster's gated clock, requested for the next cycle (registered below): an engine that
    // takes an access (its decode is next), is not idle, or owes an answer (whose take or
    // rollback it records), or a quiesce step in progress. The accept itself runs on the
    // free-running clock, so a request waiting in a crossing needs no gated clock.
    assign cluster_clk_req_d[c] =
        (|eng_accept[c*HartsPerCluster+:HartsPerCluster]) |
        (|(~eng_idle[c*HartsPerCluster+:HartsPerCluster])) |
        (|eng_owed[c*HartsPerCluster+:HartsPerCluster]) |
        cluster_quiesce_req_i[c] | cluster_quiesce_ack_o[c];
  end

  // Clock requests of the clusters: flops of the free-running fabric clock, reset by the fabric
  // reset only, so each gate's enable comes from a flop of its own domain.
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_cluster_clk_req_reg
    if (!rst_ni) begin
      cluster_clk_req_q <= '1;
    end else begin
      cluster_clk_req_q <= cluster_clk_req_d;
    end
  end

  assign cluster_clk_req_o = cluster_clk_req_q;
  assign hart_req_active_o = req_active_q;

  // Answer-taken confirmation register (fabric reset only: it must see the crossing reset).
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_taken_reg
    if (!rst_ni) begin
      taken_q <= '1;
    end else begin
      taken_q <= taken_now;
    end
  end

  assign fab_sgeip_o = sgeip_q;

  // ---------------------------------------------------------------------------------------------
  // Bank row ports, one per bank: round-robin over the harts whose operation names a row of that
  // bank, registered outputs. A bank that is busy holds only its own requesters.
  // ---------------------------------------------------------------------------------------------
  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank_port
    for (genvar h = 0; h < NumHarts; h++) begin : gen_valid
      assign bank_port_valid[b][h] = eng_bank_valid[h] && (eng_bank_bank[h] == BankW'(b));
    end

    /* verilator lint_off PINCONNECTEMPTY */
    esk_csr_arb_port #(
        .N    (NumHarts),
        .req_t(bank_csr_req_t)
    ) i_bank_port (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_valid_i(bank_port_valid[b]),
        .req_i      (eng_bank_req),
        .req_taken_o(bank_port_taken[b]),
        .out_req_o  (bank_req_o[b]),
        .out_valid_o(bank_valid_o[b]),
        .out_new_o  (),
        .out_ready_i(bank_ready_i[b])
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  // An engine requests one bank at a time, so at most one bank takes it.
  always_comb begin : p_bank_taken
    eng_bank_taken = '0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      eng_bank_taken = eng_bank_taken | bank_port_taken[b];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Claim port: round-robin over the harts, one capture per cycle, registered claim notice
  // ---------------------------------------------------------------------------------------------
  esk_csr_claim_port #(
      .Cfg        (Cfg),
      .claim_req_t(claim_req_t)
  ) i_claim_port (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .req_valid_i   (eng_claim_valid),
      .req_id_i      (eng_claim_id),
      .req_file_i    (eng_claim_file),
      .req_bank_i    (eng_claim_bank),
      .req_taken_o   (eng_claim_taken),
      .claim_req_o   (claim_req_o),
      .claim_valid_o (claim_req_valid_o),
      .claim_ready_i (claim_ready_i),
      .notice_valid_o(claim_valid_o),
      .notice_hart_o (claim_hart_o),
      .notice_file_o (claim_file_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_claim_done_reg
    if (!rst_ni) begin
      claim_done_q <= '0;
    end else begin
      claim_done_q <= claim_done_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Interrupt-register port: round-robin over the harts, registered output
  // ---------------------------------------------------------------------------------------------

  // The interrupt-register port is valid only: every request leaves after one cycle.
  /* verilator lint_off PINCONNECTEMPTY */
  esk_csr_arb_port #(
      .N    (NumHarts),
      .req_t(ireg_req_t)
  ) i_ireg_port (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_i(eng_ireg_valid),
      .req_i      (eng_ireg_req),
      .req_taken_o(eng_ireg_taken),
      .out_req_o  (ireg_req_o),
      .out_valid_o(ireg_valid_o),
      .out_new_o  (),
      .out_ready_i(1'b1)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_rsp_valid_regs
    if (!rst_ni) begin
      bank_rsp_valid_q <= 1'b0;
      ireg_rsp_valid_q <= 1'b0;
    end else begin
      bank_rsp_valid_q <= bank_rsp_valid_i;
      ireg_rsp_valid_q <= ireg_rsp_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin : p_bank_rsp_reg
    if (bank_rsp_valid_i) begin
      bank_rsp_q <= bank_rsp_i;
    end
  end

  always_ff @(posedge clk_i) begin : p_ireg_rsp_reg
    if (ireg_rsp_valid_i) begin
      ireg_rsp_q <= ireg_rsp_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Cluster idle, for the power controller
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_cluster_idle_reg
    if (!rst_ni) begin
      cluster_idle_q <= '1;
    end else begin
      cluster_idle_q <= cluster_idle_d;
    end
  end

  assign cluster_idle_o = cluster_idle_q;

  localparam string CfgError = esk_pkg::cfg_error(Cfg);

  initial begin : p_param_check
    if (CfgError != "") begin
      $fatal(1, "esk_csr_channel %m: illegal configuration: %s", CfgError);
    end
    if ($bits(bank_csr_req_t) != BankReqW) begin
      $fatal(1, "esk_csr_channel %m: bank_csr_req_t is not esk_bank_csr_req_t of Cfg");
    end
    if ($bits(claim_req_t) != HartW + FileW + IdW) begin
      $fatal(1, "esk_csr_channel %m: claim_req_t is not esk_claim_req_t of Cfg");
    end
    if ($bits(bank_csr_rsp_t) != HartW + 64) begin
      $fatal(1, "esk_csr_channel %m: bank_csr_rsp_t is not esk_bank_csr_rsp_t of Cfg");
    end
    if ($bits(ireg_req_t) != HartW + FileW + 1 + 1 + 32) begin
      $fatal(1, "esk_csr_channel %m: ireg_req_t is not esk_ireg_req_t of Cfg");
    end
    if ($bits(ireg_rsp_t) != HartW + 32) begin
      $fatal(1, "esk_csr_channel %m: ireg_rsp_t is not esk_ireg_rsp_t of Cfg");
    end
  end

`ifndef SYNTHESIS
  // Reset domains: the outputs that feed the power controller's state machines and the clock
  // gates, and the fabric halves' reset that the engines read through the crossings, are flops of
  // clk_i (or ANDs of such flops): each changes only in the time step of a rising edge of clk_i,
  // never at the moment an asynchronous reset input of another domain changes.
  longint unsigned rise_time;
  // A checker's time stamp: blocking, so the checks below read it in the same time step.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk_i) begin : p_rise_time
    rise_time = $time;
  end
  /* verilator lint_on BLKSEQ */
  always @(cluster_clk_req_o or cluster_idle_o or rst_xing_n) begin : p_chk_on_edge
    if (rst_ni) begin
      a_fabric_outputs_on_edge : assert ($time == rise_time);
    end
  end

  default clocking cb_assert @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Fabric ports
  a_bank_rsp_hart :
  assert property (bank_rsp_valid_i |-> 32'(bank_rsp_i.hart) < NumHarts);
  a_ireg_rsp_after_req :
  assert property (ireg_rsp_valid_i |-> $past(ireg_valid_o));
  a_ireg_rsp_hart :
  assert property (ireg_rsp_valid_i |-> ireg_rsp_i.hart == $past(ireg_req_o.hart));
  // One-hot takes
  a_ireg_taken_onehot0 :
  assert property ($onehot0(eng_ireg_taken));
  a_claim_taken_onehot0 :
  assert property ($onehot0(eng_claim_taken));
  // The notice names a file that is not busy and still has a top identity (the claimed bit is
  // pending until the claim's bank operation: only the claiming engine can clear it or change
  // the threshold).
  a_claim_not_busy :
  assert property (claim_valid_o |-> !top_busy_i[claim_hart_o][claim_file_o]);
  a_claim_nonzero :
  assert property (claim_valid_o |-> top_id_i[claim_hart_o][claim_file_o] != 0);
  // A claim's done comes only for a claim in flight (the file bank issues a claim from the cycle
  // after its capture, so its row event follows the notice by at least two cycles);
  // each hart's row operation is offered to one bank port only.
  for (genvar h = 0; h < NumHarts; h++) begin : gen_assert_hart_fab
    logic                inflight_q;
    logic [NumBanks-1:0] offered;
    always_ff @(posedge clk_i or negedge rst_ni) begin : p_claim_chk
      if (!rst_ni) begin
        inflight_q <= 1'b0;
      end else if (eng_claim_taken[h]) begin
        inflight_q <= 1'b1;
      end else if (claim_done_i[h]) begin
        inflight_q <= 1'b0;
      end
    end
    for (genvar b = 0; b < NumBanks; b++) begin : gen_offered
      assign offered[b] = bank_port_valid[b][h];
    end
    a_claim_done_in_flight :
    assert property (claim_done_i[h] |-> inflight_q);
    a_one_claim_in_flight :
    assert property (eng_claim_taken[h] |-> !inflight_q);
    a_one_bank_port :
    assert property ($onehot0(offered));
  end
  // The quiesce acknowledge: the cluster's crossings are held in reset and nothing is owed.
  for (genvar c = 0; c < NumClusters; c++) begin : gen_assert_quiesce
    a_ack_quiet :
    assert property (cluster_quiesce_ack_o[c] && cluster_quiesce_req_i[c]
                     |-> !xing_up_q[c] && (&eng_idle[c*HartsPerCluster+:HartsPerCluster])
                     && !(|eng_owed[c*HartsPerCluster+:HartsPerCluster]));
    a_clk_req_when_busy :
    assert property (!(&eng_idle[c*HartsPerCluster+:HartsPerCluster]) |-> cluster_clk_req_o[c]);
    // The decode cycle after an accept, and every cycle with an answer owed, has the clock.
    a_clk_req_after_accept :
    assert property (|eng_accept[c*HartsPerCluster+:HartsPerCluster] |=> cluster_clk_req_o[c]);
    a_clk_req_when_owed :
    assert property (|eng_owed[c*HartsPerCluster+:HartsPerCluster] |-> cluster_clk_req_o[c]);
    // Not idle while an answer is owed or the quiesce handshake is not at rest.
    a_idle_not_owed :
    assert property (|eng_owed[c*HartsPerCluster+:HartsPerCluster] |=> !cluster_idle_o[c]);
    a_idle_handshake_at_rest :
    assert property (cluster_quiesce_req_i[c] != cluster_quiesce_ack_o[c] |=> !cluster_idle_o[c]);
  end
  a_known_after_reset :
  assert property (!$isunknown(
      {
        bank_valid_o,
        claim_req_valid_o,
        ireg_valid_o,
        claim_valid_o,
        claim_hart_o,
        claim_file_o,
        cluster_idle_o,
        cluster_quiesce_ack_o,
        cluster_clk_req_o,
        fab_sgeip_o
      }
  ));

  // Hart ports and one access outstanding per hart, in each cluster's hart clock.
  for (genvar c = 0; c < NumClusters; c++) begin : gen_assert_cluster
    // The ports close only at an edge with no answer offered and not taken.
    a_port_close_between_answers :
    assert property (@(posedge clk_hart_i[c]) disable iff (!rst_hart_n[c])
        port_en_q[c] && !port_en_d[c] |-> !rsp_held[c]);
    for (genvar j = 0; j < HartsPerCluster; j++) begin : gen_assert_hart
      localparam int unsigned H = c * HartsPerCluster + j;
      // Hart side: requests outstanding (0 or 1), from the port handshakes.
      logic                        outstanding_q;
      // Port payloads and their values one hart cycle earlier: explicit registers instead of
      // $stable, which the project's simulator (Verilator 5.052) evaluates wrongly inside
      // generate loops for every iteration after the first.
      logic [$bits(csr_req_t)-1:0] req_chk;
      logic [$bits(csr_rsp_t)-1:0] rsp_chk;
      logic [$bits(csr_req_t)-1:0] req_prev_q;
      logic [$bits(csr_rsp_t)-1:0] rsp_prev_q;

      assign req_chk = hart_req_i[H];
      assign rsp_chk = hart_rsp_o[H];

      always_ff @(posedge clk_hart_i[c]) begin : p_prev_regs
        req_prev_q <= req_chk;
        rsp_prev_q <= rsp_chk;
      end

      always_ff @(posedge clk_hart_i[c] or negedge rst_hart_n[c]) begin : p_outstanding_reg
        if (!rst_hart_n[c]) begin
          outstanding_q <= 1'b0;
        end else if (hart_req_valid_i[H] && hart_req_ready_o[H]) begin
          outstanding_q <= 1'b1;
        end else if (hart_rsp_valid_o[H] && hart_rsp_ready_i[H]) begin
          outstanding_q <= 1'b0;
        end
      end

      a_hart_req_held :
      assert property (@(posedge clk_hart_i[c]) disable iff (!rst_hart_n[c])
          hart_req_valid_i[H] && !hart_req_ready_o[H] |=> hart_req_valid_i[H]);
      a_hart_req_stable :
      assert property (@(posedge clk_hart_i[c]) disable iff (!rst_hart_n[c])
          hart_req_valid_i[H] && !hart_req_ready_o[H] |=> req_chk == req_prev_q);
      // An answer stays, stable, until taken: the quiesce closes the port only between answers.
      // Only a reset of the crossing ends it (the cluster's or the fabric reset, or the
      // quiesce's after its stop time-out: integration guide, section "Reset-domain crossings").
      a_hart_rsp_held :
      assert property (@(posedge clk_hart_i[c]) disable iff (!rst_hart_n[c])
          hart_rsp_valid_o[H] && !hart_rsp_ready_i[H] |=> hart_rsp_valid_o[H]);
      a_hart_rsp_stable :
      assert property (@(posedge clk_hart_i[c]) disable iff (!rst_hart_n[c])
          hart_rsp_valid_o[H] && !hart_rsp_ready_i[H] |=> rsp_chk == rsp_prev_q);
      // The request-active flop is low after a cycle with the port closed by the quiesce.
      a_req_active_closed :
      assert property (@(posedge clk_hart_i[c]) disable iff (!rst_hart_own_n[c])
          !port_en_q[c] && stop_hart[c] |=> !hart_req_active_o[H]);
      a_req_active_known :
      assert property (@(posedge clk_hart_i[c]) disable iff (!rst_hart_own_n[c]) !$isunknown(
          hart_req_active_o[H]
      ));
      // No answer is offered, and so none taken, while the port is closed.
      a_hart_no_rsp_closed :
      assert property (@(posedge clk_hart_i[c]) disable iff (!rst_hart_n[c])
          !port_en_q[c] |-> !hart_rsp_valid_o[H]);
      a_hart_one_outstanding :
      assert property (@(posedge clk_hart_i[c]) disable iff (!rst_hart_n[c])
          outstanding_q |-> !hart_req_ready_o[H]);
      a_hart_rsp_outstanding :
      assert property (@(posedge clk_hart_i[c]) disable iff (!rst_hart_n[c])
          hart_rsp_valid_o[H] |-> outstanding_q);
      a_hart_known_after_reset :
      assert property (@(posedge clk_hart_i[c]) disable iff (!rst_hart_n[c]) !$isunknown(
          {
            hart_req_ready_o[H],
            hart_rsp_valid_o[H],
            hart_meip_o[H],
            hart_seip_o[H],
            hart_geip_o[H],
            hart_sgeip_o[H]
          }
      ));
    end
  end
`endif

endmodule
`default_nettype wire
