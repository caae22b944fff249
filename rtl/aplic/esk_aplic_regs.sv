`default_nettype none
// esk_aplic_regs: register access pipeline of the APLIC domain block.
//
// Function: takes one 32-bit register access at a time (domain, word offset, read or write),
// decodes it (esk_aplic_decode), reads the state of the source or source word it names, applies
// the register specification's rules (ownership, delegation, SM, WARL fields: esk_aplic_srccfg,
// esk_aplic_rdval) and answers with the read data.
// Writes become one registered operation for esk_aplic_src, a write strobe for esk_aplic_dom, or
// a target RAM access through esk_aplic_target, or an access of the IDC register port.
// Pipeline (one access in flight, no throughput target): Idle (accept and decode, registered),
// Fetch (esk_aplic_src selects the 32-source word, registered), Select (the source within the
// word and the word's ownership filter, registered), Exec (rules, read value, operation;
// registered), then Ram (target access, waits for the grant) and RamData (read data) or CfgOp
// (the sourcecfg operation after its target clear), or Idc and IdcData (IDC access), and Rsp
// (acc_rsp_valid_o). A read takes 5 cycles, a target read 7 or more, an IDC access 7 or more.
// Handshakes: acc valid/ready (ready only in Idle), one acc_rsp_valid_o pulse per access; idc
// valid/ready with the response one cycle after acceptance. Operation registers are applied in
// the Rsp cycle, so the next access sees their effect. src_cfg_wr_valid_o pulses with every
// taken sourcecfg write and in the cycle after every target RAM write of the register path.
module esk_aplic_regs #(
    parameter  esk_pkg::esk_cfg_t Cfg        = esk_pkg::EskCfgTensorArray,
    // Derived, do not override.
    localparam int unsigned       NumSources = Cfg.NumSources,
    localparam int unsigned       NumDomains = Cfg.NumDomains,
    localparam int unsigned       SrcW       = esk_pkg::src_w(Cfg),
    localparam int unsigned       DomW       = esk_pkg::dom_w(Cfg),
    localparam int unsigned       NumWords   = (NumSources + 32) / 32,
    localparam int unsigned       WordW      = esk_pkg::bits_for(NumWords),
    localparam int unsigned       HartIdxW   = esk_pkg::HartIndexW,
    localparam int unsigned       EiidW      = esk_pkg::EiidW,
    localparam int unsigned       IdcW       = esk_pkg::idc_hart_w(Cfg)
) (
    input  logic                                                  clk_i,
    // Also read by the assertions' disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Register access from the AXI front end (acc_off_i: byte offset bits 14:2)
    input  logic                                                  acc_valid_i,
    output logic                                                  acc_ready_o,
    input  logic                   [      DomW-1:0]               acc_dom_i,
    input  logic                                                  acc_we_i,
    input  logic                   [          12:0]               acc_off_i,
    input  logic                   [          31:0]               acc_wdata_i,
    output logic                                                  acc_rsp_valid_o,
    output logic                   [          31:0]               acc_rsp_rdata_o,
    // Per-source state read port (esk_aplic_src), data in the cycle after rd_en
    output logic                                                  src_rd_en_o,
    output logic                   [     WordW-1:0]               src_rd_word_o,
    input  logic                   [          31:0][    DomW-1:0] src_rd_owner_i,
    input  esk_pkg::esk_sm_e       [          31:0]               src_rd_sm_i,
    input  logic                   [          31:0]               src_rd_pending_i,
    input  logic                   [          31:0]               src_rd_enable_i,
    input  logic                   [          31:0]               src_rd_rect_i,
    // Per-source operation (esk_aplic_src), registered
    output logic                                                  op_set_ip_o,
    output logic                                                  op_clr_ip_o,
    output logic                                                  op_set_ie_o,
    output logic                                                  op_clr_ie_o,
    output logic                                                  op_cfg_o,
    output logic                   [      DomW-1:0]               op_dom_o,
    output logic                   [  NumWords-1:0]               op_word_sel_o,
    output logic                   [          31:0]               op_mask_o,
    output logic                   [      DomW-1:0]               op_owner_o,
    output esk_pkg::esk_sm_e                                      op_sm_o,
    output logic                                                  op_clr_pending_o,
    output logic                                                  op_clr_enable_o,
    output logic                                                  op_chg_o,
    // Domain register writes (esk_aplic_dom), registered, and the values read back
    output logic                                                  dom_wr_domaincfg_o,
    output logic                                                  dom_wr_mmsiaddrcfg_o,
    output logic                                                  dom_wr_mmsiaddrcfgh_o,
    output logic                                                  dom_wr_smsiaddrcfg_o,
    output logic                                                  dom_wr_smsiaddrcfgh_o,
    output logic                                                  dom_wr_genmsi_o,
    output logic                   [      DomW-1:0]               dom_wr_dom_o,
    output logic                   [          31:0]               dom_wr_data_o,
    input  logic                   [NumDomains-1:0]               dom_ie_i,
    input  logic                   [NumDomains-1:0]               dom_dm_i,
    input  esk_pkg::msi_addr_cfg_t                                msi_addr_cfg_i,
    input  logic                                                  msi_lock_i,
    input  logic                   [NumDomains-1:0]               genmsi_busy_i,
    input  logic                   [NumDomains-1:0][HartIdxW-1:0] genmsi_hart_i,
    input  logic                   [NumDomains-1:0][   EiidW-1:0] genmsi_eiid_i,
    // Target RAM access (esk_aplic_target)
    output logic                                                  ram_req_o,
    output logic                                                  ram_we_o,
    output logic                   [      SrcW-1:0]               ram_src_o,
    output logic                   [          31:0]               ram_wdata_o,
    input  logic                                                  ram_gnt_i,
    input  logic                   [          31:0]               ram_rdata_i,
    // IDC register access: the IDC of hart index idc_idc_o in domain idc_dom_o, register word
    // idc_word_o (byte offset bits 4:2); the read data one cycle after acceptance
    output logic                                                  idc_valid_o,
    input  logic                                                  idc_ready_i,
    output logic                   [      DomW-1:0]               idc_dom_o,
    output logic                   [      IdcW-1:0]               idc_idc_o,
    output logic                   [           2:0]               idc_word_o,
    output logic                                                  idc_we_o,
    output logic                   [          31:0]               idc_wdata_o,
    input  logic                                                  idc_rsp_valid_i,
    input  logic                   [          31:0]               idc_rsp_rdata_i,
    // Configuration-change pulse to the notifier
    output logic                                                  src_cfg_wr_valid_o,
    output logic                   [      SrcW-1:0]               src_cfg_wr_src_o,
    // Status
    output logic                                                  idle_o
);

  import esk_pkg::*;

  // ---------------------------------------------------------------------------------------------
  // Register decode (esk_aplic_decode)
  // ---------------------------------------------------------------------------------------------
  // IDC structures: hart index bits of the word offset, and the registers that exist.
  localparam int unsigned IdcHartLsb = 3;
  localparam logic [7:0] IdcWords = 8'b1100_0111;  // idelivery, iforce, ithreshold, topi, claimi

  // The configuration reads only its domain and IDC fields here.
  /* verilator lint_off UNUSEDSIGNAL */
  // [d][h]: hart index h is an IDC hart (below NumIdcHarts) in the hart set of domain d.
  function automatic logic [MaxDomains-1:0][MaxHarts-1:0] idc_table(esk_cfg_t cfg);
    logic [MaxDomains-1:0][MaxHarts-1:0] t;
    t = '0;
    for (int unsigned d = 0; d < cfg.NumDomains; d++) begin
      for (int unsigned h = 0; h < cfg.NumIdcHarts; h++) begin
        t[d][h] = cfg.DomainHarts[d][h];
      end
    end
    return t;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  localparam logic [MaxDomains-1:0][MaxHarts-1:0] IsIdcHart = idc_table(Cfg);

  // ---------------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [3:0] {
    StIdle,     // ready; the accepted access is decoded into the access registers
    StFetch,    // esk_aplic_src registers the 32-source word
    StSelect,   // the source within the word, the word's ownership filter
    StExec,     // rules, read value, operation
    StRam,      // target RAM access waits for its grant
    StRamData,  // target read data
    StCfgOp,    // sourcecfg operation after its target clear
    StIdc,      // IDC access waits for its ready
    StIdcData,  // IDC response
    StRsp       // response; operations are applied in this cycle
  } state_e;

  state_e                    state_d;
  state_e                    state_q;
  // Access registers (Idle): datapath, loaded at the accept
  logic           [DomW-1:0] dom_q;
  logic                      we_q;
  esk_aplic_reg_e            cls_q;
  // Source number, word index k of a word register, or {hart index, register word} of an IDC.
  logic           [     9:0] idx_q;
  logic                      ok_q;  // source number or word index in range
  logic           [    31:0] wdata_q;
  // Select registers: datapath, loaded in Select
  logic           [DomW-1:0] sel_owner_q;
  esk_sm_e                   sel_sm_q;
  logic           [    31:0] view_q;
  // Exec outputs
  logic           [    31:0] rdata_q;
  logic                      ram_we_q;
  logic           [    31:0] ram_wdata_q;

  logic                      accept;
  esk_aplic_reg_e            acc_cls;
  logic           [     9:0] acc_idx;
  logic                      acc_ok;

  assign acc_ready_o = state_q == StIdle;
  assign accept      = acc_valid_i & acc_ready_o;

  esk_aplic_decode #(
      .Cfg      (Cfg),
      .IsIdcHart(IsIdcHart)
  ) i_decode (
      .dom_i  (acc_dom_i),
      .off_i  (acc_off_i),
      .wdata_i(acc_wdata_i),
      .reg_o  (acc_cls),
      .idx_o  (acc_idx),
      .ok_o   (acc_ok)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_acc_ctrl_reg
    if (!rst_ni) begin
      state_q <= StIdle;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk_i) begin : p_acc_reg
    if (accept) begin
      dom_q   <= acc_dom_i;
      we_q    <= acc_we_i;
      cls_q   <= acc_cls;
      idx_q   <= acc_idx;
      ok_q    <= acc_ok;
      wdata_q <= acc_wdata_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Fetch and Select
  // ---------------------------------------------------------------------------------------------
  logic [31:0] vis;  // the word's sources owned by the access's domain and active
  logic [31:0] view_d;

  assign src_rd_en_o   = state_q == StFetch;
  assign src_rd_word_o = aplic_reg_is_word(cls_q) ? idx_q[WordW-1:0] : idx_q[5+:WordW];

  always_comb begin : p_select
    for (int unsigned j = 0; j < 32; j++) begin
      vis[j] = (src_rd_owner_i[j] == dom_q) & (src_rd_sm_i[j] != SmInactive);
    end
    unique case (cls_q)
      RegSetip:   view_d = src_rd_pending_i & vis;
      RegInClrip: view_d = src_rd_rect_i & vis;
      RegSetie:   view_d = src_rd_enable_i & vis;
      default:    view_d = '0;
    endcase
  end

  always_ff @(posedge clk_i) begin : p_select_reg
    if (state_q == StSelect) begin
      sel_owner_q <= src_rd_owner_i[idx_q[4:0]];
      sel_sm_q    <= src_rd_sm_i[idx_q[4:0]];
      view_q      <= view_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Exec: sourcecfg rules (esk_aplic_srccfg)
  // ---------------------------------------------------------------------------------------------
  logic               owned;  // the access's domain owns the source
  logic               visible;  // owned and active: target and enables are accessible
  logic    [    31:0] srccfg_value;
  logic               cfg_taken;  // sourcecfg write taken (lifts the route-check mask)
  logic               cfg_clr_tgt;  // delegation change or change to Inactive: target cleared
  logic    [DomW-1:0] cfg_owner;
  esk_sm_e            cfg_sm;
  logic               cfg_clr_pending;
  logic               cfg_clr_enable;
  logic               cfg_chg;

  esk_aplic_srccfg #(
      .Cfg(Cfg)
  ) i_srccfg (
      .dom_i        (dom_q),
      .wdata_i      (wdata_q),
      .src_ok_i     (ok_q),
      .owner_i      (sel_owner_q),
      .sm_i         (sel_sm_q),
      .rdata_o      (srccfg_value),
      .owned_o      (owned),
      .taken_o      (cfg_taken),
      .clr_target_o (cfg_clr_tgt),
      .owner_o      (cfg_owner),
      .sm_o         (cfg_sm),
      .clr_pending_o(cfg_clr_pending),
      .clr_enable_o (cfg_clr_enable),
      .chg_o        (cfg_chg)
  );

  assign visible = ok_q & owned & (sel_sm_q != SmInactive);

  // ---------------------------------------------------------------------------------------------
  // Exec: read values of the registers outside the target RAM, the stored target form
  // (esk_aplic_rdval)
  // ---------------------------------------------------------------------------------------------
  logic [31:0] read_value;
  logic [31:0] target_value;
  logic [31:0] ram_view;

  esk_aplic_rdval #(
      .Cfg(Cfg)
  ) i_rdval (
      .reg_i         (cls_q),
      .dom_i         (dom_q),
      .ok_i          (ok_q),
      .wdata_i       (wdata_q),
      .word_view_i   (view_q),
      .srccfg_i      (srccfg_value),
      .dom_ie_i      (dom_ie_i),
      .dom_dm_i      (dom_dm_i),
      .msi_addr_cfg_i(msi_addr_cfg_i),
      .msi_lock_i    (msi_lock_i),
      .genmsi_busy_i (genmsi_busy_i),
      .genmsi_hart_i (genmsi_hart_i),
      .genmsi_eiid_i (genmsi_eiid_i),
      .rdata_o       (read_value),
      .target_o      (target_value),
      .ram_rdata_i   (ram_rdata_i),
      .ram_view_o    (ram_view)
  );

  // ---------------------------------------------------------------------------------------------
  // Exec: next state and the registered operations
  // ---------------------------------------------------------------------------------------------
  logic                   op_set_ip_d;
  logic                   op_clr_ip_d;
  logic                   op_set_ie_d;
  logic                   op_clr_ie_d;
  logic                   op_cfg_d;
  logic                   op_set_ip_q;
  logic                   op_clr_ip_q;
  logic                   op_set_ie_q;
  logic                   op_clr_ie_q;
  logic                   op_cfg_q;
  logic    [NumWords-1:0] op_word_sel_d;
  logic    [NumWords-1:0] op_word_sel_q;
  logic    [        31:0] op_mask_d;
  logic    [        31:0] op_mask_q;
  logic    [    DomW-1:0] op_owner_q;
  esk_sm_e                op_sm_q;
  logic                   op_clr_pending_q;
  logic                   op_clr_enable_q;
  logic                   op_chg_q;
  logic    [         5:0] dom_wr_d;  // domaincfg, mmsi, mmsih, smsi, smsih, genmsi
  logic    [         5:0] dom_wr_q;
  logic                   cfg_wr_d;
  logic                   cfg_wr_q;
  logic                   exec;
  logic                   exec_wr;

  assign exec    = state_q == StExec;
  assign exec_wr = exec & we_q;

  always_comb begin : p_state_next
    state_d = state_q;
    unique case (state_q)
      StIdle:    if (accept) state_d = StFetch;
      StFetch:   state_d = StSelect;
      StSelect:  state_d = StExec;
      StExec: begin
        state_d = StRsp;
        if (cls_q == RegTarget && visible) begin
          state_d = StRam;
        end
        if (cls_q == RegSourcecfg && we_q && cfg_taken && cfg_clr_tgt) begin
          state_d = StRam;
        end
        if (cls_q == RegIdc && ok_q) begin
          state_d = StIdc;
        end
      end
      StIdc:     if (idc_ready_i) state_d = StIdcData;
      StIdcData: if (idc_rsp_valid_i) state_d = StRsp;
      StRam: begin
        if (ram_gnt_i) begin
          state_d = StRsp;
          if (!ram_we_q) begin
            state_d = StRamData;
          end else if (cls_q == RegSourcecfg) begin
            state_d = StCfgOp;
          end
        end
      end
      StRamData: state_d = StRsp;
      StCfgOp:   state_d = StRsp;
      StRsp:     state_d = StIdle;
      default:   state_d = StIdle;
    endcase
  end

  always_comb begin : p_op_next
    op_set_ip_d   = exec_wr & ok_q & ((cls_q == RegSetip) | (cls_q == RegSetipnum) |
                                      (cls_q == RegSetipnumLe) | (cls_q == RegSetipnumBe));
    op_clr_ip_d = exec_wr & ok_q & ((cls_q == RegInClrip) | (cls_q == RegClripnum));
    op_set_ie_d = exec_wr & ok_q & ((cls_q == RegSetie) | (cls_q == RegSetienum));
    op_clr_ie_d = exec_wr & ok_q & ((cls_q == RegClrie) | (cls_q == RegClrienum));
    op_cfg_d = (exec_wr & (cls_q == RegSourcecfg) & cfg_taken & ~cfg_clr_tgt) |
        (state_q == StCfgOp);
    op_word_sel_d = '0;
    op_mask_d = '0;
    if (aplic_reg_is_word(cls_q)) begin
      op_word_sel_d[idx_q[WordW-1:0]] = 1'b1;
      op_mask_d                       = wdata_q;
    end else begin
      op_word_sel_d[idx_q[5+:WordW]] = 1'b1;
      op_mask_d[idx_q[4:0]]          = 1'b1;
    end
  end

  always_comb begin : p_dom_wr_next
    dom_wr_d    = '0;
    dom_wr_d[0] = exec_wr & (cls_q == RegDomaincfg);
    dom_wr_d[1] = exec_wr & (cls_q == RegMmsiaddrcfg);
    dom_wr_d[2] = exec_wr & (cls_q == RegMmsiaddrcfgh);
    dom_wr_d[3] = exec_wr & (cls_q == RegSmsiaddrcfg);
    dom_wr_d[4] = exec_wr & (cls_q == RegSmsiaddrcfgh);
    dom_wr_d[5] = exec_wr & (cls_q == RegGenmsi);
  end

  // Notifier pulse: the sourcecfg operation, or the cycle after a target RAM write.
  assign cfg_wr_d = op_cfg_d | ((state_q == StRam) & ram_gnt_i & ram_we_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_op_ctrl_reg
    if (!rst_ni) begin
      op_set_ip_q <= 1'b0;
      op_clr_ip_q <= 1'b0;
      op_set_ie_q <= 1'b0;
      op_clr_ie_q <= 1'b0;
      op_cfg_q    <= 1'b0;
      dom_wr_q    <= '0;
      cfg_wr_q    <= 1'b0;
    end else begin
      op_set_ip_q <= op_set_ip_d;
      op_clr_ip_q <= op_clr_ip_d;
      op_set_ie_q <= op_set_ie_d;
      op_clr_ie_q <= op_clr_ie_d;
      op_cfg_q    <= op_cfg_d;
      dom_wr_q    <= dom_wr_d;
      cfg_wr_q    <= cfg_wr_d;
    end
  end

  // Operation payload and RAM access: datapath, loaded in Exec and held until used.
  always_ff @(posedge clk_i) begin : p_exec_reg
    if (exec) begin
      op_word_sel_q    <= op_word_sel_d;
      op_mask_q        <= op_mask_d;
      op_owner_q       <= cfg_owner;
      op_sm_q          <= cfg_sm;
      op_clr_pending_q <= cfg_clr_pending;
      op_clr_enable_q  <= cfg_clr_enable;
      op_chg_q         <= cfg_chg;
      ram_we_q         <= we_q;
      ram_wdata_q      <= (cls_q == RegTarget) ? target_value : '0;
    end
  end

  always_ff @(posedge clk_i) begin : p_rdata_reg
    if (exec) begin
      rdata_q <= read_value;
    end else if (state_q == StRamData) begin
      rdata_q <= ram_view;
    end else if (state_q == StIdcData && idc_rsp_valid_i) begin
      rdata_q <= idc_rsp_rdata_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------------
  assign acc_rsp_valid_o       = state_q == StRsp;
  assign acc_rsp_rdata_o       = rdata_q;
  assign op_set_ip_o           = op_set_ip_q;
  assign op_clr_ip_o           = op_clr_ip_q;
  assign op_set_ie_o           = op_set_ie_q;
  assign op_clr_ie_o           = op_clr_ie_q;
  assign op_cfg_o              = op_cfg_q;
  assign op_dom_o              = dom_q;
  assign op_word_sel_o         = op_word_sel_q;
  assign op_mask_o             = op_mask_q;
  assign op_owner_o            = op_owner_q;
  assign op_sm_o               = op_sm_q;
  assign op_clr_pending_o      = op_clr_pending_q;
  assign op_clr_enable_o       = op_clr_enable_q;
  assign op_chg_o              = op_chg_q;
  assign dom_wr_domaincfg_o    = dom_wr_q[0];
  assign dom_wr_mmsiaddrcfg_o  = dom_wr_q[1];
  assign dom_wr_mmsiaddrcfgh_o = dom_wr_q[2];
  assign dom_wr_smsiaddrcfg_o  = dom_wr_q[3];
  assign dom_wr_smsiaddrcfgh_o = dom_wr_q[4];
  assign dom_wr_genmsi_o       = dom_wr_q[5];
  assign dom_wr_dom_o          = dom_q;
  assign dom_wr_data_o         = wdata_q;
  assign ram_req_o             = state_q == StRam;
  assign ram_we_o              = ram_we_q;
  assign ram_src_o             = SrcW'(idx_q);
  assign ram_wdata_o           = ram_wdata_q;
  assign idc_valid_o           = state_q == StIdc;
  assign idc_dom_o             = dom_q;
  assign idc_idc_o             = idx_q[IdcHartLsb+:IdcW];
  assign idc_word_o            = idx_q[2:0];
  assign idc_we_o              = we_q;
  assign idc_wdata_o           = wdata_q;
  assign src_cfg_wr_valid_o    = cfg_wr_q;
  assign src_cfg_wr_src_o      = SrcW'(idx_q);
  assign idle_o                = state_q == StIdle;

  localparam string CfgError = esk_pkg::cfg_error(Cfg);

  initial begin : p_param_check
    if (CfgError != "") begin
      $fatal(1, "esk_aplic_regs %m: illegal configuration: %s", CfgError);
    end
    if (NumWords > 32) begin
      $fatal(1, "esk_aplic_regs %m: at most 1023 sources (32 words of 32)");
    end
  end

`ifndef SYNTHESIS
  default clocking cb_assert @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_acc_stable :
  assert property (acc_valid_i && !acc_ready_o |=> acc_valid_i && $stable(
      {acc_dom_i, acc_we_i, acc_off_i, acc_wdata_i}
  ));
  a_acc_dom_legal :
  assert property (acc_valid_i |-> 32'(acc_dom_i) < NumDomains);
  // The operation registers are applied while the response is given, never later.
  a_op_in_rsp :
  assert property ((op_set_ip_q | op_clr_ip_q | op_set_ie_q | op_clr_ie_q | op_cfg_q |
                    (dom_wr_q != '0)) |-> state_q == StRsp);
  a_ram_src_legal :
  assert property (ram_req_o |-> ok_q && (idx_q != '0));
  a_one_rsp_per_access :
  assert property (acc_rsp_valid_o |=> !acc_rsp_valid_o);
  // IDC port: valid held and payload stable until ready; the response comes exactly one cycle
  // after acceptance and at no other time; only IDC harts of the access's domain are named.
  a_idc_stable :
  assert property (idc_valid_o && !idc_ready_i |=> idc_valid_o && $stable(
      {idc_dom_o, idc_idc_o, idc_word_o, idc_we_o, idc_wdata_o}
  ));
  a_idc_rsp_timing :
  assert property (idc_valid_o && idc_ready_i |=> idc_rsp_valid_i);
  a_idc_rsp_expected :
  assert property (idc_rsp_valid_i |-> state_q == StIdcData);
  a_idc_hart_legal :
  assert property (idc_valid_o |-> (32'(idc_idc_o) < Cfg.NumIdcHarts) &&
                   IsIdcHart[DomIdxW'(idc_dom_o)][5'(idc_idc_o)] && IdcWords[idc_word_o]);
  a_known :
  assert property (!$isunknown(
      {
        acc_ready_o,
        acc_rsp_valid_o,
        op_set_ip_o,
        op_clr_ip_o,
        op_set_ie_o,
        op_clr_ie_o,
        op_cfg_o,
        dom_wr_q,
        ram_req_o,
        idc_valid_o,
        src_cfg_wr_valid_o,
        idle_o,
        state_q
      }
  ));
  a_rsp_known :
  assert property (acc_rsp_valid_o |-> !$isunknown(acc_rsp_rdata_o));
  a_idc_known :
  assert property (idc_valid_o |-> !$isunknown(
      {idc_dom_o, idc_idc_o, idc_word_o, idc_we_o, idc_wdata_o}
  ));
`endif

endmodule
`default_nettype wire
