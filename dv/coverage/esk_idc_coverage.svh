// esk_idc_coverage: functional coverage of direct delivery (test plan cover points of the IDCs,
// the delivery modes and the eidelivery hand-off).
//
// Function: a subscriber of the APLIC port's monitor, the CSR monitors and the wire monitor,
// registered ahead of the scoreboard so that it sees the reference model's state before the
// event is applied. Covergroups:
//   cg_deliv   delivery mode (the owner domain's DM) x source mode x owner domain, sampled for
//              every stimulus of a source (a wire change, a setipnum write) and for every source
//              a claimi read returns;
//   cg_idc     per topi or claimi read: the IDC's ithreshold (0, 1, between, the maximum) x
//              iforce x idelivery, and whether the read returns a source;
//   cg_eidel   per eidelivery write: the value (0, 1, 0x40000000, another) x the file kind (M, S,
//              guest) x whether the hart has IDCs.
// Decoding is typed from the register specification (domain regions of 0x8000 bytes from
// AplicBase, IDC structures of 32 bytes from 0x4000, setipnum at 0x1CDC, eidelivery at select
// 0x70). Read coverage from the coverage database (verilator_coverage), not from this class.
class esk_idc_coverage extends esk_dv_subscriber;

  esk_pkg::esk_cfg_t                 cfg;
  esk_model_pkg::esk_aia_model       model;

  // Sample values
  int unsigned                       s_dom;
  bit                                s_dm;
  logic                        [2:0] s_sm;
  int unsigned                       s_thr;  // 0 none, 1 one, 2 between, 3 maximum
  bit                                s_force;
  bit                                s_deliv;
  bit                                s_found;
  int unsigned                       s_eval;  // 0, 1, 2 = 0x40000000, 3 other
  int unsigned                       s_fkind;  // 0 M, 1 S, 2 guest
  bit                                s_idch;

  covergroup cg_deliv;
    cp_dom: coverpoint s_dom {bins dom[] = {[0 : 3]};}
    cp_dm: coverpoint s_dm {bins direct = {0}; bins msi = {1};}
    cp_sm: coverpoint s_sm {
      bins detached = {3'd1};
      bins edge1 = {3'd4};
      bins edge0 = {3'd5};
      bins level1 = {3'd6};
      bins level0 = {3'd7};
    }
    x_deliv: cross cp_dm, cp_sm, cp_dom;
  endgroup

  covergroup cg_idc;
    cp_thr: coverpoint s_thr {bins none = {0}; bins one = {1}; bins mid = {2}; bins max = {3};}
    cp_force: coverpoint s_force {bins off = {0}; bins on = {1};}
    cp_deliv: coverpoint s_deliv {bins off = {0}; bins on = {1};}
    cp_found: coverpoint s_found {bins none = {0}; bins src = {1};}
    x_thr_force: cross cp_thr, cp_force;
    x_thr_found: cross cp_thr, cp_found;
    x_force_deliv: cross cp_force, cp_deliv;
  endgroup

  covergroup cg_eidel;
    cp_val: coverpoint s_eval {bins off = {0}; bins on = {1}; bins aplic = {2}; bins other = {3};}
    cp_fkind: coverpoint s_fkind {bins m = {0}; bins s = {1}; bins guest = {2};}
    cp_idch: coverpoint s_idch {bins no_idc = {0}; bins idc = {1};}
    x_eidel: cross cp_val, cp_fkind, cp_idch;
  endgroup

  function new(esk_pkg::esk_cfg_t cfg_in, esk_model_pkg::esk_aia_model model_in);
    cfg      = cfg_in;
    model    = model_in;
    cg_deliv = new();
    cg_idc   = new();
    cg_eidel = new();
  endfunction

  // Domain and offset of an APLIC address; 0 outside the domain regions.
  function bit decode(logic [63:0] a, output int unsigned d, output int unsigned off);
    logic [63:0] rel;
    d   = 0;
    off = 0;
    if (a < cfg.AplicBase) return 1'b0;
    rel = a - cfg.AplicBase;
    if (rel >= 64'(cfg.NumDomains) * 64'h8000) return 1'b0;
    d   = 32'(rel >> 15);
    off = 32'(rel[14:0]) & ~32'd3;
    return 1'b1;
  endfunction

  function void sample_source(int unsigned src);
    int unsigned o;
    if (src == 0 || src > cfg.NumSources) return;
    o = model.aplic.owner[src];
    if (model.aplic.sm[src] == 3'd0) return;
    s_dom = o;
    s_dm  = model.aplic.dm[o];
    s_sm  = model.aplic.sm[src];
    cg_deliv.sample();
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  virtual function void wire_change(int unsigned src, bit level);
    sample_source(src);  // either level is a stimulus of the source
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  virtual function void axi_write_beat(esk_axi_port_e port, esk_pkg::axi_ax_chan_t aw,
                                       int unsigned n, esk_pkg::axi_w_chan_t w);
    int unsigned        d;
    int unsigned        off;
    logic        [63:0] a;
    if (port != PortAplic) return;
    a = esk_model_pkg::beat_addr(aw.addr, aw.burst, 32'(aw.len), 32'(aw.size), n);
    if (!decode(a, d, off)) return;
    // setipnum (0x1CDC) sits in the upper half of its 8-byte word
    if ((off & ~32'd7) == 32'h1CD8 && w.strb[7:4] == 4'hF) sample_source(32'(w.data[63:32]));
  endfunction

  virtual function void axi_read_addr(esk_axi_port_e port, esk_pkg::axi_ax_chan_t ar);
    int unsigned        d;
    int unsigned        off;
    int unsigned        h;
    int unsigned        r;
    int unsigned        k;
    int unsigned        thr;
    logic        [31:0] t;
    if (port != PortAplic || !decode(ar.addr, d, off) || off < 32'h4000) return;
    h = (off - 32'h4000) / 32;
    r = off % 32;
    if (!esk_model_pkg::m_idc_hart(cfg, d, h)) return;
    // a 64-bit read at 0x18 reads topi and claimi
    if (r != 32'h18 && r != 32'h1C) return;
    k       = model.aplic.idc_index(d, h);
    thr     = 32'(model.aplic.ithreshold[k]);
    s_thr   = (thr == 0) ? 0 : (thr == 1) ? 1 : (thr == (32'd1 << cfg.IprioBits) - 1) ? 3 : 2;
    s_force = model.aplic.iforce[k];
    s_deliv = model.aplic.idelivery[k];
    t       = model.aplic.topi(d, h);
    s_found = (t != 0);
    cg_idc.sample();
    if (t != 0 && (r == 32'h1C || ar.size == 3'd3)) sample_source(32'(t[25:16]));
  endfunction

  virtual function void csr_req(int unsigned hart, esk_pkg::csr_req_t req);
    if (req.csr != esk_pkg::CsrRegIreg || req.isel != 12'h070 || req.op == esk_pkg::CsrOpRead) begin
      return;
    end
    s_eval  = (req.wdata[31:0] == 32'd0) ? 0 : (req.wdata[31:0] == 32'd1) ? 1 :
              (req.wdata[31:0] == 32'h4000_0000) ? 2 : 3;
    s_fkind = (req.priv == esk_pkg::PrivM) ? 0 : (req.priv == esk_pkg::PrivS) ? 1 : 2;
    s_idch = hart < cfg.NumIdcHarts;
    cg_eidel.sample();
  endfunction

endclass
