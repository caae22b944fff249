`default_nettype none
// esk_axi_master: AXI4 64-bit manager that sends external MSIs, one single-beat write each.
// Function: each message names its write slot in its tag (the notifier's external entry,
// Cfg.AxiMstOutstanding slots). Slot e sends with AXI ID {0, e} or {1, e} (the low
// axi_mst_slot_w bits name the slot), whichever is not outstanding; an accepted message pushes
// one AW and one W entry into two registered FIFOs of axi_mst_id_pool entries. AW: the MSI
// address, one 4-byte INCR beat, AWPROT/AWCACHE/AWQOS from msi_axattr_i at acceptance. W: the
// data in both lane halves, WSTRB by address bit 2, WLAST. BREADY is always high. The B of a
// slot's live write frees the slot and is reported (cpl_*). A live write whose B has not come
// msi_timeout_i cycles after acceptance (0: never) is retired: reported once on to_*, its slot
// freed, its ID kept outstanding until its late B, which is consumed without a report.
// blocked_o[e]: both IDs of slot e are outstanding, so the slot takes no message. A B whose ID
// is not outstanding is ignored. AR and R are never used.
// Latency: message accepted in t: aw_valid and w_valid in t + 1. B handshake in t: cpl_* in
// t + 1, slot free in t + 1. Retirement decided in t: to_* in t + 1, slot free in t + 1.
// Handshakes: msg valid/ready; msg_ready_o from registers (FIFO room, always there for a
// message of a free, unblocked slot). AXI4 rules of "AMBA AXI and ACE Protocol Specification":
// AW and W from registers, held until ready; W beats in AW order; no ID reused while a write
// with it is outstanding. cpl_* and to_* valid-only, never both in one cycle.
module esk_axi_master #(
    parameter esk_pkg::esk_cfg_t Cfg = esk_pkg::EskCfgTensorArray,
    parameter type axi_req_t = esk_pkg::axi_req_t,
    parameter type axi_rsp_t = esk_pkg::axi_rsp_t,
    parameter type msg_t = logic,  // esk_msg_t of `ESK_TYPEDEF_ALL(Cfg)
    // Derived, do not override: the message tag width.
    localparam int unsigned TagW = esk_pkg::msi_tag_w(Cfg)
) (
    input  logic                                             clk_i,
    // Also read by the assertions' disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // External messages from the router
    input  msg_t                                             msg_i,
    input  logic                                             msg_valid_i,
    output logic                                             msg_ready_o,    // from registers
    // Control and status page: write attributes and B timeout (fabric cycles, 0 = off)
    input  esk_pkg::msi_axattr_t                             msi_axattr_i,
    input  logic                 [ esk_pkg::MsiTimeoutW-1:0] msi_timeout_i,
    // Completion and timeout of the write tagged cpl_tag_o / to_tag_o (to the notifier)
    output logic                                             cpl_valid_o,
    output logic                 [                 TagW-1:0] cpl_tag_o,
    output logic                 [                      1:0] cpl_resp_o,
    output logic                                             to_valid_o,
    output logic                 [                 TagW-1:0] to_tag_o,
    // Per slot: both of its AXI IDs are outstanding (retired writes), the slot takes no message
    output logic                 [Cfg.AxiMstOutstanding-1:0] blocked_o,
    // AXI4 manager, 64-bit
    output axi_req_t                                         axi_req_o,
    input  axi_rsp_t                                         axi_rsp_i,
    // Status
    output logic                                             idle_o          // no write outstanding
);

  localparam int unsigned NumSlots = Cfg.AxiMstOutstanding;
  localparam int unsigned IdxW = esk_pkg::axi_mst_slot_w(Cfg);
  localparam int unsigned PoolSize = esk_pkg::axi_mst_id_pool(Cfg);
  // Per slot two IDs: ID {alt, slot} with alt 0 or 1.
  localparam int unsigned NumAlt = 2;
  localparam int unsigned AxiIdW = esk_pkg::AxiIdW;
  localparam int unsigned AxiDataW = esk_pkg::AxiDataW;
  localparam int unsigned AxiStrbW = esk_pkg::AxiStrbW;
  localparam int unsigned MsiDataW = 32;
  localparam int unsigned ToW = esk_pkg::MsiTimeoutW;
  // AW and W FIFOs: one entry per AXI ID of the pool, so a message whose slot has an ID that is
  // not outstanding always finds room, also while retired writes wait for AWREADY or WREADY.
  localparam int unsigned QueueDepth = PoolSize;
  // The FIFOs' heads are registered (AW and W from flops); they are never flushed.
  localparam bit QueueFallThrough = 1'b0;
  localparam logic QueueFlush = 1'b0;
  localparam int unsigned QueueCntW = $clog2(QueueDepth + 1);
  // Fixed AW attributes: one beat of 4 bytes, INCR, normal access (AWLOCK 0).
  localparam logic [7:0] AwLen = 8'd0;
  localparam logic [2:0] AwSize = 3'd2;
  // Write strobes of the low and the high 32-bit half of the 64-bit lane.
  localparam logic [AxiStrbW-1:0] StrbLow = 8'h0F;
  localparam logic [AxiStrbW-1:0] StrbHigh = 8'hF0;
  // Address bit that selects the half: the beat is 8 bytes wide.
  localparam int unsigned HalfBit = 2;

  // An AXI ID of the pool: which of the slot's two IDs, and the slot.
  typedef struct packed {
    logic            alt;
    logic [IdxW-1:0] slot;
  } mst_id_t;

  // One AW entry and one W entry per message.
  typedef struct packed {
    mst_id_t              id;
    esk_pkg::axi_addr_t   addr;
    esk_pkg::msi_axattr_t attr;
  } aw_entry_t;
  typedef struct packed {
    logic [MsiDataW-1:0] data;
    logic                high;  // address bit 2: the high half of the lane
  } w_entry_t;

  // ---------------------------------------------------------------------------------------------
  // Slots, IDs and acceptance. busy: the slot holds a live write (accepted, neither answered
  // nor retired); alt: the ID of that write. id_out: the ID is outstanding on the bus (from
  // acceptance to its B), whether its write is live or retired.
  // ---------------------------------------------------------------------------------------------
  logic    [NumSlots-1:0]               busy_d;
  logic    [NumSlots-1:0]               busy_q;
  logic    [NumSlots-1:0]               alt_q;  // datapath, read while busy
  logic    [  NumAlt-1:0][NumSlots-1:0] id_out_d;
  logic    [  NumAlt-1:0][NumSlots-1:0] id_out_q;
  logic    [    IdxW-1:0]               acc_idx;
  logic    [NumSlots-1:0]               acc_onehot;
  logic                                 acc_alt;
  mst_id_t                              acc_id;
  logic                                 aw_push_ready;
  logic                                 w_push_ready;
  logic                                 accept;

  assign msg_ready_o = aw_push_ready & w_push_ready;
  assign accept      = msg_valid_i & msg_ready_o;
  assign acc_idx     = IdxW'(msg_i.tag);
  // The slot's first ID unless it is still outstanding (a retired write).
  assign acc_alt     = id_out_q[0][acc_idx];
  assign acc_id      = '{alt: acc_alt, slot: acc_idx};

  always_comb begin : p_acc_onehot
    acc_onehot = '0;
    if (accept) begin
      acc_onehot[acc_idx] = 1'b1;
    end
  end

  for (genvar e = 0; e < NumSlots; e++) begin : gen_blocked
    assign blocked_o[e] = id_out_q[0][e] & id_out_q[1][e];
  end

  // ---------------------------------------------------------------------------------------------
  // AW and W FIFOs
  // ---------------------------------------------------------------------------------------------
  aw_entry_t                 aw_push;
  aw_entry_t                 aw_head;
  logic                      aw_head_valid;
  logic                      aw_pop;
  logic      [QueueCntW-1:0] aw_count;
  w_entry_t                  w_push;
  w_entry_t                  w_head;
  logic                      w_head_valid;
  logic                      w_pop;
  logic      [QueueCntW-1:0] w_count;

  // The attributes are captured with the message, so AW stays stable while it waits for ready
  // even if the page register changes.
  always_comb begin : p_push_entries
    aw_push      = '0;
    aw_push.id   = acc_id;
    aw_push.addr = msg_i.addr;
    aw_push.attr = msi_axattr_i;
    w_push       = '0;
    w_push.data  = msg_i.data;
    w_push.high  = msg_i.addr[HalfBit];
  end

  esk_fifo #(
      .Depth      (QueueDepth),
      .data_t     (aw_entry_t),
      .FallThrough(QueueFallThrough)
  ) i_aw_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (QueueFlush),
      .push_valid_i(accept),
      .push_ready_o(aw_push_ready),
      .push_data_i (aw_push),
      .pop_valid_o (aw_head_valid),
      .pop_ready_i (aw_pop),
      .pop_data_o  (aw_head),
      .count_o     (aw_count)
  );

  esk_fifo #(
      .Depth      (QueueDepth),
      .data_t     (w_entry_t),
      .FallThrough(QueueFallThrough)
  ) i_w_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (QueueFlush),
      .push_valid_i(accept),
      .push_ready_o(w_push_ready),
      .push_data_i (w_push),
      .pop_valid_o (w_head_valid),
      .pop_ready_i (w_pop),
      .pop_data_o  (w_head),
      .count_o     (w_count)
  );

  assign aw_pop = axi_rsp_i.aw_ready;
  assign w_pop  = axi_rsp_i.w_ready;

  // ---------------------------------------------------------------------------------------------
  // AXI request: AW and W from the FIFO heads, B always taken, AR and R unused
  // ---------------------------------------------------------------------------------------------
  always_comb begin : p_axi_req
    axi_req_o          = '0;
    axi_req_o.aw.id    = AxiIdW'(aw_head.id);
    axi_req_o.aw.addr  = aw_head.addr;
    axi_req_o.aw.len   = AwLen;
    axi_req_o.aw.size  = AwSize;
    axi_req_o.aw.burst = esk_pkg::AxiBurstIncr;
    axi_req_o.aw.lock  = 1'b0;
    axi_req_o.aw.cache = aw_head.attr.cache;
    axi_req_o.aw.prot  = aw_head.attr.prot;
    axi_req_o.aw.qos   = aw_head.attr.qos;
    axi_req_o.aw_valid = aw_head_valid;
    axi_req_o.w.data   = {(AxiDataW / MsiDataW) {w_head.data}};
    axi_req_o.w.strb   = w_head.high ? StrbHigh : StrbLow;
    axi_req_o.w.last   = 1'b1;
    axi_req_o.w_valid  = w_head_valid;
    axi_req_o.b_ready  = 1'b1;
    axi_req_o.ar_valid = 1'b0;
    axi_req_o.r_ready  = 1'b1;
  end

  // ---------------------------------------------------------------------------------------------
  // B: an outstanding ID is freed; the B of a live write completes its slot and is reported, the
  // late B of a retired write is consumed without a report.
  // ---------------------------------------------------------------------------------------------
  mst_id_t                b_id;
  logic                   b_id_in_range;
  logic                   b_out;  // the ID is outstanding
  logic                   b_match;  // the B of a live write: a completion
  logic    [NumSlots-1:0] b_onehot;  // slot completed
  logic    [NumSlots-1:0] b_id_onehot;  // slot whose ID alt b_id.alt is freed
  logic                   cpl_valid_q;
  logic    [    IdxW-1:0] cpl_idx_q;
  logic    [         1:0] cpl_resp_q;

  assign b_id          = mst_id_t'(axi_rsp_i.b.id[IdxW:0]);
  // The ID names an ID of the pool: no bit above it, and a slot below NumSlots.
  assign b_id_in_range = ((axi_rsp_i.b.id >> (IdxW + 1)) == '0) && (32'(b_id.slot) < NumSlots);

  always_comb begin : p_b_decode
    b_onehot    = '0;
    b_id_onehot = '0;
    b_out       = 1'b0;
    b_match     = 1'b0;
    if (axi_rsp_i.b_valid && b_id_in_range) begin
      b_out                  = id_out_q[b_id.alt][b_id.slot];
      b_id_onehot[b_id.slot] = b_out;
      b_match                = b_out & busy_q[b_id.slot] & (alt_q[b_id.slot] == b_id.alt);
      b_onehot[b_id.slot]    = b_match;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Timeouts: per slot a down counter loaded at acceptance; when it runs out before the B the
  // slot's retirement is pending. One retirement per cycle, lowest slot first, in a cycle
  // without a completion (so the notifier sees one event per cycle). A B of the live write
  // cancels a retirement not yet decided.
  // ---------------------------------------------------------------------------------------------
  logic [NumSlots-1:0][ToW-1:0] to_cnt_d;
  logic [NumSlots-1:0][ToW-1:0] to_cnt_q;
  logic [NumSlots-1:0]          to_armed_d;
  logic [NumSlots-1:0]          to_armed_q;
  logic [NumSlots-1:0]          to_pend_d;
  logic [NumSlots-1:0]          to_pend_q;
  logic [NumSlots-1:0]          to_expire;
  logic                         to_any;
  logic [    IdxW-1:0]          to_idx;
  logic [NumSlots-1:0]          to_onehot;
  logic                         to_report;
  logic [NumSlots-1:0]          retire;
  logic                         to_valid_q;
  logic [    IdxW-1:0]          to_idx_q;

  esk_first_set #(
      .Width(NumSlots)
  ) i_to_pick (
      .in_i    (to_pend_q),
      .valid_o (to_any),
      .idx_o   (to_idx),
      .onehot_o(to_onehot)
  );

  assign to_report = to_any & ~b_match;
  assign retire    = to_report ? to_onehot : '0;

  always_comb begin : p_to_next
    for (int unsigned i = 0; i < NumSlots; i++) begin
      to_expire[i]  = to_armed_q[i] & (to_cnt_q[i] == ToW'(1));
      to_cnt_d[i]   = to_armed_q[i] ? to_cnt_q[i] - ToW'(1) : to_cnt_q[i];
      to_armed_d[i] = to_armed_q[i] & ~to_expire[i] & ~b_onehot[i];
      to_pend_d[i]  = (to_pend_q[i] | to_expire[i]) & ~b_onehot[i] & ~retire[i];
      if (acc_onehot[i]) begin
        to_cnt_d[i]   = msi_timeout_i;
        to_armed_d[i] = msi_timeout_i != '0;
        to_pend_d[i]  = 1'b0;
      end
    end
  end

  // A slot is taken by an accepted message and freed by its completion or its retirement. The
  // notifier reuses an entry only after the completion or retirement has reached it, and never
  // while the slot is blocked, so an accepted message names a free slot with a free ID.
  always_comb begin : p_slot_next
    busy_d   = (busy_q & ~b_onehot & ~retire) | acc_onehot;
    id_out_d = id_out_q;
    for (int unsigned e = 0; e < NumSlots; e++) begin
      if (b_id_onehot[e]) begin
        id_out_d[b_id.alt][e] = 1'b0;
      end
      if (acc_onehot[e]) begin
        id_out_d[acc_alt][e] = 1'b1;
      end
    end
  end

  // The read channels are never used.
  logic unused_read;
  assign unused_read = ^{axi_rsp_i.ar_ready, axi_rsp_i.r, axi_rsp_i.r_valid,
                         axi_rsp_i.b.id[AxiIdW-1:IdxW+1]};

  assign cpl_valid_o = cpl_valid_q;
  assign cpl_tag_o = TagW'(cpl_idx_q);
  assign cpl_resp_o = cpl_resp_q;
  assign to_valid_o = to_valid_q;
  assign to_tag_o = TagW'(to_idx_q);
  // Registers only. Idle means no write outstanding on the manager port: every AXI ID's
  // outstanding flag covers its write from acceptance to its B, live or retired, so a retired
  // write whose late B has not come keeps the master busy and the block's quiesce waits for it
  // (or is denied by the power controller's quiesce timeout while it never comes).
  assign idle_o = ~|busy_q & ~|id_out_q & ~aw_head_valid & ~w_head_valid & ~cpl_valid_q &
      ~to_valid_q;

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ctrl_regs
    if (!rst_ni) begin
      busy_q      <= '0;
      id_out_q    <= '0;
      cpl_valid_q <= 1'b0;
      to_valid_q  <= 1'b0;
      to_armed_q  <= '0;
      to_pend_q   <= '0;
    end else begin
      busy_q      <= busy_d;
      id_out_q    <= id_out_d;
      cpl_valid_q <= b_match;
      to_valid_q  <= to_report;
      to_armed_q  <= to_armed_d;
      to_pend_q   <= to_pend_d;
    end
  end

  // Datapath: the live write's ID per slot, the completion's slot and response, the retired
  // slot, the timeout counters (read only while armed).
  always_ff @(posedge clk_i) begin : p_data_regs
    for (int unsigned e = 0; e < NumSlots; e++) begin
      if (acc_onehot[e]) begin
        alt_q[e] <= acc_alt;
      end
    end
    if (b_match) begin
      cpl_idx_q  <= b_id.slot;
      cpl_resp_q <= axi_rsp_i.b.resp;
    end
    if (to_report) begin
      to_idx_q <= to_idx;
    end
  end

  for (genvar i = 0; i < NumSlots; i++) begin : gen_to_cnt
    always_ff @(posedge clk_i) begin : p_to_cnt_reg
      if (to_armed_q[i] || acc_onehot[i]) begin
        to_cnt_q[i] <= to_cnt_d[i];
      end
    end
  end

  localparam string CfgError = esk_pkg::cfg_error(Cfg);

  initial begin : p_param_check
    if (CfgError != "") begin
      $fatal(1, "esk_axi_master %m: illegal configuration: %s", CfgError);
    end
    if (IdxW + 1 > AxiIdW || PoolSize != NumAlt * NumSlots) begin
      $fatal(1, "esk_axi_master %m: the AXI ID pool does not fit the AXI ID space");
    end
    if ($bits(
            msg_i.tag
        ) != TagW || $bits(
            msg_i.addr
        ) != esk_pkg::AxiAddrW || $bits(
            msg_i.data
        ) != MsiDataW) begin
      $fatal(1, "esk_axi_master %m: msg_t does not match the configuration");
    end
    if ($bits(axi_req_o.w.data) != AxiDataW || $bits(axi_req_o.aw.id) != AxiIdW) begin
      $fatal(1, "esk_axi_master %m: axi_req_t must be the 64-bit AXI4 request");
    end
  end

  // verilog_format: off
`ifndef SYNTHESIS
  // Checker state per AXI ID: its AW and its W have been sent, and the number of writes with it
  // that the bus holds (AW handshakes less B handshakes). W carries no ID; the W beats leave in
  // acceptance order, so a queue of IDs in acceptance order names each W beat.
  logic [NumAlt-1:0][NumSlots-1:0] aw_sent_q;
  logic [NumAlt-1:0][NumSlots-1:0] w_sent_q;
  int unsigned                     chk_on_bus [NumAlt][NumSlots];
  mst_id_t                         w_slot;
  logic                            w_slot_valid;
  logic                            w_order_ready;
  logic [QueueCntW:0]              w_order_count;
  logic                            aw_fire;
  logic                            w_fire;
  mst_id_t                         aw_fire_id;

  assign aw_fire    = axi_req_o.aw_valid && axi_rsp_i.aw_ready;
  assign w_fire     = axi_req_o.w_valid && axi_rsp_i.w_ready;
  assign aw_fire_id = aw_head.id;

  esk_fifo #(
      .Depth      (2 * QueueDepth),
      .data_t     (mst_id_t),
      .FallThrough(QueueFallThrough)
  ) i_w_order (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (QueueFlush),
      .push_valid_i(accept),
      .push_ready_o(w_order_ready),
      .push_data_i (acc_id),
      .pop_valid_o (w_slot_valid),
      .pop_ready_i (w_fire),
      .pop_data_o  (w_slot),
      .count_o     (w_order_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_sent_check
    if (!rst_ni) begin
      aw_sent_q <= '0;
      w_sent_q  <= '0;
      foreach (chk_on_bus[a, e]) chk_on_bus[a][e] <= 0;
    end else begin
      if (b_out) begin
        aw_sent_q[b_id.alt][b_id.slot] <= 1'b0;
        w_sent_q[b_id.alt][b_id.slot]  <= 1'b0;
      end
      if (aw_fire) begin
        aw_sent_q[aw_fire_id.alt][aw_fire_id.slot] <= 1'b1;
      end
      if (w_fire) begin
        w_sent_q[w_slot.alt][w_slot.slot] <= 1'b1;
      end
      foreach (chk_on_bus[a, e]) begin
        chk_on_bus[a][e] <= chk_on_bus[a][e]
            + ((aw_fire && aw_fire_id.alt == 1'(a) && 32'(aw_fire_id.slot) == e) ? 1 : 0)
            - ((b_out && b_id.alt == 1'(a) && 32'(b_id.slot) == e) ? 1 : 0);
      end
    end
  end

  // Checker of retirements: a slot retired, and not accepted again since.
  logic [NumSlots-1:0] chk_retired_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_retired_check
    if (!rst_ni) begin
      chk_retired_q <= '0;
    end else begin
      chk_retired_q <= (chk_retired_q | retire) & ~acc_onehot;
    end
  end

  default clocking cb_assert @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Router handshake: valid held and payload stable until ready; external messages only, with
  // a 4-byte-aligned address (an MSI address is page aligned).
  a_msg_stable :
  assert property (msg_valid_i && !msg_ready_o |=> msg_valid_i && $stable(msg_i));
  a_msg_external :
  assert property (msg_valid_i |-> !msg_i.internal);
  a_msg_aligned :
  assert property (msg_valid_i |-> msg_i.addr[1:0] == 2'b00);
  // A message names a free slot that is not blocked (the notifier's external entry), and a
  // message with such a slot always finds room: the master never backpressures the router.
  a_accept_free :
  assert property (msg_valid_i |-> 32'(msg_i.tag) < NumSlots && !busy_q[acc_idx] &&
                   !blocked_o[acc_idx]);
  a_always_ready :
  assert property (msg_valid_i |-> msg_ready_o);
  // An AXI ID is never reused while a write with it is outstanding: the ID taken is free, and
  // the bus never holds two writes with one ID.
  a_id_free_at_accept :
  assert property (accept |-> !id_out_q[acc_alt][acc_idx]);
  for (genvar a = 0; a < NumAlt; a++) begin : gen_id_check
    for (genvar e = 0; e < NumSlots; e++) begin : gen_slot
      a_id_once_on_bus :
      assert property (chk_on_bus[a][e] <= 1);
      a_on_bus_outstanding :
      assert property (chk_on_bus[a][e] == 1 |-> id_out_q[a][e]);
      // Idle only with no write outstanding on the manager port, live or retired.
      a_idle_none_on_bus :
      assert property (idle_o |-> chk_on_bus[a][e] == 0);
    end
  end
  // A retired write is never completed: its late B frees its ID only, and a completion names a
  // live write; a slot is retired once per acceptance.
  a_retired_no_cpl :
  assert property (b_out && !b_match |=> !cpl_valid_o);
  a_cpl_live :
  assert property (b_match |-> busy_q[b_id.slot] && !chk_retired_q[b_id.slot]);
  a_retire_once :
  assert property ((retire & (chk_retired_q | ~busy_q)) == '0);
  a_retire_onehot0 :
  assert property ($onehot0(retire));
  // The live write's ID is outstanding.
  for (genvar e = 0; e < NumSlots; e++) begin : gen_live_check
    a_live_id_out :
    assert property (busy_q[e] |-> id_out_q[alt_q[e]][e]);
  end
  // AXI handshakes: AW and W valid and payload hold until ready. The read channels are tied
  // off (a_no_read) and B is the subordinate's.
  esk_axi_handshake_chk #(
      .axi_req_t       (axi_req_t),
      .axi_rsp_t       (axi_rsp_t),
      .CheckManager    (1'b1),
      .CheckSubordinate(1'b0),
      .ReadChannels    (1'b0)
  ) i_axi_chk (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .axi_req_i(axi_req_o),
      .axi_rsp_i(axi_rsp_i)
  );
  // One single-beat 4-byte INCR write per message, strobes inside the addressed half.
  a_aw_single_beat :
  assert property (axi_req_o.aw_valid |-> axi_req_o.aw.len == AwLen && axi_req_o.aw.size == AwSize
                   && axi_req_o.aw.burst == esk_pkg::AxiBurstIncr);
  a_w_last :
  assert property (axi_req_o.w_valid |-> axi_req_o.w.last);
  a_w_strb_half :
  assert property (axi_req_o.w_valid |->
                   axi_req_o.w.strb == StrbLow || axi_req_o.w.strb == StrbHigh);
  // IDs: an AW names an outstanding ID whose AW has not been sent; the W of an ID follows its
  // acceptance order.
  a_aw_id_out :
  assert property (axi_req_o.aw_valid |-> id_out_q[aw_head.id.alt][aw_head.id.slot] &&
                   !aw_sent_q[aw_head.id.alt][aw_head.id.slot]);
  a_w_id_out :
  assert property (axi_req_o.w_valid |-> w_slot_valid && id_out_q[w_slot.alt][w_slot.slot] &&
                   !w_sent_q[w_slot.alt][w_slot.slot]);
  a_w_order_room :
  assert property (accept |-> w_order_ready);
  a_w_order_count :
  assert property (32'(w_order_count) == 32'(w_count));
  a_fifo_per_id :
  assert property (32'(aw_count) <= 32'($countones(id_out_q)) &&
                   32'(w_count) <= 32'($countones(id_out_q)));
  // Subordinate rules: a B only for an outstanding ID whose AW and W were both sent.
  a_b_expected :
  assert property (axi_rsp_i.b_valid |-> b_id_in_range && b_out &&
                   aw_sent_q[b_id.alt][b_id.slot] && w_sent_q[b_id.alt][b_id.slot]);
  // Read channels unused.
  a_no_read :
  assert property (!axi_req_o.ar_valid && axi_req_o.r_ready);
  // Completion and retirement: never both in one cycle; only for a live slot, once per
  // acceptance.
  a_cpl_to_excl :
  assert property (!(cpl_valid_o && to_valid_o));
  a_to_busy :
  assert property (to_report |-> busy_q[to_idx]);
  a_to_pend_busy :
  assert property ((to_pend_q & ~busy_q) == '0 && (to_armed_q & ~busy_q) == '0);
  a_to_once :
  assert property ((to_pend_q & to_armed_q) == '0);
  a_queue_counts :
  assert property (32'(aw_count) <= QueueDepth && 32'(w_count) <= QueueDepth);
  a_known_after_reset :
  assert property (!$isunknown({msg_ready_o, cpl_valid_o, to_valid_o, idle_o, blocked_o,
                                axi_req_o.aw_valid, axi_req_o.w_valid, axi_req_o.b_ready,
                                axi_req_o.ar_valid, axi_req_o.r_ready}));
  a_known_aw :
  assert property (axi_req_o.aw_valid |-> !$isunknown(axi_req_o.aw));
  a_known_w :
  assert property (axi_req_o.w_valid |-> !$isunknown(axi_req_o.w));
`endif
  // verilog_format: on

endmodule
`default_nettype wire
