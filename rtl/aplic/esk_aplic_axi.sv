`default_nettype none
// esk_aplic_axi: AXI4 slave front end of the APLIC domain regions and the control and status page.
//
// Function: takes one AXI transaction at a time (AW and AR alternate when both wait) and splits
// each beat into 32-bit register accesses: the register in byte lanes 0..3 and the one in lanes
// 4..7 of the beat's 8-byte word, lower address first. A read beat accesses the registers whose
// lanes the beat's address and size make active (inactive lanes read zero); a write beat writes
// a register only when its four byte strobes are set. Each beat is decoded by its own address:
// a domain region (acc_dom_o) or the control and status page (acc_csp_o); elsewhere DECERR.
// Inside either, a WRAP or FIXED burst, the reserved burst type, a size above 8 bytes or an INCR
// beat past the 4 KiB page of the start address answers SLVERR; neither has any effect.
// INCR beat n is at the start address aligned to the size plus n << AxSIZE, within the page.
// The B response is the most severe over the beats (DECERR over SLVERR over OKAY).
// Latency: per beat, one decode cycle (reads) or the W handshake (writes), then per register
// access the latency of the access port; R and B are registered. The next-beat address is a
// 12-bit add (the page offset), registered with the beat.
// Handshakes: AXI4 valid/ready; every ready is a decode of flops (no input-to-output path). In
// Idle ready goes to the one of AW and AR that the offer flop names; W only while a write burst
// waits for its next beat. acc valid/ready, one access in flight, finished by acc_rsp_valid_i.
// AxLOCK, AxCACHE, AxPROT and AxQOS are ignored.
module esk_aplic_axi #(
    parameter  esk_pkg::esk_cfg_t Cfg        = esk_pkg::EskCfgTensorArray,
    parameter  type               axi_req_t  = esk_pkg::axi_req_t,
    parameter  type               axi_rsp_t  = esk_pkg::axi_rsp_t,
    // Derived, do not override.
    localparam int unsigned       NumDomains = Cfg.NumDomains,
    localparam int unsigned       DomW       = esk_pkg::dom_w(Cfg)
) (
    input  logic                clk_i,
    // Also read by the assertions' disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // AXI4 slave
    input  axi_req_t            axi_req_i,
    output axi_rsp_t            axi_rsp_o,
    // Register access (acc_off_o: byte offset bits 14:2 in the domain region; for the control
    // and status page, acc_csp_o high, the word offset in bits 9:0 and acc_dom_o zero)
    output logic                acc_valid_o,
    input  logic                acc_ready_i,
    output logic     [DomW-1:0] acc_dom_o,
    output logic                acc_csp_o,
    output logic                acc_we_o,
    output logic     [    12:0] acc_off_o,
    output logic     [    31:0] acc_wdata_o,
    input  logic                acc_rsp_valid_i,
    input  logic     [    31:0] acc_rsp_rdata_i,
    // Status: no transaction in progress
    output logic                idle_o
);

  import esk_pkg::*;

  localparam int unsigned RegionLsb = $clog2(AplicDomainSize);
  localparam int unsigned RegionW = AxiAddrW - RegionLsb;
  localparam logic [RegionW-1:0] RegionBase = RegionW'(Cfg.AplicBase >> RegionLsb);
  // The control and status page, and the 4 KiB page that bounds every AXI burst.
  localparam int unsigned PageLsb = $clog2(CspSize);
  localparam int unsigned PageW = AxiAddrW - PageLsb;
  localparam logic [AxiAddrW-1:0] CspAddr = Cfg.AplicBase + AxiAddrW'(CspOffset);
  localparam logic [PageW-1:0] CspPage = CspAddr[AxiAddrW-1:PageLsb];

  typedef enum logic [2:0] {
    StIdle,      // AW or AR may be taken
    StWrData,    // wait for the next W beat; decode it at the handshake
    StWrAccess,  // register writes of the beat
    StWrResp,    // B
    StRdDecode,  // decode the next read beat
    StRdAccess,  // register reads of the beat
    StRdData     // R
  } state_e;

  state_e                 state_d;
  state_e                 state_q;
  logic                   last_wr_d;  // the last transaction taken was a write
  logic                   last_wr_q;
  logic                   offer_wr_d;  // Idle offers ready to AW (1) or to AR (0)
  logic                   offer_wr_q;
  logic    [         7:0] len_d;  // beats left after the current one
  logic    [         7:0] len_q;
  logic                   burst_ok_d;  // INCR with a size up to the bus width
  logic                   burst_ok_q;
  logic                   incr_d;  // INCR: the address moves per beat
  logic                   incr_q;
  logic    [         1:0] resp_d;  // R: this beat; B: most severe so far
  logic    [         1:0] resp_q;
  logic                   lo_d;  // the beat accesses the lower register
  logic                   lo_q;
  logic                   hi_d;  // the beat accesses the upper register
  logic                   hi_q;
  logic                   half_d;  // 0: lower register in progress, 1: upper
  logic                   half_q;
  logic                   wait_rsp_d;  // the access was handed over, waiting for its response
  logic                   wait_rsp_q;
  logic                   crossed_d;  // an INCR beat has left the start address's 4 KiB page
  logic                   crossed_q;
  // Datapath registers (loaded at the handshakes, no reset)
  axi_id_t                id_q;
  logic    [AxiAddrW-1:0] addr_q;
  logic    [AxiAddrW-1:0] addr_d;
  logic    [         2:0] size_q;
  logic    [    DomW-1:0] dom_q;
  logic    [    DomW-1:0] dom_d;
  logic                   csp_q;
  logic                   csp_d;
  logic    [        63:0] wdata_q;
  logic    [        63:0] rdata_d;
  logic    [        63:0] rdata_q;

  // ---------------------------------------------------------------------------------------------
  // Beat decode: region of the beat address, active registers
  // ---------------------------------------------------------------------------------------------
  logic                   beat_hit;  // a configured domain region or the status page
  logic                   beat_csp;  // the control and status page
  logic    [    DomW-1:0] beat_dom;
  logic                   beat_ok;  // the beat may access registers
  logic                   lo_lanes;
  logic                   hi_lanes;
  logic    [         1:0] beat_resp;
  logic    [AxiAddrW-1:0] next_addr;
  logic                   next_cross;  // the next INCR beat leaves the page

  always_comb begin : p_beat_region
    beat_csp = addr_q[AxiAddrW-1:PageLsb] == CspPage;
    beat_hit = beat_csp;
    beat_dom = '0;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      if (addr_q[AxiAddrW-1:RegionLsb] == RegionBase + RegionW'(d)) begin
        beat_hit = 1'b1;
        beat_dom = DomW'(d);
      end
    end
  end

  // Lanes 0..3 are active when the beat starts below byte 4; lanes 4..7 when it starts there or
  // when it is 8 bytes wide.
  assign lo_lanes = ~addr_q[2];
  assign hi_lanes = addr_q[2] | (size_q == 3'd3);
  // A beat past the start page breaks the AXI rule that a burst stays in one 4 KiB page: it
  // answers SLVERR whatever its address (its page bits are the start page's, see below).
  assign beat_ok = beat_hit & burst_ok_q & ~crossed_q;
  assign beat_resp = crossed_q ? AxiRespSlverr :
      (!beat_hit ? AxiRespDecerr : (!burst_ok_q ? AxiRespSlverr : AxiRespOkay));

  // Next INCR beat: the page offset aligned to the size plus the size, a 12-bit add; the page
  // bits 63:12 stay those of the start address, and a carry out of the page marks the rest of
  // the burst as crossed.
  always_comb begin : p_next_addr
    logic [PageLsb:0] offset;
    offset     = {1'b0, addr_q[PageLsb-1:0] & ~((PageLsb'(1) << size_q) - PageLsb'(1))} +
        ((PageLsb + 1)'(1) << size_q);
    next_addr = addr_q;
    next_cross = 1'b0;
    if (incr_q) begin
      next_addr[PageLsb-1:0] = offset[PageLsb-1:0];
      next_cross             = offset[PageLsb];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Transaction state machine
  // ---------------------------------------------------------------------------------------------
  logic aw_offer;  // AW ready: Idle and the offer flop names the write channel
  logic ar_offer;
  logic take_wr;
  logic take_rd;
  logic w_hs;
  logic r_hs;
  logic b_hs;
  logic acc_hs;
  logic beat_last;
  logic load_aw;
  logic load_ar;
  logic addr_en;
  logic beat_next;  // the burst moves on to its next beat
  logic dom_en;
  logic rdata_en;

  assign aw_offer  = (state_q == StIdle) & offer_wr_q;
  assign ar_offer  = (state_q == StIdle) & ~offer_wr_q;
  assign take_wr   = aw_offer & axi_req_i.aw_valid;
  assign take_rd   = ar_offer & axi_req_i.ar_valid;
  assign w_hs      = (state_q == StWrData) & axi_req_i.w_valid;
  assign r_hs      = (state_q == StRdData) & axi_req_i.r_ready;
  assign b_hs      = (state_q == StWrResp) & axi_req_i.b_ready;
  assign acc_hs    = acc_valid_o & acc_ready_i;
  assign beat_last = len_q == '0;
  assign load_aw   = take_wr;
  assign load_ar   = take_rd;

  always_comb begin : p_state_next
    state_d    = state_q;
    len_d      = len_q;
    burst_ok_d = burst_ok_q;
    incr_d     = incr_q;
    resp_d     = resp_q;
    lo_d       = lo_q;
    hi_d       = hi_q;
    half_d     = half_q;
    wait_rsp_d = wait_rsp_q;
    crossed_d  = crossed_q;
    beat_next  = 1'b0;
    dom_d      = dom_q;
    csp_d      = csp_q;
    unique case (state_q)
      StIdle: begin
        if (take_wr || take_rd) begin
          len_d = take_wr ? axi_req_i.aw.len : axi_req_i.ar.len;
          burst_ok_d = take_wr ?
              (axi_req_i.aw.burst == AxiBurstIncr) && (axi_req_i.aw.size <= 3'd3) :
              (axi_req_i.ar.burst == AxiBurstIncr) && (axi_req_i.ar.size <= 3'd3);
          incr_d     = take_wr ? axi_req_i.aw.burst == AxiBurstIncr :
                                 axi_req_i.ar.burst == AxiBurstIncr;
          resp_d = AxiRespOkay;
          crossed_d = 1'b0;
          state_d = take_wr ? StWrData : StRdDecode;
        end
      end
      StWrData: begin
        if (w_hs) begin
          lo_d   = beat_ok & lo_lanes & (axi_req_i.w.strb[3:0] == 4'hF);
          hi_d   = beat_ok & hi_lanes & (axi_req_i.w.strb[7:4] == 4'hF);
          half_d = ~lo_d;
          dom_d  = beat_dom;
          csp_d  = beat_csp;
          if (beat_resp > resp_q) begin
            resp_d = beat_resp;
          end
          if (lo_d || hi_d) begin
            state_d = StWrAccess;
          end else if (beat_last) begin
            state_d = StWrResp;
          end else begin
            len_d     = len_q - 8'd1;
            beat_next = 1'b1;
          end
        end
      end
      StWrAccess: begin
        if (acc_hs) begin
          wait_rsp_d = 1'b1;
        end
        if (acc_rsp_valid_i) begin
          wait_rsp_d = 1'b0;
          if (!half_q && hi_q) begin
            half_d = 1'b1;
          end else if (beat_last) begin
            state_d = StWrResp;
          end else begin
            len_d     = len_q - 8'd1;
            beat_next = 1'b1;
            state_d   = StWrData;
          end
        end
      end
      StWrResp: begin
        if (b_hs) begin
          state_d = StIdle;
        end
      end
      StRdDecode: begin
        lo_d    = beat_ok & lo_lanes;
        hi_d    = beat_ok & hi_lanes;
        half_d  = ~lo_d;
        dom_d   = beat_dom;
        csp_d   = beat_csp;
        resp_d  = beat_resp;
        state_d = (lo_d || hi_d) ? StRdAccess : StRdData;
      end
      StRdAccess: begin
        if (acc_hs) begin
          wait_rsp_d = 1'b1;
        end
        if (acc_rsp_valid_i) begin
          wait_rsp_d = 1'b0;
          if (!half_q && hi_q) begin
            half_d = 1'b1;
          end else begin
            state_d = StRdData;
          end
        end
      end
      StRdData: begin
        if (r_hs) begin
          if (beat_last) begin
            state_d = StIdle;
          end else begin
            len_d     = len_q - 8'd1;
            beat_next = 1'b1;
            state_d   = StRdDecode;
          end
        end
      end
      default: state_d = StIdle;
    endcase
    if (beat_next && next_cross) begin
      crossed_d = 1'b1;
    end
  end

  // Offer of the next cycle, from this cycle's valids (AXI holds a valid until its handshake):
  // the channel with a waiting address; when both wait, the one that did not win last time
  // (reads and writes alternate); when none waits, the offer stays. A ready never depends on a
  // valid of its own cycle, so an address that first appears while the other channel is offered
  // waits one cycle.
  logic aw_wait;
  logic ar_wait;

  assign aw_wait = axi_req_i.aw_valid & ~take_wr;
  assign ar_wait = axi_req_i.ar_valid & ~take_rd;

  always_comb begin : p_offer_next
    last_wr_d = last_wr_q;
    if (take_wr || take_rd) begin
      last_wr_d = take_wr;
    end
    offer_wr_d = offer_wr_q;
    if (aw_wait && ar_wait) begin
      offer_wr_d = ~last_wr_d;
    end else if (aw_wait || ar_wait) begin
      offer_wr_d = aw_wait;
    end
  end

  // Read data of the beat: cleared at its decode, each half filled by its response.
  always_comb begin : p_rdata_next
    rdata_d = rdata_q;
    if (state_q == StRdDecode) begin
      rdata_d = '0;
    end else if (state_q == StRdAccess && acc_rsp_valid_i) begin
      if (half_q) begin
        rdata_d[63:32] = acc_rsp_rdata_i;
      end else begin
        rdata_d[31:0] = acc_rsp_rdata_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ctrl_reg
    if (!rst_ni) begin
      state_q    <= StIdle;
      last_wr_q  <= 1'b0;
      offer_wr_q <= 1'b1;
      len_q      <= '0;
      burst_ok_q <= 1'b0;
      incr_q     <= 1'b0;
      resp_q     <= AxiRespOkay;
      lo_q       <= 1'b0;
      hi_q       <= 1'b0;
      half_q     <= 1'b0;
      wait_rsp_q <= 1'b0;
      crossed_q  <= 1'b0;
      csp_q      <= 1'b0;
    end else begin
      state_q    <= state_d;
      last_wr_q  <= last_wr_d;
      offer_wr_q <= offer_wr_d;
      len_q      <= len_d;
      burst_ok_q <= burst_ok_d;
      incr_q     <= incr_d;
      resp_q     <= resp_d;
      lo_q       <= lo_d;
      hi_q       <= hi_d;
      half_q     <= half_d;
      wait_rsp_q <= wait_rsp_d;
      crossed_q  <= crossed_d;
      csp_q      <= csp_d;
    end
  end

  // Datapath registers, each loaded only when its value changes (enables from the state
  // machine): the beat address at AW/AR and when the burst moves on, the domain at each beat's
  // decode, the read data at the decode and at each response; the rest at the handshakes.
  assign addr_d   = (take_wr || take_rd) ? (take_wr ? axi_req_i.aw.addr : axi_req_i.ar.addr) :
      next_addr;
  assign addr_en = take_wr | take_rd | beat_next;
  assign dom_en = w_hs | (state_q == StRdDecode);
  assign rdata_en = (state_q == StRdDecode) | ((state_q == StRdAccess) & acc_rsp_valid_i);

  always_ff @(posedge clk_i) begin : p_addr_reg
    if (addr_en) begin
      addr_q <= addr_d;
    end
  end

  always_ff @(posedge clk_i) begin : p_dom_reg
    if (dom_en) begin
      dom_q <= dom_d;
    end
  end

  always_ff @(posedge clk_i) begin : p_rdata_reg
    if (rdata_en) begin
      rdata_q <= rdata_d;
    end
  end

  always_ff @(posedge clk_i) begin : p_ax_reg
    if (load_aw) begin
      id_q   <= axi_req_i.aw.id;
      size_q <= axi_req_i.aw.size;
    end else if (load_ar) begin
      id_q   <= axi_req_i.ar.id;
      size_q <= axi_req_i.ar.size;
    end
  end

  always_ff @(posedge clk_i) begin : p_wdata_reg
    if (w_hs) begin
      wdata_q <= axi_req_i.w.data;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------------
  always_comb begin : p_axi_rsp
    axi_rsp_o          = '0;
    axi_rsp_o.aw_ready = aw_offer;
    axi_rsp_o.ar_ready = ar_offer;
    axi_rsp_o.w_ready  = state_q == StWrData;
    axi_rsp_o.b_valid  = state_q == StWrResp;
    axi_rsp_o.b.id     = id_q;
    axi_rsp_o.b.resp   = resp_q;
    axi_rsp_o.r_valid  = state_q == StRdData;
    axi_rsp_o.r.id     = id_q;
    axi_rsp_o.r.data   = rdata_q;
    axi_rsp_o.r.resp   = resp_q;
    axi_rsp_o.r.last   = beat_last;
  end

  assign acc_valid_o = ((state_q == StWrAccess) | (state_q == StRdAccess)) & ~wait_rsp_q;
  assign acc_dom_o   = dom_q;
  assign acc_csp_o   = csp_q;
  assign acc_we_o    = state_q == StWrAccess;
  assign acc_off_o   = {addr_q[RegionLsb-1:3], half_q};
  assign acc_wdata_o = half_q ? wdata_q[63:32] : wdata_q[31:0];
  assign idle_o      = state_q == StIdle;

  localparam string CfgError = esk_pkg::cfg_error(Cfg);

  initial begin : p_param_check
    if (CfgError != "") begin
      $fatal(1, "esk_aplic_axi %m: illegal configuration: %s", CfgError);
    end
    if (AxiDataW != 64) begin
      $fatal(1, "esk_aplic_axi %m: the APLIC slave is 64 bits wide");
    end
  end

`ifndef SYNTHESIS
  default clocking cb_assert @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_acc_stable :
  assert property (acc_valid_o && !acc_ready_i |=> acc_valid_o && $stable(
      {acc_dom_o, acc_we_o, acc_off_o, acc_wdata_o}
  ));
  a_rsp_expected :
  assert property (acc_rsp_valid_i |-> wait_rsp_q);
  a_one_access :
  assert property (acc_valid_o |-> !wait_rsp_q);
  a_access_in_region :
  assert property (acc_valid_o |-> 32'(acc_dom_o) < NumDomains);
  // A status page access names no domain and lies in the page's 1024 words.
  a_csp_access :
  assert property (acc_valid_o && acc_csp_o |-> (acc_dom_o == '0) && (acc_off_o[12:10] == '0));
  // Address channels: at most one ready, only in Idle; an address waiting alone on the channel
  // that is not offered is offered in the next cycle.
  a_one_offer :
  assert property (!(axi_rsp_o.aw_ready && axi_rsp_o.ar_ready));
  a_offer_idle :
  assert property ((axi_rsp_o.aw_ready || axi_rsp_o.ar_ready) |-> state_q == StIdle);
  a_offer_follows_aw :
  assert property (axi_req_i.aw_valid && !axi_req_i.ar_valid && !offer_wr_q |=> offer_wr_q);
  a_offer_follows_ar :
  assert property (axi_req_i.ar_valid && !axi_req_i.aw_valid && offer_wr_q && !take_wr
                   |=> !offer_wr_q);
  // A beat past the start page never reaches a register.
  a_crossed_no_access :
  assert property (crossed_q && (state_q == StRdDecode || w_hs) |=> !lo_q && !hi_q);
  a_known :
  assert property (!$isunknown(
      {
        axi_rsp_o.aw_ready,
        axi_rsp_o.w_ready,
        axi_rsp_o.b_valid,
        axi_rsp_o.ar_ready,
        axi_rsp_o.r_valid,
        acc_valid_o,
        acc_csp_o,
        idle_o,
        state_q
      }
  ));
  a_b_known :
  assert property (axi_rsp_o.b_valid |-> !$isunknown(axi_rsp_o.b));
  a_r_known :
  assert property (axi_rsp_o.r_valid |-> !$isunknown(axi_rsp_o.r));
  a_acc_known :
  assert property (acc_valid_o |-> !$isunknown({acc_dom_o, acc_csp_o, acc_we_o, acc_off_o}));
`endif

endmodule
`default_nettype wire
