`default_nettype none
// esk_msi_ingress: MSI ingress, the AXI4 subordinate of the IMSIC aperture.
//
// Function: decodes every write beat to hart, file and identity (seteipnum_le from strobes 0..3,
// seteipnum_be byte-swapped from strobes 4..7, both in that order when all eight are set) and
// sends one set request per register written, through the per-bank set queues
// (esk_msi_ingress_bank_q), to port 0 of the file bank's bank of its row. Each write holds a
// write-buffer entry from its AW handshake until its B, which leaves only after every set
// request of the write has committed, in AW order per AXI ID. Holes answer DECERR; WRAP, FIXED
// and reserved bursts to mapped pages SLVERR; identity 0 or above NumIds changes nothing.
// Reads return zero (esk_msi_ingress_rd). Unit page: "MSI ingress" in the unit documentation.
// Latency: a write whose AW and W are both present in cycle t (t is the later handshake, AW and
// W both pass empty queues without a register) has its set request valid at its bank's port in
// t + 1 (the set stage's register passes an empty bank queue). One beat per cycle, except that
// beat 1 of a burst waits one cycle. B is valid two cycles after the last done bit of the write.
// Handshakes: AXI4 valid/ready; aw_ready and w_ready come from registers (queue room, a free
// write-buffer entry). Bank ports: valid/ready, driven from the set stage's and the queues'
// registers, held until ready; no port input reaches an output without a flop. set_done_i[t]
// pulses once per committed request tagged t. The only stalls are a full bank queue, a full
// write buffer and an empty tag pool.
module esk_msi_ingress #(
    parameter esk_pkg::esk_cfg_t Cfg = esk_pkg::EskCfgTensorArray,
    parameter type axi_req_t = esk_pkg::axi_req_t,
    parameter type axi_rsp_t = esk_pkg::axi_rsp_t,
    parameter type set_req_t = logic,  // esk_set_req_t of `ESK_TYPEDEF_ALL(Cfg)
    // Derived, do not override: the set port's tag space, the file bank's banks.
    localparam int unsigned SetTags = esk_pkg::set_tags(Cfg),
    localparam int unsigned NumBanks = Cfg.NumBanks
) (
    input  logic                    clk_i,
    // Also read by the assertions' disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                    rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // AXI4 subordinate: IMSIC aperture
    input  axi_req_t                axi_req_i,
    output axi_rsp_t                axi_rsp_o,
    // File bank set port 0, per bank: the head of that bank's set queue
    output set_req_t                bank_req_o  [NumBanks],
    output logic     [NumBanks-1:0] bank_valid_o,
    input  logic     [NumBanks-1:0] bank_ready_i,
    // Bit t: the request tagged t has committed
    input  logic     [ SetTags-1:0] set_done_i,
    // Status: no write or read accepted and unanswered
    output logic                    idle_o
);

  localparam int unsigned Entries = Cfg.WriteBufDepth;
  localparam int unsigned EntryW = esk_pkg::bits_for(Entries);
  localparam int unsigned TagW = esk_pkg::set_tag_w(Cfg);
  localparam int unsigned HartW = esk_pkg::hart_w(Cfg);
  localparam int unsigned FileW = esk_pkg::file_w(Cfg);
  localparam int unsigned IdW = esk_pkg::id_w(Cfg);
  // AW and W queues: fall-through, so an idle write reaches the decode in its handshake cycle.
  localparam int unsigned AwQueueDepth = 2;
  localparam int unsigned WQueueDepth = 2;
  localparam int unsigned AwCntW = $clog2(AwQueueDepth + 1);
  // Both queues pass a push to the pop side while empty, and are never flushed.
  localparam bit QueueFallThrough = 1'b1;
  localparam logic QueueFlush = 1'b0;
  localparam int unsigned WCntW = $clog2(WQueueDepth + 1);

  // An accepted AW with its write-buffer entry.
  typedef struct packed {
    esk_pkg::axi_addr_t addr;
    logic [7:0]         len;
    logic [2:0]         size;
    logic [1:0]         burst;
    logic [EntryW-1:0]  entry;
  } aw_entry_t;

  // ---------------------------------------------------------------------------------------------
  // AW: write-buffer allocation and queue
  // ---------------------------------------------------------------------------------------------
  logic                   alloc_ready;
  logic      [EntryW-1:0] alloc_entry;
  logic                   aw_queue_ready;
  logic                   aw_ready;
  logic                   aw_hs;
  aw_entry_t              aw_push;
  aw_entry_t              aw_head;
  logic                   aw_head_valid;
  logic                   aw_pop;
  logic      [AwCntW-1:0] aw_count;

  assign aw_ready      = aw_queue_ready && alloc_ready;
  assign aw_hs         = axi_req_i.aw_valid && aw_ready;
  assign aw_push.addr  = axi_req_i.aw.addr;
  assign aw_push.len   = axi_req_i.aw.len;
  assign aw_push.size  = axi_req_i.aw.size;
  assign aw_push.burst = axi_req_i.aw.burst;
  assign aw_push.entry = alloc_entry;

  esk_fifo #(
      .Depth      (AwQueueDepth),
      .data_t     (aw_entry_t),
      .FallThrough(QueueFallThrough)
  ) i_aw_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (QueueFlush),
      .push_valid_i(axi_req_i.aw_valid && alloc_ready),
      .push_ready_o(aw_queue_ready),
      .push_data_i (aw_push),
      .pop_valid_o (aw_head_valid),
      .pop_ready_i (aw_pop),
      .pop_data_o  (aw_head),
      .count_o     (aw_count)
  );

  // ---------------------------------------------------------------------------------------------
  // W queue: beats may arrive before their AW
  // ---------------------------------------------------------------------------------------------
  esk_pkg::axi_w_chan_t             w_push;
  esk_pkg::axi_w_chan_t             w_head;
  logic                             w_ready;
  logic                             w_head_valid;
  logic                             w_pop;
  logic                 [WCntW-1:0] w_count;

  assign w_push = axi_req_i.w;

  esk_fifo #(
      .Depth      (WQueueDepth),
      .data_t     (esk_pkg::axi_w_chan_t),
      .FallThrough(QueueFallThrough)
  ) i_w_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (QueueFlush),
      .push_valid_i(axi_req_i.w_valid),
      .push_ready_o(w_ready),
      .push_data_i (w_push),
      .pop_valid_o (w_head_valid),
      .pop_ready_i (w_pop),
      .pop_data_o  (w_head),
      .count_o     (w_count)
  );

  // ---------------------------------------------------------------------------------------------
  // Beat stage: pairs the head AW with the head W beat, decodes the beat
  // ---------------------------------------------------------------------------------------------
  // Burst position of the head AW: control (in_burst_q) and datapath (count, next address).
  logic                           in_burst_d;
  logic                           in_burst_q;
  // In a burst: beat_addr_q holds the address of the next beat (formed one cycle after beat 0).
  logic                           addr_ready_d;
  logic                           addr_ready_q;
  logic               [      7:0] beat_cnt_d;
  logic               [      7:0] beat_cnt_q;
  esk_pkg::axi_addr_t             beat_addr_d;
  esk_pkg::axi_addr_t             beat_addr_q;
  esk_pkg::axi_addr_t             beat_addr_next;  // beat_addr_q advanced by one beat
  // Beat size and burst type of the burst in progress, registered at beat 0.
  logic               [      2:0] burst_size_q;
  logic                           burst_incr_q;

  esk_pkg::axi_addr_t             cur_addr;
  logic                           cur_last;  // the beat is beat AxLEN of its burst
  logic                           cur_incr;  // INCR burst: registers take effect
  logic                           d_can_load;
  logic                           beat_fire;  // the beat enters the set stage
  logic                           dec_hole;
  logic                           dec_word0;
  logic               [HartW-1:0] dec_hart;
  logic               [FileW-1:0] dec_file;
  logic               [     31:0] val_le;  // seteipnum_le value: byte lanes 0..3
  logic               [     31:0] val_be;  // seteipnum_be value: lanes 4..7, byte-swapped
  logic                           id_le_ok;
  logic                           id_be_ok;
  logic                           req_le;
  logic                           req_be;
  logic               [      1:0] beat_resp;

  assign cur_addr  = in_burst_q ? beat_addr_q : aw_head.addr;
  assign cur_last  = beat_cnt_q == aw_head.len;
  assign cur_incr  = aw_head.burst == esk_pkg::AxiBurstIncr;
  assign beat_fire = aw_head_valid && w_head_valid && d_can_load && (!in_burst_q || addr_ready_q);
  assign aw_pop    = beat_fire && cur_last;
  assign w_pop     = beat_fire;

  esk_msi_ingress_addr_dec #(
      .Cfg(Cfg)
  ) i_addr_dec (
      .addr_i (cur_addr),
      .hole_o (dec_hole),
      .word0_o(dec_word0),
      .hart_o (dec_hart),
      .file_o (dec_file)
  );

  always_comb begin : p_beat_decode
    val_le    = w_head.data[31:0];
    val_be    = {w_head.data[39:32], w_head.data[47:40], w_head.data[55:48], w_head.data[63:56]};
    // The whole 32-bit value is compared: 1..NumIds.
    id_le_ok  = (val_le != '0) && (val_le <= 32'(Cfg.NumIds));
    id_be_ok  = (val_be != '0) && (val_be <= 32'(Cfg.NumIds));
    req_le    = cur_incr && !dec_hole && dec_word0 && (w_head.strb[3:0] == '1) && id_le_ok;
    req_be    = cur_incr && !dec_hole && dec_word0 && (w_head.strb[7:4] == '1) && id_be_ok;
    // Decoding comes first: a hole answers DECERR whatever the burst type.
    beat_resp = esk_pkg::AxiRespOkay;
    if (dec_hole) begin
      beat_resp = esk_pkg::AxiRespDecerr;
    end else if (!cur_incr) begin
      beat_resp = esk_pkg::AxiRespSlverr;
    end
  end

  // INCR: beat n + 1 is at the beat's address aligned to the beat size plus the size. The other
  // burst types are decoded at the start address for every beat (they stay in its page). The
  // increment runs from registers only: beat 0 stores the start address, size and burst type,
  // the next cycle forms beat 1's address (beat 1 waits that cycle), and every later beat forms
  // the address of the one after it while it is decoded.
  esk_msi_ingress_next_addr i_next_addr (
      .addr_i(beat_addr_q),
      .size_i(burst_size_q),
      .incr_i(burst_incr_q),
      .addr_o(beat_addr_next)
  );

  always_comb begin : p_burst_next
    in_burst_d   = in_burst_q;
    beat_cnt_d   = beat_cnt_q;
    addr_ready_d = addr_ready_q;
    if (beat_fire) begin
      in_burst_d   = !cur_last;
      beat_cnt_d   = cur_last ? 8'd0 : beat_cnt_q + 8'd1;
      addr_ready_d = in_burst_q && !cur_last;
    end else if (in_burst_q) begin
      addr_ready_d = 1'b1;
    end
  end

  always_comb begin : p_beat_addr_next
    beat_addr_d = in_burst_q ? beat_addr_next : aw_head.addr;
  end

  // ---------------------------------------------------------------------------------------------
  // Set stage: the decode register, one set request at a time at port 0
  // ---------------------------------------------------------------------------------------------
  // Control
  logic                  d_valid_d;
  logic                  d_valid_q;  // a beat is held
  logic                  d_req_d;
  logic                  d_req_q;  // its head request is not yet taken
  logic                  d_req2_d;
  logic                  d_req2_q;  // a second request (seteipnum_be) follows the head
  logic                  d_tag_valid_d;
  logic                  d_tag_valid_q;  // the head request holds a tag
  // Datapath
  logic     [EntryW-1:0] d_entry_q;
  logic                  d_last_q;
  logic     [       1:0] d_resp_q;
  logic     [ HartW-1:0] d_hart_q;
  logic     [ FileW-1:0] d_file_q;
  logic     [   IdW-1:0] d_id_d;
  logic     [   IdW-1:0] d_id_q;  // identity of the head request
  logic     [   IdW-1:0] d_id2_q;  // identity of the second request
  logic     [  TagW-1:0] d_tag_q;

  // Set stage to the bank queues (internal port)
  set_req_t              set_req;
  logic                  set_valid;
  logic                  set_ready;  // the request's bank queue has room (registers of the queues)
  logic                  set_hs;
  logic                  d_retire;  // the held beat leaves the stage this cycle
  logic                  d_advance;  // the second request becomes the head
  logic                  d_wait_tag;  // the head request waits for a free tag
  logic                  tag_avail;
  logic     [  TagW-1:0] tag_free;
  logic                  tag_need;
  logic                  tag_take;
  logic     [EntryW-1:0] tag_entry;

  assign set_valid  = d_valid_q && d_req_q && d_tag_valid_q;
  assign set_hs     = set_valid && set_ready;
  assign d_retire   = d_valid_q && (!d_req_q || (set_hs && !d_req2_q));
  assign d_advance  = set_hs && d_req2_q;
  assign d_wait_tag = d_valid_q && d_req_q && !d_tag_valid_q;
  assign d_can_load = !d_valid_q || d_retire;

  // At most one of: a new beat with a request, the second request moving up, a head waiting for
  // a tag; so one tag is handed out per cycle at most.
  assign tag_need   = (beat_fire && (req_le || req_be)) || d_advance || d_wait_tag;
  assign tag_take   = tag_need && tag_avail;
  assign tag_entry  = beat_fire ? aw_head.entry : d_entry_q;

  always_comb begin : p_set_stage_next
    d_valid_d     = d_valid_q;
    d_req_d       = d_req_q;
    d_req2_d      = d_req2_q;
    d_tag_valid_d = d_tag_valid_q;
    if (beat_fire) begin
      d_valid_d     = 1'b1;
      d_req_d       = req_le || req_be;
      d_req2_d      = req_le && req_be;
      d_tag_valid_d = tag_take;
    end else if (d_retire) begin
      d_valid_d     = 1'b0;
      d_req_d       = 1'b0;
      d_req2_d      = 1'b0;
      d_tag_valid_d = 1'b0;
    end else if (d_advance) begin
      d_req2_d      = 1'b0;
      d_tag_valid_d = tag_take;
    end else if (d_wait_tag) begin
      d_tag_valid_d = tag_take;
    end
  end

  // seteipnum_le goes first when a beat writes both registers.
  always_comb begin : p_set_id_next
    d_id_d = d_id2_q;
    if (beat_fire) begin
      d_id_d = req_le ? IdW'(val_le) : IdW'(val_be);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ctrl_regs
    if (!rst_ni) begin
      in_burst_q    <= 1'b0;
      addr_ready_q  <= 1'b0;
      beat_cnt_q    <= '0;
      d_valid_q     <= 1'b0;
      d_req_q       <= 1'b0;
      d_req2_q      <= 1'b0;
      d_tag_valid_q <= 1'b0;
    end else begin
      in_burst_q    <= in_burst_d;
      addr_ready_q  <= addr_ready_d;
      beat_cnt_q    <= beat_cnt_d;
      d_valid_q     <= d_valid_d;
      d_req_q       <= d_req_d;
      d_req2_q      <= d_req2_d;
      d_tag_valid_q <= d_tag_valid_d;
    end
  end

  // Datapath registers, loaded with their beat or request.
  always_ff @(posedge clk_i) begin : p_data_regs
    if (beat_fire || (in_burst_q && !addr_ready_q)) begin
      beat_addr_q <= beat_addr_d;
    end
    if (beat_fire && !in_burst_q) begin
      burst_size_q <= aw_head.size;
      burst_incr_q <= cur_incr;
    end
    if (beat_fire) begin
      d_entry_q <= aw_head.entry;
      d_last_q  <= cur_last;
      d_resp_q  <= beat_resp;
      d_hart_q  <= dec_hart;
      d_file_q  <= dec_file;
      d_id2_q   <= IdW'(val_be);
    end
    if (beat_fire || d_advance) begin
      d_id_q <= d_id_d;
    end
    if (tag_take) begin
      d_tag_q <= tag_free;
    end
  end

  always_comb begin : p_set_req
    set_req      = '0;
    set_req.hart = d_hart_q;
    set_req.file = d_file_q;
    set_req.id   = d_id_q;
    set_req.tag  = d_tag_q;
  end

  // ---------------------------------------------------------------------------------------------
  // Per-bank set queues: fall-through, so a request passes an empty queue in the cycle after its
  // beat; their inputs are the set stage's registers, so the path to the bank ports starts at
  // flops of this unit.
  // ---------------------------------------------------------------------------------------------
  logic queues_empty;

  esk_msi_ingress_bank_q #(
      .Cfg      (Cfg),
      .set_req_t(set_req_t)
  ) i_bank_q (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_req_i  (set_req),
      .push_valid_i(set_valid),
      .push_ready_o(set_ready),
      .bank_req_o  (bank_req_o),
      .bank_valid_o(bank_valid_o),
      .bank_ready_i(bank_ready_i),
      .empty_o     (queues_empty)
  );

  // ---------------------------------------------------------------------------------------------
  // Write buffer, tags and B
  // ---------------------------------------------------------------------------------------------
  logic                 b_valid;
  esk_pkg::axi_b_chan_t b_chan;
  logic                 wbuf_empty;

  esk_msi_ingress_wbuf #(
      .Cfg(Cfg)
  ) i_wbuf (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_ready_o (alloc_ready),
      .alloc_entry_o (alloc_entry),
      .alloc_valid_i (aw_hs),
      .alloc_id_i    (axi_req_i.aw.id),
      .tag_avail_o   (tag_avail),
      .tag_o         (tag_free),
      .tag_take_i    (tag_take),
      .tag_entry_i   (tag_entry),
      .retire_valid_i(d_retire),
      .retire_entry_i(d_entry_q),
      .retire_last_i (d_last_q),
      .retire_resp_i (d_resp_q),
      .set_done_i    (set_done_i),
      .b_valid_o     (b_valid),
      .b_o           (b_chan),
      .b_ready_i     (axi_req_i.b_ready),
      .empty_o       (wbuf_empty)
  );

  // ---------------------------------------------------------------------------------------------
  // Read channel
  // ---------------------------------------------------------------------------------------------
  logic                 ar_ready;
  logic                 r_valid;
  esk_pkg::axi_r_chan_t r_chan;
  logic                 rd_idle;

  esk_msi_ingress_rd #(
      .Cfg(Cfg)
  ) i_rd (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .ar_valid_i(axi_req_i.ar_valid),
      .ar_ready_o(ar_ready),
      .ar_i      (axi_req_i.ar),
      .r_valid_o (r_valid),
      .r_o       (r_chan),
      .r_ready_i (axi_req_i.r_ready),
      .idle_o    (rd_idle)
  );

  // ---------------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------------
  always_comb begin : p_axi_rsp
    axi_rsp_o          = '0;
    axi_rsp_o.aw_ready = aw_ready;
    axi_rsp_o.w_ready  = w_ready;
    axi_rsp_o.b        = b_chan;
    axi_rsp_o.b_valid  = b_valid;
    axi_rsp_o.ar_ready = ar_ready;
    axi_rsp_o.r        = r_chan;
    axi_rsp_o.r_valid  = r_valid;
  end

  // The AW and W queues are counted too: a W beat may be accepted before its AW.
  // Every request in the bank queues belongs to a write in the write buffer, so an empty buffer
  // covers them (checked below).
  assign idle_o = wbuf_empty && (aw_count == '0) && (w_count == '0) && !d_valid_q && rd_idle;

  // AW fields that do not change the answer; WLAST is implied by AxLEN (checked below).
  logic unused_axi;
  assign unused_axi = ^{
      axi_req_i.aw.lock, axi_req_i.aw.cache, axi_req_i.aw.prot, axi_req_i.aw.qos, w_head.last
  };

  localparam string CfgError = esk_pkg::cfg_error(Cfg);

  initial begin : p_param_check
    if (CfgError != "") begin
      $fatal(1, "esk_msi_ingress %m: illegal configuration: %s", CfgError);
    end
    if ($bits(set_req_t) != HartW + FileW + IdW + TagW) begin
      $fatal(1, "esk_msi_ingress %m: set_req_t is not esk_set_req_t of this configuration");
    end
    if (Cfg.NumIds >= (1 << IdW)) begin
      $fatal(1, "esk_msi_ingress %m: identities do not fit the set request");
    end
  end

`ifndef SYNTHESIS
  // Checker state: tags handed to the file bank and not yet committed.
  logic [SetTags-1:0] chk_issued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_chk_regs
    if (!rst_ni) begin
      chk_issued_q <= '0;
    end else begin
      chk_issued_q <= (chk_issued_q & ~set_done_i) | (set_hs ? (SetTags'(1) << d_tag_q) : '0);
    end
  end

  default clocking cb_assert @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // AXI handshakes: B and R check this subordinate's outputs; AW, W and AR check the manager
  // (AXI rules the design relies on).
  localparam bit ChkManager = 1'b1;
  localparam bit ChkSubordinate = 1'b1;
  localparam bit ChkReadChannels = 1'b1;

  esk_axi_handshake_chk #(
      .axi_req_t       (axi_req_t),
      .axi_rsp_t       (axi_rsp_t),
      .CheckManager    (ChkManager),
      .CheckSubordinate(ChkSubordinate),
      .ReadChannels    (ChkReadChannels)
  ) i_axi_chk (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .axi_req_i(axi_req_i),
      .axi_rsp_i(axi_rsp_o)
  );
  // Set stage handshake into the queues
  a_set_stable :
  assert property (set_valid && !set_ready |=> set_valid && $stable(set_req));
  // Every request in the bank queues belongs to a write in the write buffer.
  a_queues_idle :
  assert property (idle_o |-> queues_empty);
  a_wlast_matches_len :
  assert property (beat_fire |-> w_head.last == cur_last);
  // Tags: a tag is reused only after its done bit; done bits only for issued tags
  a_set_tag_not_outstanding :
  assert property (set_hs |-> !chk_issued_q[d_tag_q]);
  a_done_for_issued_tag :
  assert property ((set_done_i & ~chk_issued_q) == '0);
  // Set stage bookkeeping
  a_req2_needs_req :
  assert property (d_req2_q |-> d_valid_q && d_req_q);
  a_req_needs_beat :
  assert property (d_req_q |-> d_valid_q);
  a_addr_ready_in_burst :
  assert property (addr_ready_q |-> in_burst_q);
  a_burst_count :
  assert property (in_burst_q |-> aw_head_valid && beat_cnt_q != '0 && beat_cnt_q <= aw_head.len);
  // Latency: a beat that enters the set stage with a request and a tag is at the port next cycle
  a_set_next_cycle :
  assert property (beat_fire && tag_take |=> set_valid);
  a_queue_bounds :
  assert property (32'(aw_count) <= AwQueueDepth && 32'(w_count) <= WQueueDepth);
  a_known_after_reset :
  assert property (!$isunknown(
      {
        axi_rsp_o.aw_ready,
        axi_rsp_o.w_ready,
        axi_rsp_o.b_valid,
        axi_rsp_o.ar_ready,
        axi_rsp_o.r_valid,
        bank_valid_o,
        idle_o
      }
  ));
  a_set_req_known :
  assert property (set_valid |-> !$isunknown(set_req));
`endif

endmodule

`default_nettype wire
