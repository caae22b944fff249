// esk_coverage: functional coverage of the top-level environment, sampled by the monitors.
//
// Function: a subscriber of every monitor; its covergroups span
//   cg_sourcecfg  the source mode written to an owned source (every SM encoding, the reserved
//                 ones included, and D = 1) by domain level (machine, supervisor);
//   cg_wire       every wired input change by the source's mode, its domain's delivery mode
//                 and the new level, and the mode by the delivery mode by the owner domain
//                 (every source mode, inactive and detached included, against every delivery
//                 mode against each domain);
//   cg_domaincfg  every domaincfg write: IE and DM by domain level;
//   cg_file       every aperture write beat to a file: file kind (machine, supervisor, guest),
//                 the register written (seteipnum_le, seteipnum_be, both, neither) and the
//                 identity class (0, in range, above NumIds);
//   cg_csr        every CSR access: register, privilege level (file kind), op and error;
//   cg_threshold  every eithreshold write: the value's class (0, 1, 2..NumIds-1, NumIds, above)
//                 by file kind;
//   cg_thr_top    every topei read or claim: the file's eithreshold against its pending and
//                 enabled top identity (none pending; eithreshold 0; top below eithreshold - 1;
//                 top = eithreshold - 1, the last one delivered; top = eithreshold, the first
//                 one masked; top above eithreshold) by file kind;
//   cg_target     which file of which hart: every aperture write beat to a file and every CSR
//                 access to a file (ireg or topei), hart (0..31) by file (M, S, guest 1..4);
//   cg_resp       every B and R beat of the three ports: response kind by port and channel,
//                 and the burst type and length class of the transaction;
//   cg_claim_set  a claim's Clear and a set of the same row within -3..+3 cycles (the offset);
//   cg_level_drop each fall of a rectified level by the phase of the source's message (none,
//                 scanned but not issued, issued and in flight);
//   cg_cfg_write  each sourcecfg/target and domaincfg write notice by that phase.
// Coverage is read from the Verilator coverage database (verilator_coverage) of a build with
// --coverage-user; get_coverage() is not used (it returns 0 under Verilator).
// Timing: sampled at the monitors' events; reads the scoreboard's model for the source mode,
// delivery mode and owner domain of a wire change and for the threshold and top identity of a
// file at a topei request (the model's state before the event is applied: this subscriber is
// called first).
class esk_coverage extends esk_dv_subscriber;

  // The configuration is kept whole; only some of its fields are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  esk_pkg::esk_cfg_t           cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  esk_model_pkg::esk_aia_model model;  // read only
  // The request of each hart's outstanding access, for sampling with its response.
  int unsigned                 csr_kind_q          [esk_pkg::MaxHarts];
  esk_pkg::csr_req_t           csr_q               [esk_pkg::MaxHarts];

  // The simulator also declares each covergroup's sample arguments in the enclosing class.
  /* verilator lint_off VARHIDDEN */
  covergroup cg_sourcecfg with function sample (int unsigned sc_mode, bit sc_machine);
    cp_mode: coverpoint sc_mode {
      bins inactive = {0};
      bins detached = {1};
      bins reserved = {2, 3};
      bins edge1 = {4};
      bins edge0 = {5};
      bins level1 = {6};
      bins level0 = {7};
      bins delegate = {8};
    }
    cp_machine: coverpoint sc_machine;
    x_mode_level: cross cp_mode, cp_machine;
  endgroup

  covergroup cg_wire with function sample (
      int unsigned w_mode, bit w_dm, bit w_level, int unsigned w_dom
  );
    cp_mode: coverpoint w_mode {
      bins inactive = {0};
      bins detached = {1};
      bins edge1 = {4};
      bins edge0 = {5};
      bins level1 = {6};
      bins level0 = {7};
    }
    cp_dm: coverpoint w_dm;
    cp_level: coverpoint w_level;
    cp_dom: coverpoint w_dom {bins dom[] = {[0 : 3]};}
    x_mode_dm_level: cross cp_mode, cp_dm, cp_level;
    x_mode_dm_dom: cross cp_mode, cp_dm, cp_dom;
  endgroup

  covergroup cg_domaincfg with function sample (bit dc_ie, bit dc_dm, bit dc_machine);
    cp_ie: coverpoint dc_ie;
    cp_dm: coverpoint dc_dm;
    cp_machine: coverpoint dc_machine;
    x_ie_dm_level: cross cp_ie, cp_dm, cp_machine;
  endgroup

  covergroup cg_file with function sample (
      int unsigned f_kind, int unsigned f_regs, int unsigned f_id
  );
    cp_kind: coverpoint f_kind {bins machine = {0}; bins supervisor = {1}; bins guest = {2};}
    cp_regs: coverpoint f_regs {bins none = {0}; bins le = {1}; bins be = {2}; bins both = {3};}
    cp_id: coverpoint f_id {bins zero = {0}; bins in_range = {1}; bins above = {2};}
    x_kind_regs: cross cp_kind, cp_regs;
  endgroup

  covergroup cg_csr with function sample (
      int unsigned c_csr, int unsigned c_kind, int unsigned c_op, bit c_error
  );
    cp_csr: coverpoint c_csr {
      bins ireg = {0}; bins topei = {1}; bins hgeip = {2}; bins hgeie = {3};
    }
    cp_kind: coverpoint c_kind {
      bins machine = {0}; bins supervisor = {1}; bins guest = {2}; bins bad = {3};
    }
    cp_op: coverpoint c_op {bins read = {0}; bins write = {1}; bins set = {2}; bins clear = {3};}
    cp_error: coverpoint c_error;
    x_csr_kind: cross cp_csr, cp_kind;
    x_csr_op: cross cp_csr, cp_op;
  endgroup

  covergroup cg_threshold with function sample (int unsigned t_value_class, int unsigned t_kind);
    cp_value: coverpoint t_value_class {
      bins zero = {0}; bins one = {1}; bins middle = {2}; bins top = {3}; bins above = {4};
    }
    cp_kind: coverpoint t_kind {bins machine = {0}; bins supervisor = {1}; bins guest = {2};}
    x_value_kind: cross cp_value, cp_kind;
  endgroup

  covergroup cg_thr_top with function sample (int unsigned tt_rel, int unsigned tt_kind);
    cp_rel: coverpoint tt_rel {
      bins none_pending = {0};
      bins thr_off = {1};
      bins below = {2};
      bins last_delivered = {3};
      bins first_masked = {4};
      bins above = {5};
    }
    cp_kind: coverpoint tt_kind {bins machine = {0}; bins supervisor = {1}; bins guest = {2};}
    x_rel_kind: cross cp_rel, cp_kind;
  endgroup

  covergroup cg_target with function sample (
      bit tg_csr, int unsigned tg_hart, int unsigned tg_file
  );
    cp_via: coverpoint tg_csr {bins aperture = {0}; bins csr = {1};}
    cp_hart: coverpoint tg_hart {bins hart[] = {[0 : esk_pkg::MaxHarts - 1]};}
    cp_file: coverpoint tg_file {
      bins m = {0}; bins s = {1}; bins g1 = {2}; bins g2 = {3}; bins g3 = {4}; bins g4 = {5};
    }
    x_via_hart_file: cross cp_via, cp_hart, cp_file;
  endgroup

  covergroup cg_resp with function sample (
      int unsigned r_port,
      bit r_read,
      int unsigned r_resp,
      int unsigned r_burst,
      int unsigned r_len_class
  );
    cp_port: coverpoint r_port {bins imsic = {0}; bins aplic = {1}; bins msi = {2};}
    cp_read: coverpoint r_read;
    cp_resp: coverpoint r_resp {bins okay = {0}; bins slverr = {2}; bins decerr = {3};}
    cp_burst: coverpoint r_burst {
      bins fixed = {0}; bins incr = {1}; bins wrap = {2}; bins reserved = {3};
    }
    cp_len: coverpoint r_len_class {
      bins single = {0}; bins short_burst = {1}; bins long_burst = {2};
    }
    x_port_read_resp: cross cp_port, cp_read, cp_resp;
    x_burst_resp: cross cp_burst, cp_resp;
  endgroup

  // The corner cases of the architecture specification (esk_race_monitor samples them).
  covergroup cg_claim_set with function sample (int cs_offset);
    cp_offset: coverpoint cs_offset {
      bins set_before_3 = {-3};
      bins set_before_2 = {-2};
      bins set_before_1 = {-1};
      bins same_cycle = {0};
      bins set_after_1 = {1};
      bins set_after_2 = {2};
      bins set_after_3 = {3};
    }
  endgroup

  covergroup cg_level_drop with function sample (int ld_phase);
    cp_phase: coverpoint ld_phase {
      bins idle = {0}; bins scanned_not_issued = {1}; bins issued_in_flight = {2};
    }
  endgroup

  covergroup cg_cfg_write with function sample (bit cw_domaincfg, int cw_phase);
    cp_kind: coverpoint cw_domaincfg {bins sourcecfg_or_target = {0}; bins domaincfg = {1};}
    cp_phase: coverpoint cw_phase {
      bins idle = {0}; bins scanned_not_issued = {1}; bins issued_in_flight = {2};
    }
    x_kind_phase: cross cp_kind, cp_phase;
  endgroup

  /* verilator lint_on VARHIDDEN */

  function new(esk_pkg::esk_cfg_t cfg_in, esk_model_pkg::esk_aia_model model_in);
    cfg           = cfg_in;
    model         = model_in;
    cg_sourcecfg  = new();
    cg_wire       = new();
    cg_domaincfg  = new();
    cg_file       = new();
    cg_csr        = new();
    cg_threshold  = new();
    cg_thr_top    = new();
    cg_target     = new();
    cg_resp       = new();
    cg_claim_set  = new();
    cg_level_drop = new();
    cg_cfg_write  = new();
  endfunction

  function void sample_claim_set(int offset);
    cg_claim_set.sample(offset);
  endfunction

  function void sample_level_drop(int phase);
    cg_level_drop.sample(phase);
  endfunction

  function void sample_cfg_write(bit domaincfg, int phase);
    cg_cfg_write.sample(domaincfg, phase);
  endfunction

  static function int unsigned file_kind(int unsigned file);
    if (file == esk_pkg::FileM) return 0;
    if (file == esk_pkg::FileS) return 1;
    return 2;
  endfunction

  static function int unsigned len_class(logic [7:0] len);
    if (len == 0) return 0;
    if (len < 8) return 1;
    return 2;
  endfunction

  function int unsigned id_class(logic [31:0] id);
    if (id == 0) return 0;
    if (id <= 32'(cfg.NumIds)) return 1;
    return 2;
  endfunction

  virtual function void axi_write_beat(esk_axi_port_e port, esk_pkg::axi_ax_chan_t aw,
                                       int unsigned n, esk_pkg::axi_w_chan_t w);
    logic        [63:0] a;
    int unsigned        hart;
    int unsigned        file;
    int unsigned        d;
    int unsigned        regs;
    logic        [14:0] off;
    a = esk_model_pkg::beat_addr(aw.addr, aw.burst, 32'(aw.len), 32'(aw.size), n);
    if (port == PortImsic) begin
      if (model.map.decode(a, hart, file) == esk_model_pkg::ApFile) begin
        regs = 0;
        if (a[11:3] == 9'd0 && w.strb[3:0] == 4'hF) regs |= 1;
        if (a[11:3] == 9'd0 && w.strb[7:4] == 4'hF) regs |= 2;
        cg_file.sample(file_kind(file), regs, regs[0] ? id_class(w.data[31:0]) : id_class(
                       esk_model_pkg::bswap32(w.data[63:32])));
        cg_target.sample(1'b0, hart, file);
      end
    end else if (port == PortAplic && aw.burst == esk_pkg::AxiBurstIncr && model.aplic_decode(
            a, d, off
        )) begin
      for (int unsigned half = 0; half < 2; half++) begin
        if (w.strb[4*half+:4] == 4'hF)
          sample_aplic_reg(d, {off[14:3], 3'b000} | 15'(4 * half), w.data[32*half+:32]);
      end
    end
  endfunction

  function void sample_aplic_reg(int unsigned d, logic [14:0] off, logic [31:0] v);
    bit machine;
    machine = model.aplic.is_machine(d);
    if (off == esk_pkg::AplicDomaincfg) begin
      cg_domaincfg.sample(v[8], v[2], machine);
    end else if (off >= esk_pkg::AplicSourcecfg && off <= 15'h0FFC) begin
      cg_sourcecfg.sample(v[10] ? 8 : 32'(v[2:0]), machine);
    end
  endfunction

  virtual function void axi_write_resp(esk_axi_port_e port, esk_pkg::axi_ax_chan_t aw,
                                       esk_pkg::axi_b_chan_t b);
    cg_resp.sample(port, 1'b0, 32'(b.resp), 32'(aw.burst), len_class(aw.len));
  endfunction

  virtual function void axi_read_beat(esk_axi_port_e port, esk_pkg::axi_ax_chan_t ar,
                                      int unsigned n, esk_pkg::axi_r_chan_t r);
    if (n == 0) cg_resp.sample(port, 1'b1, 32'(r.resp), 32'(ar.burst), len_class(ar.len));
  endfunction

  virtual function void csr_req(int unsigned hart, esk_pkg::csr_req_t req);
    int unsigned        kind;
    logic        [63:0] v;
    int unsigned        value_class;
    int unsigned        file;
    case (req.priv)
      esk_pkg::PrivM:  kind = 0;
      esk_pkg::PrivS:  kind = 1;
      esk_pkg::PrivVs: kind = (req.vgein != 0 && 32'(req.vgein) <= cfg.NumGuests) ? 2 : 3;
      default:         kind = 3;
    endcase
    if (req.csr == esk_pkg::CsrRegIreg && req.isel == esk_pkg::IselEithreshold &&
        req.op != esk_pkg::CsrOpRead && kind != 3) begin
      v = req.wdata;
      if (cfg.HartXlen == 32) v[63:32] = '0;
      if (v == 0) value_class = 0;
      else if (v == 1) value_class = 1;
      else if (v < 64'(cfg.NumIds)) value_class = 2;
      else if (v == 64'(cfg.NumIds)) value_class = 3;
      else value_class = 4;
      cg_threshold.sample(value_class, kind);
    end
    if (req.csr == esk_pkg::CsrRegIreg || req.csr == esk_pkg::CsrRegTopei) begin
      if (kind != 3) begin
        file = (kind == 2) ? esk_model_pkg::MFileS + 32'(req.vgein) : kind;
        cg_target.sample(1'b1, hart, file);
        if (req.csr == esk_pkg::CsrRegTopei) begin
          cg_thr_top.sample(thr_top_class(model.file_of(hart, file)), kind);
        end
      end
    end
    csr_kind_q[hart] = kind;
    csr_q[hart]      = req;
  endfunction

  // The file's eithreshold against its pending and enabled top identity (cg_thr_top).
  static function int unsigned thr_top_class(esk_model_pkg::esk_imsic_file_model fm);
    int unsigned t;
    t = fm.top();
    if (t == 0) return 0;
    if (fm.eithreshold == 0) return 1;
    if (t + 1 < fm.eithreshold) return 2;
    if (t + 1 == fm.eithreshold) return 3;
    if (t == fm.eithreshold) return 4;
    return 5;
  endfunction

  virtual function void csr_rsp(int unsigned hart, esk_pkg::csr_rsp_t rsp);
    cg_csr.sample(32'(csr_q[hart].csr), csr_kind_q[hart], 32'(csr_q[hart].op), rsp.error);
  endfunction

  virtual function void wire_change(int unsigned src, bit level);
    int unsigned o;
    o = model.aplic.owner[src];
    cg_wire.sample(32'(model.aplic.sm[src]), model.aplic.dm[o], level, o);
  endfunction

endclass
