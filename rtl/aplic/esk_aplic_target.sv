`default_nettype none
// esk_aplic_target: the APLIC target array in one single-port RAM, shared by the notifier's
// target reads and the register path.
//
// Function: one 32-bit target per source (row = source number; with a power-of-two NumSources
// the source NumSources uses row 0, which no source 0 needs). After reset a sweep writes zero to
// every row, one per cycle; init_done_o rises when it has finished. Afterwards each cycle the
// port serves the notifier's read if it requests one, else the register path; a register access
// that has lost GuardCycles cycles to the notifier takes the next cycle (tgt_rd_ready_o low).
// Beside the RAM, flops per source hold the direct-mode view of the target for the IDCs: the
// hart index's low bits, whether it is below NumIdcHarts, and the IPRIO (never 0), written with
// every register-path write of the row; their reset value is that of a zero target.
// Latency: a notifier read accepted in cycle t (valid and ready) returns {src, target} in t + 1
// (tgt_rd_rsp_valid_o), in order; the notifier always accepts. A register access is granted in
// the cycle reg_gnt_o is high; read data is on reg_rdata_o in the next cycle only.
// Handshakes: tgt_rd valid/ready (ready does not depend on valid: it is low during the sweep and
// in a starvation-guard cycle). reg_req_i is held with its payload until reg_gnt_o.
module esk_aplic_target #(
    parameter  esk_pkg::esk_cfg_t Cfg          = esk_pkg::EskCfgTensorArray,
    parameter  type               tgt_rd_req_t = logic,
    parameter  type               tgt_rd_rsp_t = logic,
    // Register accesses wait at most this many cycles for the notifier.
    parameter  int unsigned       GuardCycles  = 8,
    // Derived, do not override.
    localparam int unsigned       NumSources   = Cfg.NumSources,
    localparam int unsigned       SrcW         = esk_pkg::src_w(Cfg),
    localparam int unsigned       IdcW         = esk_pkg::idc_hart_w(Cfg),
    localparam int unsigned       IprioW       = Cfg.IprioBits
) (
    input  logic                                   clk_i,
    // Also read by the assertions' disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                   rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Status: the sweep after reset has finished
    output logic                                   init_done_o,
    // Notifier target reads
    input  tgt_rd_req_t                            tgt_rd_req_i,
    input  logic                                   tgt_rd_valid_i,
    output logic                                   tgt_rd_ready_o,
    output tgt_rd_rsp_t                            tgt_rd_rsp_o,
    output logic                                   tgt_rd_rsp_valid_o,
    // Register path
    input  logic                                   reg_req_i,
    input  logic                                   reg_we_i,
    input  logic        [    SrcW-1:0]             reg_src_i,
    input  logic        [        31:0]             reg_wdata_i,
    output logic                                   reg_gnt_o,
    output logic        [        31:0]             reg_rdata_o,
    // Direct-mode view of every target, registered: hart index low bits, hart index below
    // NumIdcHarts, IPRIO
    output logic        [NumSources:0][  IdcW-1:0] idc_hart_o,
    output logic        [NumSources:0]             idc_fits_o,
    output logic        [NumSources:0][IprioW-1:0] idc_prio_o
);

  // Row of a source: with a power-of-two NumSources the address drops the top bit of the source
  // number (NumSources maps to row 0), otherwise the source number is the row.
  localparam bit IsPow2 = (NumSources >= 2) && ((NumSources & (NumSources - 1)) == 0);
  localparam int unsigned Depth = IsPow2 ? NumSources : NumSources + 1;
  localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned GuardW = $clog2(GuardCycles + 1);
  // One target register per row.
  localparam int unsigned TargetW = 32;

  logic              sweep_d;
  logic              sweep_q;  // 1 while the reset sweep runs
  logic [ AddrW-1:0] sweep_addr_d;
  logic [ AddrW-1:0] sweep_addr_q;
  logic [GuardW-1:0] wait_d;
  logic [GuardW-1:0] wait_q;  // cycles the pending register access lost to the notifier
  logic              guard;
  logic              notif_gnt;
  logic              reg_gnt;
  logic              rsp_valid_d;
  logic              rsp_valid_q;
  logic [  SrcW-1:0] rsp_src_q;
  logic [  SrcW-1:0] notif_src;
  logic              ram_req;
  logic              ram_we;
  logic [ AddrW-1:0] ram_addr;
  logic [      31:0] ram_wdata;
  logic [      31:0] ram_rdata;

  assign notif_src = tgt_rd_req_i.src;

  // ---------------------------------------------------------------------------------------------
  // Reset sweep
  // ---------------------------------------------------------------------------------------------
  always_comb begin : p_sweep_next
    sweep_d      = sweep_q;
    sweep_addr_d = sweep_addr_q;
    if (sweep_q) begin
      sweep_addr_d = sweep_addr_q + AddrW'(1);
      if (sweep_addr_q == AddrW'(Depth - 1)) begin
        sweep_d = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Arbitration: sweep, then notifier, then register path; starvation guard for the latter.
  // ---------------------------------------------------------------------------------------------
  assign guard          = reg_req_i & (wait_q == GuardW'(GuardCycles));
  assign tgt_rd_ready_o = ~sweep_q & ~guard;
  assign notif_gnt      = tgt_rd_valid_i & tgt_rd_ready_o;
  assign reg_gnt        = ~sweep_q & reg_req_i & ~notif_gnt;
  assign reg_gnt_o      = reg_gnt;

  always_comb begin : p_wait_next
    wait_d = wait_q;
    if (!reg_req_i || reg_gnt) begin
      wait_d = '0;
    end else if (notif_gnt) begin
      wait_d = wait_q + GuardW'(1);
    end
  end

  always_comb begin : p_ram_port
    ram_req   = sweep_q | notif_gnt | reg_gnt;
    ram_we    = sweep_q | (reg_gnt & reg_we_i);
    ram_addr  = sweep_addr_q;
    ram_wdata = '0;
    if (notif_gnt) begin
      ram_addr = AddrW'(notif_src);
    end else if (reg_gnt) begin
      ram_addr  = AddrW'(reg_src_i);
      ram_wdata = reg_wdata_i;
    end
  end

  esk_ram_sp #(
      .Depth(Depth),
      .Width(TargetW)
  ) i_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // ---------------------------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------------------------
  assign rsp_valid_d = notif_gnt;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ctrl_reg
    if (!rst_ni) begin
      sweep_q      <= 1'b1;
      sweep_addr_q <= '0;
      wait_q       <= '0;
      rsp_valid_q  <= 1'b0;
    end else begin
      sweep_q      <= sweep_d;
      sweep_addr_q <= sweep_addr_d;
      wait_q       <= wait_d;
      rsp_valid_q  <= rsp_valid_d;
    end
  end

  // Datapath register: the source of the read in flight.
  always_ff @(posedge clk_i) begin : p_rsp_src_reg
    if (notif_gnt) begin
      rsp_src_q <= notif_src;
    end
  end

  always_comb begin : p_rsp
    tgt_rd_rsp_o        = '0;
    tgt_rd_rsp_o.src    = rsp_src_q;
    tgt_rd_rsp_o.target = ram_rdata;
  end

  // ---------------------------------------------------------------------------------------------
  // Direct-mode view of the targets
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned TgtHartLsb = 18;
  localparam logic [IprioW-1:0] IprioOne = IprioW'(1);

  logic [NumSources:0][  IdcW-1:0] idc_hart_d;
  logic [NumSources:0][  IdcW-1:0] idc_hart_q;
  logic [NumSources:0]             idc_fits_d;
  logic [NumSources:0]             idc_fits_q;
  logic [NumSources:0][IprioW-1:0] idc_prio_d;
  logic [NumSources:0][IprioW-1:0] idc_prio_q;
  logic [    IdcW-1:0]             wr_hart;
  logic                            wr_fits;
  logic [  IprioW-1:0]             wr_prio;

  // The written target under the direct-mode rules: IPRIO's implemented bits, zero as 1.
  assign wr_hart = reg_wdata_i[TgtHartLsb+:IdcW];
  assign wr_fits = 32'(reg_wdata_i[31:TgtHartLsb]) < Cfg.NumIdcHarts;
  assign wr_prio = (reg_wdata_i[IprioW-1:0] == '0) ? IprioOne : reg_wdata_i[IprioW-1:0];

  always_comb begin : p_idc_view_next
    idc_hart_d = idc_hart_q;
    idc_fits_d = idc_fits_q;
    idc_prio_d = idc_prio_q;
    for (int unsigned i = 1; i <= NumSources; i++) begin
      if (reg_gnt && reg_we_i && (reg_src_i == SrcW'(i))) begin
        idc_hart_d[i] = wr_hart;
        idc_fits_d[i] = wr_fits;
        idc_prio_d[i] = wr_prio;
      end
    end
  end

  // Reset to the view of a zero target, which the sweep writes into the RAM.
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_idc_view_reg
    if (!rst_ni) begin
      idc_hart_q <= '0;
      idc_fits_q <= {(NumSources + 1) {Cfg.NumIdcHarts > 0}};
      idc_prio_q <= {(NumSources + 1) {IprioOne}};
    end else begin
      idc_hart_q <= idc_hart_d;
      idc_fits_q <= idc_fits_d;
      idc_prio_q <= idc_prio_d;
    end
  end

  assign idc_hart_o         = idc_hart_q;
  assign idc_fits_o         = idc_fits_q;
  assign idc_prio_o         = idc_prio_q;

  assign tgt_rd_rsp_valid_o = rsp_valid_q;
  assign reg_rdata_o        = ram_rdata;
  assign init_done_o        = ~sweep_q;

  localparam string CfgError = esk_pkg::cfg_error(Cfg);

  initial begin : p_param_check
    if (CfgError != "") begin
      $fatal(1, "esk_aplic_target %m: illegal configuration: %s", CfgError);
    end
    if (GuardCycles < 1) begin
      $fatal(1, "esk_aplic_target %m: GuardCycles must be at least 1");
    end
    if ($bits(tgt_rd_req_i.src) != SrcW || $bits(tgt_rd_rsp_o.target) != 32) begin
      $fatal(1, "esk_aplic_target %m: tgt_rd_req_t/tgt_rd_rsp_t do not match the configuration");
    end
  end

`ifndef SYNTHESIS
  logic [NumSources:0] chk_prio_zero;

  always_comb begin : p_chk
    for (int unsigned i = 0; i <= NumSources; i++) begin
      chk_prio_zero[i] = idc_prio_q[i] == '0;
    end
  end

  default clocking cb_assert @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // One user of the single port per cycle.
  a_port_exclusive :
  assert property ($onehot0({sweep_q, notif_gnt, reg_gnt}));
  a_ready_not_in_sweep :
  assert property (sweep_q |-> !tgt_rd_ready_o && !reg_gnt);
  // Notifier handshake: valid held and payload stable until ready (checks the notifier).
  a_tgt_rd_stable :
  assert property (tgt_rd_valid_i && !tgt_rd_ready_o |=> tgt_rd_valid_i && $stable(tgt_rd_req_i));
  a_tgt_rd_src_legal :
  assert property (tgt_rd_valid_i |-> (notif_src != '0) && (32'(notif_src) <= NumSources));
  // Register path: request held with its payload until granted.
  a_reg_req_stable :
  assert property (reg_req_i && !reg_gnt |=> reg_req_i && $stable(
      {reg_we_i, reg_src_i, reg_wdata_i}
  ));
  a_reg_src_legal :
  assert property (reg_req_i |-> (reg_src_i != '0) && (32'(reg_src_i) <= NumSources));
  // Starvation bound: after the sweep a register access is granted within GuardCycles + 1.
  a_wait_bound :
  assert property (32'(wait_q) <= GuardCycles);
  a_guard_grants :
  assert property (guard |-> reg_gnt);
  // The IDCs never see priority 0.
  a_idc_prio_nonzero :
  assert property (chk_prio_zero == '0);
  a_known :
  assert property (!$isunknown({init_done_o, tgt_rd_ready_o, tgt_rd_rsp_valid_o, reg_gnt_o}));
  a_rsp_known :
  assert property (tgt_rd_rsp_valid_o |-> !$isunknown(tgt_rd_rsp_o));
`endif

endmodule
`default_nettype wire
