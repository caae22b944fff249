`default_nettype none
// esk_csr_channel: the hart CSR channel (architecture specification, section "Hart CSR channel
// and claims").
//
// Function: per hart an esk_cdc_req_rsp crossing from the cluster's hart clock to the fabric
// clock and an esk_csr_engine that performs the access; the engines share the file bank's CSR row
// port and the interrupt-register port (round-robin, esk_csr_arb_port). The claim notice is given
// in the first cycle a claim's Clear is on bank_req_o: at most one per cycle, always before the
// Clear's row event. meip, seip, the guest lines and sgeip pass esk_sync in the cluster clock.
// rst_fabric_ni and rst_hart_ni[c], both before synchronization, together reset both halves of
// cluster c's crossings (released by esk_rst_sync in each clock); engines and hgeie are reset by
// rst_ni only.
// Latency: claim response, idle: request toggle 2 to 3 fabric cycles, engine 3 (accept, decode,
// execute), response toggle 2 to 3 hart cycles: 6 to 7 hart cycles from request valid to response
// valid at 2.0 ns / 2.22 ns. Claim notice 2 cycles after the answer (idle port). Lines: 2 to 3
// hart cycles (sgeip one fabric cycle more). Bank and ireg requests and responses registered.
// Handshakes: hart ports valid/ready, one access outstanding; bank port valid/ready; ireg port
// valid only, response one cycle after the request; bank response valid only, routed by its hart
// field; claim_valid_o registered. cluster_idle_o (registered): every crossing of the cluster idle
// on both sides as seen in the fabric clock (a handshake shows within 1 hart + 4 fabric cycles)
// and no engine of the cluster busy.
module esk_csr_channel #(
    parameter  esk_pkg::esk_cfg_t Cfg            = esk_pkg::EskCfgTensorArray,
    parameter  type               csr_req_t      = esk_pkg::csr_req_t,
    parameter  type               csr_rsp_t      = esk_pkg::csr_rsp_t,
    parameter  type               bank_csr_req_t = logic,
    parameter  type               bank_csr_rsp_t = logic,
    parameter  type               ireg_req_t     = logic,
    parameter  type               ireg_rsp_t     = logic,
    // Derived, do not override.
    localparam int unsigned       NumHarts       = Cfg.NumHarts,
    localparam int unsigned       NumClusters    = Cfg.NumClusters,
    localparam int unsigned       NumGuests      = Cfg.NumGuests,
    localparam int unsigned       FilesPerHart   = esk_pkg::files_per_hart(Cfg),
    localparam int unsigned       HartW          = esk_pkg::hart_w(Cfg),
    localparam int unsigned       FileW          = esk_pkg::file_w(Cfg),
    localparam int unsigned       IdW            = esk_pkg::id_w(Cfg)
) (
    // Fabric clock and reset (reset released in the fabric clock)
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // The fabric reset input before its synchronizer, asynchronous: asserts the crossings' reset
    input  logic                                      rst_fabric_ni,
    // Hart clock and asynchronous reset of each cluster
    input  logic          [ NumClusters-1:0]          clk_hart_i,
    input  logic          [ NumClusters-1:0]          rst_hart_ni,
    // Hart CSR ports, each in its cluster's hart clock
    input  csr_req_t                                  hart_req_i      [NumHarts],
    input  logic          [    NumHarts-1:0]          hart_req_valid_i,
    output logic          [    NumHarts-1:0]          hart_req_ready_o,
    output csr_rsp_t                                  hart_rsp_o      [NumHarts],
    output logic          [    NumHarts-1:0]          hart_rsp_valid_o,
    input  logic          [    NumHarts-1:0]          hart_rsp_ready_i,
    // Interrupt lines, each in its cluster's hart clock; hart_geip_o bit g-1 is guest g
    output logic          [    NumHarts-1:0]          hart_meip_o,
    output logic          [    NumHarts-1:0]          hart_seip_o,
    output logic          [   NumGuests-1:0]          hart_geip_o     [NumHarts],
    output logic          [    NumHarts-1:0]          hart_sgeip_o,
    // CSR row port to the file bank
    output bank_csr_req_t                             bank_req_o,
    output logic                                      bank_valid_o,
    input  logic                                      bank_ready_i,
    input  bank_csr_rsp_t                             bank_rsp_i,
    input  logic                                      bank_rsp_valid_i,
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
    input  logic          [FilesPerHart-1:0][IdW-1:0] top_id_i        [NumHarts],
    input  logic          [FilesPerHart-1:0]          top_busy_i      [NumHarts],
    input  logic          [    NumHarts-1:0]          meip_i,
    input  logic          [    NumHarts-1:0]          seip_i,
    input  logic          [   NumGuests-1:0]          geip_i          [NumHarts],
    // Power controller: no access of the cluster's harts in flight (registered)
    output logic          [ NumClusters-1:0]          cluster_idle_o
);

  localparam int unsigned HartsPerCluster = Cfg.HartsPerCluster;
  localparam int unsigned SyncStages = 2;
  localparam int unsigned LineW = NumGuests + 3;  // {sgeip, geip, seip, meip}

  // Bank port entry: the row operation and whether it is a claim's Clear (for the notice).
  typedef struct packed {
    logic          claim;
    bank_csr_req_t req;
  } bank_port_req_t;

  // ---------------------------------------------------------------------------------------------
  // Per cluster: resets of the crossings, hart-port enable
  // ---------------------------------------------------------------------------------------------
  // Asserted by the fabric or the cluster's reset input, both asynchronous and unsynchronized (an
  // AND of two reset inputs, so it falls whenever either does); released in the hart clock (hart halves, line
  // synchronizers) and in the fabric clock (fabric halves): both halves are reset together, as
  // the crossing's reset rule requires.
  logic [NumClusters-1:0] rst_cluster_n;
  // Also read by the assertions' disable iff (here and in the crossing), which Verilator counts as
  // a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  logic [NumClusters-1:0] rst_hart_n;
  logic [NumClusters-1:0] rst_xing_n;
  /* verilator lint_on SYNCASYNCNET */
  // Hart clock: low in reset and in the first cycle after; the hart ports take no request then.
  logic [NumClusters-1:0] port_en_q;

  // ---------------------------------------------------------------------------------------------
  // Per hart
  // ---------------------------------------------------------------------------------------------
  logic [NumHarts-1:0] xing_req_valid;  // hart clock: request into the crossing
  logic [NumHarts-1:0] xing_req_ready;
  logic [NumHarts-1:0] xing_src_idle;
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
  logic [NumHarts-1:0] hart_idle;  // fabric clock: nothing of this hart in flight
  bank_csr_req_t eng_bank_req[NumHarts];
  logic [NumHarts-1:0] eng_bank_claim;
  bank_port_req_t eng_bank_entry[NumHarts];
  logic [NumHarts-1:0] eng_bank_valid;
  logic [NumHarts-1:0] eng_bank_taken;
  logic [NumHarts-1:0] eng_bank_rsp_valid;
  ireg_req_t eng_ireg_req[NumHarts];
  logic [NumHarts-1:0] eng_ireg_valid;
  logic [NumHarts-1:0] eng_ireg_taken;
  logic [NumHarts-1:0] eng_ireg_rsp_valid;
  logic [NumHarts-1:0] eng_sgeip;

  // ---------------------------------------------------------------------------------------------
  // Shared fabric ports
  // ---------------------------------------------------------------------------------------------
  // Bank and interrupt-register responses, registered (datapath with the valid as enable).
  logic bank_rsp_valid_q;
  bank_csr_rsp_t bank_rsp_q;
  logic ireg_rsp_valid_q;
  ireg_rsp_t ireg_rsp_q;
  bank_port_req_t bank_entry;
  logic bank_entry_new;
  logic [NumClusters-1:0] cluster_idle_d;
  logic [NumClusters-1:0] cluster_idle_q;

  for (genvar c = 0; c < NumClusters; c++) begin : gen_cluster
    assign rst_cluster_n[c] = rst_fabric_ni && rst_hart_ni[c];

    esk_rst_sync #(
        .Stages(SyncStages)
    ) i_rst_sync_hart (
        .clk_i (clk_hart_i[c]),
        .rst_ni(rst_cluster_n[c]),
        .rst_no(rst_hart_n[c])
    );

    esk_rst_sync #(
        .Stages(SyncStages)
    ) i_rst_sync_xing (
        .clk_i (clk_i),
        .rst_ni(rst_cluster_n[c]),
        .rst_no(rst_xing_n[c])
    );

    always_ff @(posedge clk_hart_i[c] or negedge rst_hart_n[c]) begin : p_port_en_reg
      if (!rst_hart_n[c]) begin
        port_en_q[c] <= 1'b0;
      end else begin
        port_en_q[c] <= 1'b1;
      end
    end

    for (genvar j = 0; j < HartsPerCluster; j++) begin : gen_hart
      // Hart h of cluster c: h = c * HartsPerCluster + j (generate indexing, no divide).
      localparam int unsigned H = c * HartsPerCluster + j;

      // Hart clock side
      assign xing_req_valid[H]   = hart_req_valid_i[H] && port_en_q[c];
      assign hart_req_ready_o[H] = xing_req_ready[H] && port_en_q[c];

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
          .src_rsp_valid_o(hart_rsp_valid_o[H]),
          .src_rsp_ready_i(hart_rsp_ready_i[H]),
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

      // Interrupt lines: each a registered fabric signal, synchronized bit by bit.
      esk_sync #(
          .Width     (LineW),
          .Stages    (SyncStages),
          .ResetValue('0)
      ) i_sync_lines (
          .clk_i (clk_hart_i[c]),
          .rst_ni(rst_hart_n[c]),
          .d_i   ({eng_sgeip[H], geip_i[H], seip_i[H], meip_i[H]}),
          .q_o   ({hart_sgeip_o[H], hart_geip_o[H], hart_seip_o[H], hart_meip_o[H]})
      );

      // Fabric clock side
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
          .clk_i           (clk_i),
          .rst_ni          (rst_ni),
          .req_i           (eng_req[H]),
          .req_valid_i     (eng_req_valid[H]),
          .req_ready_o     (eng_req_ready[H]),
          .rsp_o           (eng_rsp[H]),
          .rsp_valid_o     (eng_rsp_valid[H]),
          .rsp_ready_i     (eng_rsp_ready[H]),
          .bank_req_o      (eng_bank_req[H]),
          .bank_claim_o    (eng_bank_claim[H]),
          .bank_valid_o    (eng_bank_valid[H]),
          .bank_taken_i    (eng_bank_taken[H]),
          .bank_rsp_valid_i(eng_bank_rsp_valid[H]),
          .bank_rsp_rdata_i(bank_rsp_q.rdata),
          .ireg_req_o      (eng_ireg_req[H]),
          .ireg_valid_o    (eng_ireg_valid[H]),
          .ireg_taken_i    (eng_ireg_taken[H]),
          .ireg_rsp_valid_i(eng_ireg_rsp_valid[H]),
          .ireg_rsp_rdata_i(ireg_rsp_q.rdata),
          .top_id_i        (top_id_i[H]),
          .top_busy_i      (top_busy_i[H]),
          .geip_i          (geip_i[H]),
          .sgeip_o         (eng_sgeip[H]),
          .idle_o          (eng_idle[H])
      );

      assign eng_bank_entry[H] = '{claim: eng_bank_claim[H], req: eng_bank_req[H]};
    end

    assign cluster_idle_d[c] = &hart_idle[c*HartsPerCluster+:HartsPerCluster];
  end

  // ---------------------------------------------------------------------------------------------
  // Bank row port and interrupt-register port: round-robin over the harts, registered outputs
  // ---------------------------------------------------------------------------------------------
  esk_csr_arb_port #(
      .N    (NumHarts),
      .req_t(bank_port_req_t)
  ) i_bank_port (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_i(eng_bank_valid),
      .req_i      (eng_bank_entry),
      .req_taken_o(eng_bank_taken),
      .out_req_o  (bank_entry),
      .out_valid_o(bank_valid_o),
      .out_new_o  (bank_entry_new),
      .out_ready_i(bank_ready_i)
  );

  assign bank_req_o = bank_entry.req;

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
  // Claim notice: in the first cycle a claim's Clear is on bank_req_o. The bank port carries one
  // operation per cycle, so there is at most one notice per cycle, and the Clear's row event
  // (at least three cycles after the bank takes it) always comes after its notice, which is what
  // the top-identity engine needs to hold top_busy until that event. The engine that answered
  // the claim is waiting for the Clear, so nothing else of that file reaches the bank meanwhile.
  // ---------------------------------------------------------------------------------------------
  assign claim_valid_o = bank_entry_new && bank_entry.claim;
  assign claim_hart_o  = bank_entry.req.hart;
  assign claim_file_o  = bank_entry.req.file;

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

  initial begin : p_param_check
    if (esk_pkg::cfg_error(Cfg) != "") begin
      $fatal(1, "esk_csr_channel %m: illegal configuration: %s", esk_pkg::cfg_error(Cfg));
    end
    if ($bits(bank_csr_req_t) != HartW + FileW + esk_pkg::row_w(Cfg) + 1 + 2 + 64 + 64) begin
      $fatal(1, "esk_csr_channel %m: bank_csr_req_t is not esk_bank_csr_req_t of Cfg");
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
  default clocking cb_assert @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Fabric ports
  a_bank_valid_held :
  assert property (bank_valid_o && !bank_ready_i |=> bank_valid_o);
  a_bank_req_held :
  assert property (bank_valid_o && !bank_ready_i |=> $stable(bank_req_o));
  a_bank_rsp_hart :
  assert property (bank_rsp_valid_i |-> 32'(bank_rsp_i.hart) < NumHarts);
  a_ireg_rsp_after_req :
  assert property (ireg_rsp_valid_i |-> $past(ireg_valid_o));
  a_ireg_rsp_hart :
  assert property (ireg_rsp_valid_i |-> ireg_rsp_i.hart == $past(ireg_req_o.hart));
  // One-hot grants
  a_bank_taken_onehot0 :
  assert property ($onehot0(eng_bank_taken));
  a_ireg_taken_onehot0 :
  assert property ($onehot0(eng_ireg_taken));
  // The notice names a file that is not busy and still has a top identity (the claimed bit is
  // pending until the Clear: only the claiming engine can clear it or change the threshold).
  a_claim_not_busy :
  assert property (claim_valid_o |-> !top_busy_i[claim_hart_o][claim_file_o]);
  a_claim_nonzero :
  assert property (claim_valid_o |-> top_id_i[claim_hart_o][claim_file_o] != 0);
  a_claim_is_clear :
  assert property (claim_valid_o |-> bank_valid_o && !bank_req_o.eie
                   && bank_req_o.func == esk_pkg::BankFuncClear && $onehot(
      bank_req_o.mask
  ));
  a_known_after_reset :
  assert property (!$isunknown(
      {bank_valid_o, ireg_valid_o, claim_valid_o, claim_hart_o, claim_file_o, cluster_idle_o}
  ));

  // Hart ports and one access outstanding per hart, in each cluster's hart clock.
  for (genvar c = 0; c < NumClusters; c++) begin : gen_assert_cluster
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
      a_hart_rsp_held :
      assert property (@(posedge clk_hart_i[c]) disable iff (!rst_hart_n[c])
          hart_rsp_valid_o[H] && !hart_rsp_ready_i[H] |=> hart_rsp_valid_o[H]);
      a_hart_rsp_stable :
      assert property (@(posedge clk_hart_i[c]) disable iff (!rst_hart_n[c])
          hart_rsp_valid_o[H] && !hart_rsp_ready_i[H] |=> rsp_chk == rsp_prev_q);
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
