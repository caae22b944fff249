`default_nettype none
// esk_msi_ingress_rd: read channel of the IMSIC aperture.
//
// Function: takes one AR at a time and answers it beat by beat. Every beat is decoded by its own
// address (INCR: the start address aligned to the beat size plus n << AxSIZE; WRAP, FIXED and
// the reserved burst encoding stay in the start address's page, so their beats are decoded at
// the start address). Read data is always zero; RRESP is DECERR for a beat in a hole, SLVERR for
// a beat of a WRAP, FIXED or reserved burst to a page that maps to a file, else OKAY. RLAST is
// set on beat AxLEN. AxLOCK, AxCACHE, AxPROT and AxQOS are ignored.
// Latency: AR handshake in cycle t, first R beat valid in t + 2, then one beat per cycle while
// RREADY is high. The next AR is taken in the cycle after the last beat enters the R register.
// Handshakes: AXI valid/ready. ar_ready_o comes from a register; R comes from a register and is
// held stable until taken.
module esk_msi_ingress_rd #(
    parameter esk_pkg::esk_cfg_t Cfg = esk_pkg::EskCfgTensorArray
) (
    input  logic                  clk_i,
    // Also read by the assertions' disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // AXI AR channel
    input  logic                  ar_valid_i,
    output logic                  ar_ready_o,
    input  esk_pkg::axi_ax_chan_t ar_i,
    // AXI R channel
    output logic                  r_valid_o,
    output esk_pkg::axi_r_chan_t  r_o,
    input  logic                  r_ready_i,
    // Status
    output logic                  idle_o       // no read accepted and unanswered
);

  // Burst in progress: control
  logic                       active_d;
  logic                       active_q;
  // Burst in progress: datapath, loaded at the AR handshake
  esk_pkg::axi_id_t           id_q;
  esk_pkg::axi_addr_t         addr_d;  // address of the next beat
  esk_pkg::axi_addr_t         addr_q;
  logic                 [7:0] len_q;
  logic                 [7:0] cnt_d;  // beats already answered
  logic                 [7:0] cnt_q;
  logic                 [2:0] size_q;
  logic                       incr_q;  // INCR burst: the address advances
  // R register
  logic                       r_valid_d;
  logic                       r_valid_q;
  esk_pkg::axi_r_chan_t       r_d;
  esk_pkg::axi_r_chan_t       r_q;

  logic                       ar_hs;
  logic                       beat_fire;  // the next beat enters the R register
  logic                       beat_last;
  logic                       beat_hole;
  esk_pkg::axi_addr_t         addr_next;  // addr_q advanced by one beat

  assign ar_ready_o = !active_q;
  assign ar_hs      = ar_valid_i && ar_ready_o;
  assign beat_fire  = active_q && (!r_valid_q || r_ready_i);
  assign beat_last  = cnt_q == len_q;

  // A read needs only the hole decision: the file fields are left open.
  /* verilator lint_off PINCONNECTEMPTY */
  esk_msi_ingress_addr_dec #(
      .Cfg(Cfg)
  ) i_addr_dec (
      .addr_i (addr_q),
      .hole_o (beat_hole),
      .word0_o(),
      .hart_o (),
      .file_o ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  esk_msi_ingress_next_addr i_next_addr (
      .addr_i(addr_q),
      .size_i(size_q),
      .incr_i(incr_q),
      .addr_o(addr_next)
  );

  always_comb begin : p_burst_next
    active_d = active_q;
    if (ar_hs) begin
      active_d = 1'b1;
    end else if (beat_fire && beat_last) begin
      active_d = 1'b0;
    end
  end

  always_comb begin : p_beat_next
    if (ar_hs) begin
      addr_d = ar_i.addr;
      cnt_d  = '0;
    end else begin
      addr_d = addr_next;
      cnt_d  = cnt_q + 8'd1;
    end
  end

  always_comb begin : p_r_next
    r_valid_d = r_valid_q;
    if (beat_fire) begin
      r_valid_d = 1'b1;
    end else if (r_ready_i) begin
      r_valid_d = 1'b0;
    end
    r_d.id   = id_q;
    r_d.data = '0;
    r_d.last = beat_last;
    if (beat_hole) begin
      r_d.resp = esk_pkg::AxiRespDecerr;
    end else if (!incr_q) begin
      r_d.resp = esk_pkg::AxiRespSlverr;
    end else begin
      r_d.resp = esk_pkg::AxiRespOkay;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ctrl_regs
    if (!rst_ni) begin
      active_q  <= 1'b0;
      r_valid_q <= 1'b0;
    end else begin
      active_q  <= active_d;
      r_valid_q <= r_valid_d;
    end
  end

  // Datapath: burst fields at the AR handshake, address and count per beat.
  always_ff @(posedge clk_i) begin : p_burst_regs
    if (ar_hs) begin
      id_q   <= ar_i.id;
      len_q  <= ar_i.len;
      size_q <= ar_i.size;
      incr_q <= ar_i.burst == esk_pkg::AxiBurstIncr;
    end
    if (ar_hs || beat_fire) begin
      addr_q <= addr_d;
      cnt_q  <= cnt_d;
    end
  end

  always_ff @(posedge clk_i) begin : p_r_reg
    if (beat_fire) begin
      r_q <= r_d;
    end
  end

  assign r_valid_o = r_valid_q;
  assign r_o       = r_q;
  assign idle_o    = !active_q && !r_valid_q;

  // AR fields that do not change the answer.
  logic unused_ar;
  assign unused_ar = ^{ar_i.lock, ar_i.cache, ar_i.prot, ar_i.qos};

  localparam string CfgError = esk_pkg::cfg_error(Cfg);

  initial begin : p_param_check
    if (CfgError != "") begin
      $fatal(1, "esk_msi_ingress_rd %m: illegal configuration: %s", CfgError);
    end
  end

`ifndef SYNTHESIS
  default clocking cb_assert @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_r_stable :
  assert property (r_valid_o && !r_ready_i |=> r_valid_o && $stable(r_o));
  a_r_data_zero :
  assert property (r_valid_o |-> r_o.data == '0);
  a_no_ar_while_active :
  assert property (ar_hs |-> !active_q);
  a_cnt_in_burst :
  assert property (active_q |-> cnt_q <= len_q);
  a_known_after_reset :
  assert property (!$isunknown({ar_ready_o, r_valid_o, idle_o}));
  a_r_known :
  assert property (r_valid_o |-> !$isunknown(r_o));
`endif

endmodule

`default_nettype wire
