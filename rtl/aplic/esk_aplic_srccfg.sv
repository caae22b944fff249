`default_nettype none
// esk_aplic_srccfg: sourcecfg rules of the APLIC domain block.
//
// Function: from the access's domain, the written value and the source's owner and SM, the
// sourcecfg value the domain reads and the decision for a write, by the rules below (register
// specification, section "Interpretations"). The domain tree enters as constant tables
// computed at elaboration from DomainParent: ancestor relation, next domain on the path down to
// a descendant, number of children, k-th child, child index.
// Read: the owner reads D = 0 and the SM; a domain on the delegation chain above the owner reads
// D = 1 and the child index of the next domain on the chain; every other domain reads zero.
// Write: taken when the source exists and the domain is the owner or on the chain above it, and
// a D = 1 write names a child. In a domain without children a D = 1 write is taken as the value
// 0 (SM Inactive): D is read-only zero there and the register is left 0. A D = 1 write
// naming another child than the next one on the chain, or a D = 0 write from above the owner, is
// a delegation change: new owner, SM Inactive or the written SM, pending, enable and target
// cleared. A D = 0 write of the owner changes the SM (reserved values 2 and 3 as Inactive),
// clears pending on a change, and clears enable and target on a change to Inactive (they do
// not reappear when the source is made active again).
// Latency: combinational (one table lookup and compare level; used in the Exec stage of
// esk_aplic_regs, from registers).
// Handshakes: none.
module esk_aplic_srccfg #(
    parameter  esk_pkg::esk_cfg_t Cfg  = esk_pkg::EskCfgTensorArray,
    // Derived, do not override.
    localparam int unsigned       DomW = esk_pkg::dom_w(Cfg)
) (
    // The access
    input  logic             [DomW-1:0] dom_i,
    input  logic             [    31:0] wdata_i,
    input  logic                        src_ok_i,       // source number 1..NumSources
    // The source's state
    input  logic             [DomW-1:0] owner_i,
    input  esk_pkg::esk_sm_e            sm_i,
    // Read value and ownership
    output logic             [    31:0] rdata_o,
    output logic                        owned_o,
    // Write decision
    output logic                        taken_o,
    output logic                        clr_target_o,   // the target is cleared first
    output logic             [DomW-1:0] owner_o,
    output esk_pkg::esk_sm_e            sm_o,
    output logic                        clr_pending_o,
    output logic                        clr_enable_o,
    output logic                        chg_o           // SM or owner changes
);

  import esk_pkg::*;

  localparam int unsigned MaxD = MaxDomains;
  localparam int unsigned SrccfgDBit = 10;

  // ---------------------------------------------------------------------------------------------
  // Domain tree tables (constant)
  // ---------------------------------------------------------------------------------------------
  typedef logic [MaxD-1:0][MaxD-1:0] dom_mat_t;
  typedef logic [MaxD-1:0][MaxD-1:0][DomIdxW-1:0] dom_idx_mat_t;
  typedef logic [MaxD-1:0][DomIdxW:0] dom_cnt_vec_t;
  typedef logic [MaxD-1:0][DomIdxW-1:0] dom_idx_vec_t;

  // The table functions read only the domain fields of the configuration.
  /* verilator lint_off UNUSEDSIGNAL */

  // [a][b]: domain a is a proper ancestor of domain b.
  function automatic dom_mat_t ancestor_table(esk_cfg_t cfg);
    dom_mat_t    t;
    int unsigned c;
    t = '0;
    for (int unsigned b = 1; b < cfg.NumDomains; b++) begin
      c = b;
      for (int unsigned step = 0; step < MaxD; step++) begin
        if (c != 0) begin
          c       = 32'(cfg.DomainParent[c]);
          t[c][b] = 1'b1;
        end
      end
    end
    return t;
  endfunction

  // [a][b]: for a proper ancestor a of b, the child of a on the path down to b.
  function automatic dom_idx_mat_t next_hop_table(esk_cfg_t cfg);
    dom_idx_mat_t t;
    int unsigned  c;
    t = '0;
    for (int unsigned b = 1; b < cfg.NumDomains; b++) begin
      c = b;
      for (int unsigned step = 0; step < MaxD; step++) begin
        if (c != 0) begin
          t[cfg.DomainParent[c]][b] = DomIdxW'(c);
          c                         = 32'(cfg.DomainParent[c]);
        end
      end
    end
    return t;
  endfunction

  // [a]: number of children of domain a.
  function automatic dom_cnt_vec_t num_children_table(esk_cfg_t cfg);
    dom_cnt_vec_t t;
    t = '0;
    for (int unsigned c = 1; c < cfg.NumDomains; c++) begin
      t[cfg.DomainParent[c]] = t[cfg.DomainParent[c]] + 1'b1;
    end
    return t;
  endfunction

  // [a][k]: the k-th child of domain a, children counted in increasing domain index.
  function automatic dom_idx_mat_t child_of_table(esk_cfg_t cfg);
    dom_idx_mat_t t;
    dom_cnt_vec_t n;
    t = '0;
    n = '0;
    for (int unsigned c = 1; c < cfg.NumDomains; c++) begin
      t[cfg.DomainParent[c]][n[cfg.DomainParent[c]][DomIdxW-1:0]] = DomIdxW'(c);
      n[cfg.DomainParent[c]]                                      = n[cfg.DomainParent[c]] + 1'b1;
    end
    return t;
  endfunction

  // [c]: the child index of domain c in its parent.
  function automatic dom_idx_vec_t child_index_table(esk_cfg_t cfg);
    dom_idx_vec_t t;
    dom_cnt_vec_t n;
    t = '0;
    n = '0;
    for (int unsigned c = 1; c < cfg.NumDomains; c++) begin
      t[c]                   = n[cfg.DomainParent[c]][DomIdxW-1:0];
      n[cfg.DomainParent[c]] = n[cfg.DomainParent[c]] + 1'b1;
    end
    return t;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  localparam dom_mat_t IsAncestor = ancestor_table(Cfg);
  localparam dom_idx_mat_t NextHop = next_hop_table(Cfg);
  localparam dom_cnt_vec_t NumChildren = num_children_table(Cfg);
  localparam dom_idx_mat_t ChildOf = child_of_table(Cfg);
  localparam dom_idx_vec_t ChildIndex = child_index_table(Cfg);

  // ---------------------------------------------------------------------------------------------
  // Rules
  // ---------------------------------------------------------------------------------------------
  logic    [DomIdxW-1:0] dom_x;  // the access's domain, table index
  logic    [DomIdxW-1:0] owner_x;  // the source's owner, table index
  logic                  owned;
  logic                  on_chain;  // owner, or a domain above it on the delegation chain
  logic    [DomIdxW-1:0] hop;  // next domain on the chain below the access's domain
  logic    [DomIdxW-1:0] child;  // the child a D = 1 write names
  logic                  wr_d;  // the write's D bit, read-only zero without children
  logic                  child_ok;  // the child index names a child
  esk_sm_e               wr_sm;  // the written SM, reserved values as Inactive
  // Bits 9:0 of the written value, the child index field.
  logic    [        9:0] wr_child_idx;

  assign dom_x        = DomIdxW'(dom_i);
  assign owner_x      = DomIdxW'(owner_i);
  assign wr_child_idx = wdata_i[9:0];
  assign owned        = owner_i == dom_i;
  assign on_chain     = owned | IsAncestor[dom_x][owner_x];
  assign hop          = NextHop[dom_x][owner_x];
  assign child        = ChildOf[dom_x][wr_child_idx[DomIdxW-1:0]];
  assign wr_d         = wdata_i[SrccfgDBit] & (NumChildren[dom_x] != '0);
  assign child_ok     = 32'(wr_child_idx) < 32'(NumChildren[dom_x]);

  // The SM of a D = 0 write; a D = 1 write in a domain without children writes 0 (Inactive).
  always_comb begin : p_wr_sm
    unique case (wdata_i[2:0])
      3'd1:    wr_sm = SmDetached;
      3'd4:    wr_sm = SmEdge1;
      3'd5:    wr_sm = SmEdge0;
      3'd6:    wr_sm = SmLevel1;
      3'd7:    wr_sm = SmLevel0;
      default: wr_sm = SmInactive;
    endcase
    if (wdata_i[SrccfgDBit]) begin
      wr_sm = SmInactive;
    end
  end

  always_comb begin : p_read
    rdata_o = '0;
    if (src_ok_i && owned) begin
      rdata_o[2:0] = sm_i;
    end else if (src_ok_i && on_chain) begin
      rdata_o[SrccfgDBit] = 1'b1;
      rdata_o[9:0]        = 10'(ChildIndex[hop]);
    end
  end

  always_comb begin : p_write
    taken_o       = src_ok_i & on_chain & (~wr_d | child_ok);
    clr_target_o  = 1'b0;
    owner_o       = owner_i;
    sm_o          = sm_i;
    clr_pending_o = 1'b0;
    clr_enable_o  = 1'b0;
    chg_o         = 1'b0;
    if (wr_d) begin
      // Delegation to a child; naming the child it is already delegated to changes nothing.
      if (owned || (hop != child)) begin
        clr_target_o  = 1'b1;
        owner_o       = DomW'(child);
        sm_o          = SmInactive;
        clr_pending_o = 1'b1;
        clr_enable_o  = 1'b1;
        chg_o         = 1'b1;
      end
    end else if (owned) begin
      // SM write of an owned source.
      sm_o          = wr_sm;
      chg_o         = wr_sm != sm_i;
      clr_pending_o = chg_o;
      clr_enable_o  = chg_o & (wr_sm == SmInactive);
      clr_target_o  = chg_o & (wr_sm == SmInactive);
    end else begin
      // A delegating domain takes the source back with the SM written.
      clr_target_o  = 1'b1;
      owner_o       = dom_i;
      sm_o          = wr_sm;
      clr_pending_o = 1'b1;
      clr_enable_o  = 1'b1;
      chg_o         = 1'b1;
    end
  end

  assign owned_o = owned;

  localparam string CfgError = esk_pkg::cfg_error(Cfg);

  initial begin : p_param_check
    if (CfgError != "") begin
      $fatal(1, "esk_aplic_srccfg %m: illegal configuration: %s", CfgError);
    end
  end

`ifndef SYNTHESIS
  // Combinational checks, deferred so that they see settled values: a taken delegation change
  // moves the source to a domain on the chain of the access's domain (itself or a child); a
  // target clear comes with the pending and enable clears of a source reset.
  always_comb begin : p_assert
    if (!$isunknown({dom_i, owner_i, sm_i, wdata_i, src_ok_i}) && taken_o && clr_target_o) begin
      if (owner_o != owner_i) begin
        a_deleg_target :
        assert final ((owner_o == dom_i) ||
                      (32'(Cfg.DomainParent[DomIdxW'(owner_o)]) == 32'(dom_i)));
      end
      a_clr_target_resets : assert final (clr_pending_o && clr_enable_o && chg_o);
    end
  end
`endif

endmodule
`default_nettype wire
