`default_nettype none
// esk_aplic_dom: per-domain registers of the APLIC domain block.
//
// Function: domaincfg IE and DM of every domain; the root's four msiaddrcfg registers with the
// lock bit L; genmsi of every domain (hart index, EIID, Busy) and the genmsi request port. The
// write rules are applied here: DM is writable only in a domain that can run in direct mode (an
// IDC hart in its hart set) and reads 1 elsewhere; msiaddrcfg writes are taken in the root only
// and only while L is clear; a genmsi write is taken only while Busy is clear and DM is 1.
// Latency: a write strobe (wr_*_i, driven from a register by esk_aplic_regs) in cycle t changes
// the registers at the end of cycle t; dom_cfg_wr_o pulses in cycle t for a taken domaincfg
// write (its domain) or a taken msiaddrcfg write (every domain). dom_ie_nxt_o/dom_dm_nxt_o are
// the values after the current cycle, for the eligibility registers.
// Handshakes: genmsi valid/ready to the notifier; the payload is held until ready. A taken
// write queues the request of its domain; requests of several domains leave lowest domain first.
// Busy stays set from the write until genmsi_done_i of the domain.
module esk_aplic_dom #(
    parameter  esk_pkg::esk_cfg_t Cfg          = esk_pkg::EskCfgTensorArray,
    parameter  type               genmsi_req_t = logic,
    // Derived, do not override.
    localparam int unsigned       NumDomains   = Cfg.NumDomains,
    localparam int unsigned       DomW         = esk_pkg::dom_w(Cfg),
    localparam int unsigned       HartIdxW     = esk_pkg::HartIndexW,
    localparam int unsigned       EiidW        = esk_pkg::EiidW
) (
    input  logic                                                  clk_i,
    // Also read by the assertions' disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Write strobes from the register path, one at most per cycle
    input  logic                                                  wr_domaincfg_i,
    input  logic                                                  wr_mmsiaddrcfg_i,
    input  logic                                                  wr_mmsiaddrcfgh_i,
    input  logic                                                  wr_smsiaddrcfg_i,
    input  logic                                                  wr_smsiaddrcfgh_i,
    input  logic                                                  wr_genmsi_i,
    input  logic                   [      DomW-1:0]               wr_dom_i,
    input  logic                   [          31:0]               wr_data_i,
    // Register values
    output logic                   [NumDomains-1:0]               dom_ie_o,
    output logic                   [NumDomains-1:0]               dom_dm_o,
    output logic                   [NumDomains-1:0]               dom_ie_nxt_o,
    output logic                   [NumDomains-1:0]               dom_dm_nxt_o,
    output esk_pkg::msi_addr_cfg_t                                msi_addr_cfg_o,
    output logic                                                  msi_lock_o,
    output logic                   [NumDomains-1:0]               genmsi_busy_o,
    output logic                   [NumDomains-1:0][HartIdxW-1:0] genmsi_hart_o,
    output logic                   [NumDomains-1:0][   EiidW-1:0] genmsi_eiid_o,
    // Configuration-change pulse to the notifier
    output logic                   [NumDomains-1:0]               dom_cfg_wr_o,
    // genmsi to the notifier
    output genmsi_req_t                                           genmsi_req_o,
    output logic                                                  genmsi_valid_o,
    input  logic                                                  genmsi_ready_i,
    input  logic                   [NumDomains-1:0]               genmsi_done_i
);

  import esk_pkg::*;

  // domaincfg and mmsiaddrcfgh/smsiaddrcfgh field positions (register specification).
  localparam int unsigned DomcfgIeBit = 8;
  localparam int unsigned DomcfgDmBit = 2;
  localparam int unsigned MsiLockBit = 31;
  localparam int unsigned GenmsiHartLsb = 18;

  // The configuration reads only its domain and IDC fields here.
  /* verilator lint_off UNUSEDSIGNAL */
  // [d]: domain d can run in direct mode (one of the harts 0..NumIdcHarts-1 is in its hart set).
  function automatic logic [NumDomains-1:0] direct_capable(esk_cfg_t cfg);
    logic [NumDomains-1:0] t;
    t = '0;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      for (int unsigned h = 0; h < cfg.NumIdcHarts; h++) begin
        t[d] = t[d] | cfg.DomainHarts[d][h];
      end
    end
    return t;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  localparam logic [NumDomains-1:0] CanDirect = direct_capable(Cfg);

  logic          [NumDomains-1:0]                 ie_d;
  logic          [NumDomains-1:0]                 ie_q;
  logic          [NumDomains-1:0]                 dm_d;
  logic          [NumDomains-1:0]                 dm_q;
  msi_addr_cfg_t                                  addr_cfg_d;
  msi_addr_cfg_t                                  addr_cfg_q;
  logic                                           lock_d;
  logic                                           lock_q;
  logic          [NumDomains-1:0]                 busy_d;
  logic          [NumDomains-1:0]                 busy_q;
  logic          [NumDomains-1:0]                 queued_d;  // written, not yet handed over
  logic          [NumDomains-1:0]                 queued_q;
  logic          [NumDomains-1:0][HartIndexW-1:0] hart_d;
  logic          [NumDomains-1:0][HartIndexW-1:0] hart_q;
  logic          [NumDomains-1:0][     EiidW-1:0] eiid_d;
  logic          [NumDomains-1:0][     EiidW-1:0] eiid_q;
  logic                                           out_valid_d;
  logic                                           out_valid_q;
  logic          [      DomW-1:0]                 out_dom_d;
  logic          [      DomW-1:0]                 out_dom_q;
  logic                                           msi_wr_taken;
  logic                                           genmsi_taken;
  logic                                           out_accept;

  // msiaddrcfg registers exist in the root only and freeze when L is set.
  assign msi_wr_taken = (wr_mmsiaddrcfg_i | wr_mmsiaddrcfgh_i | wr_smsiaddrcfg_i |
                         wr_smsiaddrcfgh_i) & (wr_dom_i == '0) & ~lock_q;
  assign genmsi_taken = wr_genmsi_i & ~busy_q[wr_dom_i] & dm_q[wr_dom_i];
  assign out_accept = out_valid_q & genmsi_ready_i;

  always_comb begin : p_domaincfg_next
    ie_d = ie_q;
    dm_d = dm_q;
    if (wr_domaincfg_i) begin
      ie_d[wr_dom_i] = wr_data_i[DomcfgIeBit];
      dm_d[wr_dom_i] = wr_data_i[DomcfgDmBit] | ~CanDirect[wr_dom_i];
    end
  end

  always_comb begin : p_msiaddrcfg_next
    addr_cfg_d = addr_cfg_q;
    lock_d     = lock_q;
    if (msi_wr_taken && wr_mmsiaddrcfg_i) begin
      addr_cfg_d.m_ppn[31:0] = wr_data_i;
    end
    if (msi_wr_taken && wr_mmsiaddrcfgh_i) begin
      lock_d                  = wr_data_i[MsiLockBit];
      addr_cfg_d.hhxs         = wr_data_i[28:24];
      addr_cfg_d.m_lhxs       = wr_data_i[22:20];
      addr_cfg_d.hhxw         = wr_data_i[18:16];
      addr_cfg_d.lhxw         = wr_data_i[15:12];
      addr_cfg_d.m_ppn[43:32] = wr_data_i[11:0];
    end
    if (msi_wr_taken && wr_smsiaddrcfg_i) begin
      addr_cfg_d.s_ppn[31:0] = wr_data_i;
    end
    if (msi_wr_taken && wr_smsiaddrcfgh_i) begin
      addr_cfg_d.s_lhxs       = wr_data_i[22:20];
      addr_cfg_d.s_ppn[43:32] = wr_data_i[11:0];
    end
  end

  always_comb begin : p_genmsi_next
    busy_d   = busy_q & ~genmsi_done_i;
    queued_d = queued_q;
    hart_d   = hart_q;
    eiid_d   = eiid_q;
    if (out_accept) begin
      queued_d[out_dom_q] = 1'b0;
    end
    if (genmsi_taken) begin
      busy_d[wr_dom_i]   = 1'b1;
      queued_d[wr_dom_i] = 1'b1;
      hart_d[wr_dom_i]   = wr_data_i[GenmsiHartLsb+:HartIndexW];
      eiid_d[wr_dom_i]   = wr_data_i[EiidW-1:0];
    end
  end

  // Output register of the genmsi port: once valid, the domain and its payload stay until
  // ready. The next queued domain (lowest index first) is loaded in the cycle after.
  always_comb begin : p_genmsi_out_next
    out_valid_d = out_valid_q & ~out_accept;
    out_dom_d   = out_dom_q;
    if (!out_valid_q) begin
      for (int d = NumDomains - 1; d >= 0; d--) begin
        if (queued_q[d]) begin
          out_valid_d = 1'b1;
          out_dom_d   = DomW'(d);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ctrl_reg
    if (!rst_ni) begin
      ie_q        <= '0;
      dm_q        <= ~CanDirect;
      addr_cfg_q  <= '0;
      lock_q      <= 1'b0;
      busy_q      <= '0;
      queued_q    <= '0;
      out_valid_q <= 1'b0;
      out_dom_q   <= '0;
    end else begin
      ie_q        <= ie_d;
      dm_q        <= dm_d;
      addr_cfg_q  <= addr_cfg_d;
      lock_q      <= lock_d;
      busy_q      <= busy_d;
      queued_q    <= queued_d;
      out_valid_q <= out_valid_d;
      out_dom_q   <= out_dom_d;
    end
  end

  // genmsi Hart Index and EIID: datapath, written only with a taken write. They read back from
  // reset as zero (the register specification's reset value), so they are reset as well.
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_genmsi_data_reg
    if (!rst_ni) begin
      hart_q <= '0;
      eiid_q <= '0;
    end else if (genmsi_taken) begin
      hart_q <= hart_d;
      eiid_q <= eiid_d;
    end
  end

  always_comb begin : p_cfg_wr_pulse
    dom_cfg_wr_o = '0;
    if (wr_domaincfg_i) begin
      dom_cfg_wr_o[wr_dom_i] = 1'b1;
    end
    if (msi_wr_taken) begin
      dom_cfg_wr_o = '1;
    end
  end

  always_comb begin : p_genmsi_req
    genmsi_req_o            = '0;
    genmsi_req_o.dom        = out_dom_q;
    genmsi_req_o.hart_index = hart_q[out_dom_q];
    genmsi_req_o.eiid       = eiid_q[out_dom_q];
  end

  assign genmsi_valid_o = out_valid_q;
  assign dom_ie_o       = ie_q;
  assign dom_dm_o       = dm_q;
  assign dom_ie_nxt_o   = ie_d;
  assign dom_dm_nxt_o   = dm_d;
  assign msi_addr_cfg_o = addr_cfg_q;
  assign msi_lock_o     = lock_q;
  assign genmsi_busy_o  = busy_q;
  assign genmsi_hart_o  = hart_q;
  assign genmsi_eiid_o  = eiid_q;

  localparam string CfgError = esk_pkg::cfg_error(Cfg);

  initial begin : p_param_check
    if (CfgError != "") begin
      $fatal(1, "esk_aplic_dom %m: illegal configuration: %s", CfgError);
    end
    if ($bits(
            genmsi_req_o.dom
        ) != DomW || $bits(
            genmsi_req_o.hart_index
        ) != HartIndexW || $bits(
            genmsi_req_o.eiid
        ) != EiidW) begin
      $fatal(1, "esk_aplic_dom %m: genmsi_req_t does not match the configuration");
    end
  end

`ifndef SYNTHESIS
  default clocking cb_assert @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_wr_onehot0 :
  assert property ($onehot0(
      {
        wr_domaincfg_i,
        wr_mmsiaddrcfg_i,
        wr_mmsiaddrcfgh_i,
        wr_smsiaddrcfg_i,
        wr_smsiaddrcfgh_i,
        wr_genmsi_i
      }
  ));
  a_wr_dom_legal :
  assert property ((wr_domaincfg_i | wr_mmsiaddrcfg_i | wr_mmsiaddrcfgh_i | wr_smsiaddrcfg_i |
                    wr_smsiaddrcfgh_i | wr_genmsi_i) |-> 32'(wr_dom_i) < NumDomains);
  // genmsi port: valid held and payload stable until ready.
  a_genmsi_stable :
  assert property (genmsi_valid_o && !genmsi_ready_i |=> genmsi_valid_o && $stable(genmsi_req_o));
  // A request is queued only while Busy; done comes only after the request was handed over.
  a_queued_busy :
  assert property ((queued_q & ~busy_q) == '0);
  a_done_after_handover :
  assert property ((genmsi_done_i & ~(busy_q & ~queued_q)) == '0);
  a_out_queued :
  assert property (out_valid_q |-> queued_q[out_dom_q]);
  // DM is read-only 1 in a domain that cannot run in direct mode.
  a_dm_read_only :
  assert property ((~dm_q & ~CanDirect) == '0);
  // A locked configuration never changes.
  a_lock_holds :
  assert property (lock_q |=> lock_q && $stable(addr_cfg_q));
  a_known :
  assert property (!$isunknown(
      {
        dom_ie_o,
        dom_dm_o,
        msi_addr_cfg_o,
        msi_lock_o,
        genmsi_busy_o,
        dom_cfg_wr_o,
        genmsi_valid_o,
        genmsi_hart_o,
        genmsi_eiid_o
      }
  ));
  a_req_known :
  assert property (genmsi_valid_o |-> !$isunknown(genmsi_req_o));
`endif

endmodule
`default_nettype wire
