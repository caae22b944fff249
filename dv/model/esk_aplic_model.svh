// esk_aplic_model: the APLIC domains of the block, in MSI and direct delivery mode, with the IDCs.
//
// Function: per domain domaincfg (IE, DM) and genmsi; per source its owner domain (the end of
// its delegation chain), source mode, pending and enable bits, target, route-check mask, the
// synchronized input and the edge detector's last rectified value; the root's msiaddrcfg
// registers with their lock and the child domains' views; per domain and IDC hart the IDC
// registers idelivery, iforce, ithreshold, topi and claimi. Register reads and writes take a
// domain and a 32-bit register offset (the bus rules are in esk_aia_model). Every rule is that of
// the register specification, sections "APLIC domain registers", "Interrupt delivery
// controllers (IDC)" and "Interpretations", and of the architecture specification, sections
// "IDC interfaces" and "APLIC-to-file message path".
// MSI delivery: deliver() sends every eligible source at once (pending, enabled, active, domain
// IE = 1 and DM = 1, not masked), clearing its pending bit, after the route check; the messages
// go to outbox, which the owner of this object drains. A message refused at the route check is
// counted in the control and status page; its source stays pending and is masked until a write
// lifts the mask. An external message that fails (msi_failed) re-pends its source by the rule of
// a setipnum write and masks it the same way.
// Counterfactual: cf_begin saves the state and makes chosen sources pending with sending off,
// cf_end reads which of them are no longer eligible and puts the state back (used by
// esk_aia_model::aplic_write_cancels).
// Direct delivery: a source of a domain with DM = 0 is a candidate of the IDC of its target's
// hart index when that hart is an IDC hart of the domain; topi is the candidate with the lowest
// IPRIO (then the lowest source number) below ithreshold; the IDC's line is IE and idelivery and
// (iforce or topi != 0); reading claimi claims topi.
// Interpretations the model takes where the specification is silent (listed for the lead):
//   * A domain without IDC harts has DM read-only 1: its domaincfg reads 0x8000_0004 after reset;
//     a domain with IDC harts resets to DM = 0 (domaincfg 0x8000_0000).
//   * A route-check refusal of any kind is counted (routeerrcount, routeerrlast): a hart index
//     with a bit above the LHXW + HHXW fields, a supervisor-level guest index not below 2^sLHXS
//     (or any guest with sLHXS 0 other than 0), an aperture address naming no file, a file the
//     domain may not reach, an EIID 0 or above NumIds for an internal target. A genmsi refusal
//     records SRC 0 and GENMSI 1. A masked source is not retried, so one refusal counts once
//     until a write lifts the mask.
//   * The IPRIO of a source is the stored target bits IprioBits-1:0 (0 read as 1); a target is
//     stored under the format of the DM at the time of its write and read in the format of the
//     current DM (register specification, section "target[i]"). ithreshold holds IprioBits
//     bits. The IDC of a domain in MSI mode (DM = 1) has topi 0 and adds nothing to the hart's
//     line; its registers still read and write.
//   * An external MSI that fails (an error B, or a B timeout, which retires the write) re-pends
//     its source by the setipnum rule of the sending domain and holds it, only while the message
//     is fresh and the source still belongs to that domain in MSI mode (architecture
//     specification, "Notifier to APLIC: re-pend"): a sourcecfg or target write of the source,
//     or a domaincfg or msiaddrcfg write of the sending domain (msiaddrcfg counts for every
//     domain), taken between the message's formation and its failure makes it stale, and a
//     stale failure is only recorded. Each such write advances cfg_gen_src or cfg_gen_dom; a
//     message carries the generations of its formation. A genmsi message that fails is only
//     recorded.
//   * In a domain with no children a sourcecfg write with D = 1 is taken as a write of 0 (the
//     source becomes Inactive, clearing its pending bit, enable and target).
//   * The route check judges the formed address: with msiaddrcfg values other than the block's
//     own layout, a message whose address names a file of the block goes there only if that
//     file is the one the target names (the hart of its Hart Index, and for a supervisor-level
//     domain the supervisor file for Guest Index 0 or guest file g for Guest Index g) and the
//     domain may reach it; otherwise it is refused. An address outside both IMSIC regions leaves
//     through the external master whatever it names. A source held after a failed external write is released by its
//     sourcecfg or target, or the domaincfg or msiaddrcfg of any domain (register
//     specification, "Interpretations", external MSI write errors); one held after a refusal
//     by its sourcecfg or target, its domain's domaincfg, or msiaddrcfg.
class esk_aplic_model;

  // The configuration is kept whole; the APLIC reads only its domain, source and IDC fields.
  /* verilator lint_off UNUSEDSIGNAL */
  esk_pkg::esk_cfg_t        cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  esk_aperture_map          map;
  esk_csp_model             csp;
  int unsigned              num_src;
  int unsigned              num_dom;
  int unsigned              num_ids;

  // Domains, index 0..num_dom-1: the configuration's domain tree, then the registers
  bit                       dom_machine [];  // DomainIsMachine
  int unsigned              dom_parent  [];  // DomainParent (0 for the root)
  logic              [31:0] dom_harts   [];  // DomainHarts
  int unsigned              num_children[];
  int unsigned              children    [];  // child k of domain p at p * num_dom + k
  bit                       ie          [];
  bit                       dm          [];
  logic              [13:0] genmsi_hart [];
  logic              [10:0] genmsi_eiid [];

  // Sources, index 1..num_src (index 0 unused)
  int unsigned              owner       [];
  logic              [ 2:0] sm          [];
  bit                       pend        [];
  bit                       en          [];
  bit                       masked      [];
  bit                       err_held    [];  // masked by a failed external write
  int unsigned              cfg_gen_src [];  // taken sourcecfg and target writes of the source
  int unsigned              cfg_gen_dom [];  // taken domaincfg and msiaddrcfg writes per domain
  bit                       wire_in     [];  // the input after synchronization
  bit                       prev_rect   [];  // edge detector: last rectified value
  logic              [31:0] target      [];

  // IDCs, index d * num_idc + h for IDC hart h of domain d
  int unsigned              num_idc;
  bit                       idelivery   [];
  bit                       iforce      [];
  logic              [ 7:0] ithreshold  [];

  // The root's msiaddrcfg registers
  esk_model_acfg_t          acfg;
  bit                       locked;

  esk_model_msg_t           outbox      [$                                                      ];

  // Counterfactual evaluation (cf_begin, cf_end): the state saved while a write is applied to
  // a copy in which some sources are pending; deliver() sends nothing meanwhile.
  bit                       no_deliver;
  int unsigned              cf_owner    [];
  logic              [ 2:0] cf_sm       [];
  bit                       cf_pend     [];
  bit                       cf_en       [];
  bit                       cf_masked   [];
  bit                       cf_err_held [];
  int unsigned              cf_gen_src  [];
  int unsigned              cf_gen_dom  [];
  bit                       cf_prev_rect[];
  logic              [31:0] cf_target   [];
  bit                       cf_ie       [];
  bit                       cf_dm       [];
  logic              [13:0] cf_gen_hart [];
  logic              [10:0] cf_gen_eiid [];
  bit                       cf_idelivery[];
  bit                       cf_iforce   [];
  logic              [ 7:0] cf_ithresh  [];
  esk_model_acfg_t          cf_acfg;
  bit                       cf_locked;
  int unsigned              cf_outbox_n;

  function new(esk_pkg::esk_cfg_t cfg_in, esk_aperture_map map_in, esk_csp_model csp_in);
    int unsigned p;
    cfg          = cfg_in;
    map          = map_in;
    csp          = csp_in;
    num_idc      = cfg_in.NumIdcHarts;
    idelivery    = new[cfg_in.NumDomains * num_idc];
    iforce       = new[cfg_in.NumDomains * num_idc];
    ithreshold   = new[cfg_in.NumDomains * num_idc];
    num_src      = cfg_in.NumSources;
    num_dom      = cfg_in.NumDomains;
    num_ids      = cfg_in.NumIds;
    dom_machine  = new[num_dom];
    dom_parent   = new[num_dom];
    dom_harts    = new[num_dom];
    num_children = new[num_dom];
    children     = new[num_dom * num_dom];
    ie           = new[num_dom];
    dm           = new[num_dom];
    genmsi_hart  = new[num_dom];
    genmsi_eiid  = new[num_dom];
    for (int unsigned d = 0; d < num_dom; d++) begin
      dom_machine[d]  = cfg_in.DomainIsMachine[d];
      dom_parent[d]   = (d == 0) ? 0 : 32'(cfg_in.DomainParent[d]);
      dom_harts[d]    = cfg_in.DomainHarts[d];
      num_children[d] = 0;
    end
    foreach (children[k]) children[k] = 0;
    // Children in increasing domain index.
    for (int unsigned d = 1; d < num_dom; d++) begin
      p                                   = dom_parent[d];
      children[p*num_dom+num_children[p]] = d;
      num_children[p]++;
    end
    owner       = new[num_src + 1];
    sm          = new[num_src + 1];
    pend        = new[num_src + 1];
    en          = new[num_src + 1];
    masked      = new[num_src + 1];
    err_held    = new[num_src + 1];
    cfg_gen_src = new[num_src + 1];
    cfg_gen_dom = new[num_dom];
    wire_in     = new[num_src + 1];
    prev_rect   = new[num_src + 1];
    target      = new[num_src + 1];
    foreach (wire_in[i]) wire_in[i] = 1'b0;
    reset();
  endfunction

  // Reset of the block. The inputs are not state of the block and keep their levels.
  function void reset();
    for (int unsigned d = 0; d < num_dom; d++) begin
      ie[d]          = 1'b0;
      dm[d]          = !has_idc(d);  // DM read-only 1 without IDC harts
      genmsi_hart[d] = '0;
      genmsi_eiid[d] = '0;
      cfg_gen_dom[d] = 0;
    end
    for (int unsigned i = 0; i <= num_src; i++) begin
      cfg_gen_src[i] = 0;
      owner[i]       = 0;
      sm[i]          = MSmInactive;
      pend[i]        = 1'b0;
      en[i]          = 1'b0;
      masked[i]      = 1'b0;
      err_held[i]    = 1'b0;
      prev_rect[i]   = 1'b0;
      target[i]      = '0;
    end
    foreach (idelivery[k]) begin
      idelivery[k]  = 1'b0;
      iforce[k]     = 1'b0;
      ithreshold[k] = '0;
    end
    acfg   = '0;
    locked = 1'b0;
    outbox.delete();
    no_deliver = 1'b0;
  endfunction

  // Saves the state and makes source srcs[k] pending with pend_in[k]; deliver() is off until
  // cf_end.
  function void cf_begin(int unsigned srcs[$], bit pend_in[$]);
    cf_owner     = owner;
    cf_sm        = sm;
    cf_pend      = pend;
    cf_en        = en;
    cf_masked    = masked;
    cf_err_held  = err_held;
    cf_gen_src   = cfg_gen_src;
    cf_gen_dom   = cfg_gen_dom;
    cf_prev_rect = prev_rect;
    cf_target    = target;
    cf_ie        = ie;
    cf_dm        = dm;
    cf_gen_hart  = genmsi_hart;
    cf_gen_eiid  = genmsi_eiid;
    cf_idelivery = idelivery;
    cf_iforce    = iforce;
    cf_ithresh   = ithreshold;
    cf_acfg      = acfg;
    cf_locked    = locked;
    cf_outbox_n  = outbox.size();
    no_deliver   = 1'b1;
    foreach (srcs[k]) if (valid_src(srcs[k])) pend[srcs[k]] = pend_in[k];
  endfunction

  // Reads, per source of srcs, whether it is no longer eligible and its pending bit, then puts
  // the saved state back.
  function void cf_end(int unsigned srcs[$], output bit cancels[$], output bit pend_out[$]);
    cancels.delete();
    pend_out.delete();
    foreach (srcs[k]) begin
      cancels.push_back(valid_src(srcs[k]) && !eligible(srcs[k]));
      pend_out.push_back(valid_src(srcs[k]) && pend[srcs[k]]);
    end
    owner       = cf_owner;
    sm          = cf_sm;
    pend        = cf_pend;
    en          = cf_en;
    masked      = cf_masked;
    err_held    = cf_err_held;
    cfg_gen_src = cf_gen_src;
    cfg_gen_dom = cf_gen_dom;
    prev_rect   = cf_prev_rect;
    target      = cf_target;
    ie          = cf_ie;
    dm          = cf_dm;
    genmsi_hart = cf_gen_hart;
    genmsi_eiid = cf_gen_eiid;
    idelivery   = cf_idelivery;
    iforce      = cf_iforce;
    ithreshold  = cf_ithresh;
    acfg        = cf_acfg;
    locked      = cf_locked;
    while (outbox.size() > cf_outbox_n) void'(outbox.pop_back());
    no_deliver = 1'b0;
  endfunction

  // Domain d has at least one IDC hart: it can run in direct mode and DM is writable.
  function bit has_idc(int unsigned d);
    for (int unsigned h = 0; h < num_idc; h++) if (m_idc_hart(cfg, d, h)) return 1'b1;
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Domain tree and ownership
  // ---------------------------------------------------------------------------------------------
  function bit is_machine(int unsigned d);
    return dom_machine[d];
  endfunction

  // a is a proper ancestor of o (a delegated the source on o's chain).
  function bit is_ancestor(int unsigned a, int unsigned o);
    int unsigned x;
    x = o;
    while (x != 0) begin
      x = dom_parent[x];
      if (x == a) return 1'b1;
    end
    return 1'b0;
  endfunction

  // The child of a on the path from a down to o (a a proper ancestor of o).
  function int unsigned next_on_path(int unsigned a, int unsigned o);
    int unsigned x;
    x = o;
    while (dom_parent[x] != a) x = dom_parent[x];
    return x;
  endfunction

  function int unsigned child_index(int unsigned a, int unsigned c);
    for (int unsigned k = 0; k < num_children[a]; k++) begin
      if (children[a*num_dom+k] == c) return k;
    end
    return 0;
  endfunction

  function bit valid_src(int unsigned i);
    return i >= 1 && i <= num_src;
  endfunction

  // The source number of a setipnum-style write: 0 (no source) when above NumSources.
  function int unsigned src_num(logic [31:0] w);
    return (w <= 32'(num_src)) ? int'(w) : 0;
  endfunction

  // Source i is owned by domain d and active.
  function bit owned_active(int unsigned d, int unsigned i);
    if (!valid_src(i)) return 1'b0;
    return owner[i] == d && sm[i] != MSmInactive;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Rectified inputs and pending rules
  // ---------------------------------------------------------------------------------------------
  function bit is_level(logic [2:0] m);
    return m == MSmLevel1 || m == MSmLevel0;
  endfunction

  function bit rect(int unsigned i);
    case (sm[i])
      MSmEdge1, MSmLevel1: return wire_in[i];
      MSmEdge0, MSmLevel0: return !wire_in[i];
      default:             return 1'b0;
    endcase
  endfunction

  // Level sources of direct-mode domains: pending equals the rectified input at all times.
  function void follow_direct_levels();
    for (int unsigned i = 1; i <= num_src; i++) begin
      if (is_level(sm[i]) && !dm[owner[i]]) pend[i] = rect(i);
    end
  endfunction

  // A setip/setipnum request of domain d for source i.
  function void set_req(int unsigned d, int unsigned i);
    if (!owned_active(d, i)) return;
    if (is_level(sm[i])) begin
      if (dm[d] && rect(i)) pend[i] = 1'b1;  // MSI mode: only while the input is high
    end else begin
      pend[i] = 1'b1;  // Detached, Edge1, Edge0
    end
  endfunction

  // An in_clrip/clripnum request of domain d for source i.
  function void clr_req(int unsigned d, int unsigned i);
    if (!owned_active(d, i)) return;
    if (is_level(sm[i]) && !dm[d]) return;  // direct mode: pending follows the input
    pend[i] = 1'b0;
  endfunction

  function void en_req(int unsigned d, int unsigned i, bit value);
    if (!owned_active(d, i)) return;
    en[i] = value;
  endfunction

  // The synchronized input of source i changes to level.
  function void wire_set(int unsigned i, bit level);
    bit r;
    if (!valid_src(i)) return;
    wire_in[i] = level;
    r          = rect(i);
    if (is_level(sm[i])) begin
      if (!dm[owner[i]]) pend[i] = r;
      else if (r && !prev_rect[i]) pend[i] = 1'b1;
      else if (!r) pend[i] = 1'b0;
    end else if (sm[i] == MSmEdge1 || sm[i] == MSmEdge0) begin
      if (r && !prev_rect[i]) pend[i] = 1'b1;
    end
    prev_rect[i] = r;
    deliver();
  endfunction

  // ---------------------------------------------------------------------------------------------
  // sourcecfg
  // ---------------------------------------------------------------------------------------------
  // The source moves to a new owner (a delegation change): it is reset there.
  function void move_source(int unsigned i, int unsigned new_owner, logic [2:0] new_sm);
    owner[i]     = new_owner;
    sm[i]        = new_sm;
    pend[i]      = 1'b0;
    en[i]        = 1'b0;
    target[i]    = '0;
    prev_rect[i] = rect(i);
  endfunction

  // Bits 31:11 of a sourcecfg write are not stored (register specification).
  /* verilator lint_off UNUSEDSIGNAL */
  function void write_sourcecfg(int unsigned d, int unsigned i, logic [31:0] w);
    /* verilator lint_on UNUSEDSIGNAL */
    int unsigned       o;
    int unsigned       c;
    int unsigned       new_owner;
    logic        [2:0] new_sm;
    o = owner[i];
    if (d != o && !is_ancestor(d, o)) return;  // not on the source's chain
    if (num_children[d] == 0 && w[MSrcCfgD]) w = '0;  // leaf domain: D = 1 writes zero
    if (num_children[d] > 0 && w[MSrcCfgD]) begin
      c = int'(w[9:0]);
      if (c >= num_children[d]) return;  // names no child
      cfg_gen_src[i]++;
      masked[i] = 1'b0;
      new_owner = children[d*num_dom+c];
      if (d != o && next_on_path(d, o) == new_owner) return;  // already delegated there
      move_source(i, new_owner, MSmInactive);
      return;
    end
    new_sm = w[2:0];
    if (new_sm == MSmReserved2 || new_sm == MSmReserved3) begin
      new_sm = MSmInactive;
    end
    cfg_gen_src[i]++;
    masked[i] = 1'b0;
    if (d != o) begin
      move_source(i, d, new_sm);  // taken back with D = 0: the SM written
      return;
    end
    if (new_sm == sm[i]) return;
    sm[i]   = new_sm;
    pend[i] = 1'b0;
    if (new_sm == MSmInactive) begin
      en[i]     = 1'b0;
      target[i] = '0;
    end
    prev_rect[i] = rect(i);  // no edge from the mode change itself
  endfunction

  function logic [31:0] read_sourcecfg(int unsigned d, int unsigned i);
    int unsigned o;
    o = owner[i];
    if (d == o) return 32'(sm[i]);
    if (is_ancestor(d, o)) return 32'h400 | 32'(child_index(d, next_on_path(d, o)));
    return '0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Targets
  // ---------------------------------------------------------------------------------------------
  function void write_target(int unsigned d, int unsigned i, logic [31:0] w);
    if (!owned_active(d, i)) return;
    if (dm[d]) begin
      // Hart Index 31:18, Guest Index 17:12 (supervisor level only), EIID 10:0
      target[i] = w & (is_machine(d) ? 32'hFFFC_07FF : 32'hFFFF_F7FF);
    end else begin
      // Hart Index 31:18, zeros in 17:8, bits 7:0 as written (0 stored as 1); the IPRIO rule
      // (IprioBits implemented bits) applies when the value is read or used in direct mode.
      target[i] = {w[31:18], 10'd0, (w[7:0] == 8'd0) ? 8'd1 : w[7:0]};
    end
    cfg_gen_src[i]++;
    masked[i] = 1'b0;
  endfunction

  // A target reads in the format of the domain's current DM: in MSI mode the stored bits, in
  // direct mode Hart Index, zeros in 17:8 and the IPRIO that the IDCs use.
  function logic [31:0] read_target(int unsigned d, int unsigned i);
    if (dm[d]) return target[i];
    return {target[i][31:18], 10'd0, 8'(prio(i))};
  endfunction

  // ---------------------------------------------------------------------------------------------
  // MSI formation, route check and delivery
  // ---------------------------------------------------------------------------------------------
  // Forms the MSI of source src (0 for genmsi) of domain d to hart index hi, guest g, identity
  // eiid. Returns 0 when it is refused at the route check (section "Interpretations" above),
  // after counting the refusal in the control and status page.
  function bit form_msi(int unsigned d, int unsigned src, bit genmsi, logic [13:0] hi,
                        logic [5:0] g, logic [10:0] eiid, output esk_model_msg_t msg);
    bit ok;
    ok          = route_msi(d, hi, g, eiid, msg);
    msg.src     = src;
    msg.dom     = d;
    msg.genmsi  = genmsi;
    msg.gen_src = valid_src(src) ? cfg_gen_src[src] : 0;
    msg.gen_dom = cfg_gen_dom[d];
    if (!ok) csp.record_route_err(src, d, genmsi);
    return ok;
  endfunction

  function bit route_msi(int unsigned d, logic [13:0] hi, logic [5:0] g, logic [10:0] eiid,
                         output esk_model_msg_t msg);
    int unsigned  hart;
    int unsigned  file;
    esk_ap_kind_e kind;
    bit           supervisor;
    supervisor   = !is_machine(d);
    msg.data     = 32'(eiid);
    msg.id       = int'(eiid);
    msg.hart     = 0;
    msg.file     = 0;
    msg.internal = 1'b0;
    if (!msi_address(acfg, supervisor, hi, supervisor ? g : 6'd0, msg.addr)) return 1'b0;
    kind         = map.decode(msg.addr, hart, file);
    msg.hart     = hart;
    msg.file     = file;
    msg.internal = (kind != ApOutside);
    if (kind == ApOutside) return 1'b1;
    if (kind == ApHole) return 1'b0;
    if (!dom_harts[d][hart]) return 1'b0;
    if (supervisor == (file == MFileM)) return 1'b0;
    // The file the address names must be the one the target names: its hart index and, at the
    // supervisor level, the guest index (0 the supervisor file).
    if (hart != 32'(hi)) return 1'b0;
    if (supervisor && file != MFileS + 32'(g)) return 1'b0;
    if (eiid == 11'd0 || 32'(eiid) > num_ids) return 1'b0;
    return 1'b1;
  endfunction

  function bit eligible(int unsigned i);
    int unsigned o;
    o = owner[i];
    return sm[i] != MSmInactive && pend[i] && en[i] && ie[o] && dm[o] && !masked[i];
  endfunction

  // Sends every eligible source (the untimed model issues and commits at once).
  function void deliver();
    esk_model_msg_t msg;
    if (no_deliver) return;
    for (int unsigned i = 1; i <= num_src; i++) begin
      if (eligible(i)) begin
        if (form_msi(
                owner[i], i, 1'b0, target[i][31:18], target[i][17:12], target[i][10:0], msg
            )) begin
          pend[i] = 1'b0;
          outbox.push_back(msg);
        end else begin
          masked[i]   = 1'b1;
          err_held[i] = 1'b0;
        end
      end
    end
  endfunction

  // A domaincfg write of domain d: releases the sources of d held by a refusal and every source
  // held by a failed external write, whatever its domain.
  function void unmask_domain(int unsigned d);
    for (int unsigned i = 1; i <= num_src; i++) begin
      if (owner[i] == d || err_held[i]) begin
        masked[i]   = 1'b0;
        err_held[i] = 1'b0;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Register access of domain d at offset off (4-byte aligned, below 0x8000)
  // ---------------------------------------------------------------------------------------------
  function void write_msiaddrcfg(int unsigned d, logic [14:0] off, logic [31:0] w);
    if (d != 0 || locked) return;
    case (off)
      MOffMmsiaddrcfg: acfg.m_ppn[31:0] = w;
      MOffMmsiaddrcfgh: begin
        locked            = w[31];
        acfg.hhxs         = w[28:24];
        acfg.m_lhxs       = w[22:20];
        acfg.hhxw         = w[18:16];
        acfg.lhxw         = w[15:12];
        acfg.m_ppn[43:32] = w[11:0];
      end
      MOffSmsiaddrcfg: acfg.s_ppn[31:0] = w;
      default: begin  // smsiaddrcfgh
        acfg.s_lhxs       = w[22:20];
        acfg.s_ppn[43:32] = w[11:0];
      end
    endcase
    for (int unsigned dd = 0; dd < num_dom; dd++) cfg_gen_dom[dd]++;
    for (int unsigned i = 1; i <= num_src; i++) masked[i] = 1'b0;
  endfunction

  function logic [31:0] read_msiaddrcfg(int unsigned d, logic [14:0] off);
    bit m_view;  // the root's registers are visible (the root or a machine-level child)
    bit l_bit;
    // A supervisor-level child has none of the four registers: they read zero.
    m_view = (d == 0) || is_machine(d);
    l_bit  = (d == 0) ? locked : 1'b1;
    if (!m_view) return '0;
    case (off)
      MOffMmsiaddrcfg: return acfg.m_ppn[31:0];
      MOffMmsiaddrcfgh: begin
        return {
          l_bit, 2'b00, acfg.hhxs, 1'b0, acfg.m_lhxs, 1'b0, acfg.hhxw, acfg.lhxw, acfg.m_ppn[43:32]
        };
      end
      MOffSmsiaddrcfg: return acfg.s_ppn[31:0];
      default:         return {9'd0, acfg.s_lhxs, 8'd0, acfg.s_ppn[43:32]};
    endcase
  endfunction

  // Bits 17:11 of a genmsi write are not stored (Busy is read only).
  /* verilator lint_off UNUSEDSIGNAL */
  function void write_genmsi(int unsigned d, logic [31:0] w);
    /* verilator lint_on UNUSEDSIGNAL */
    esk_model_msg_t msg;
    // Busy is never set here: the untimed model commits the MSI at once.
    if (!dm[d]) return;
    genmsi_hart[d] = w[31:18];
    genmsi_eiid[d] = w[10:0];
    if (form_msi(d, 0, 1'b1, w[31:18], 6'd0, w[10:0], msg)) outbox.push_back(msg);
  endfunction

  // Register offset ranges of the arrays (each register 4 bytes).
  function bit in_range(logic [14:0] off, logic [14:0] first, logic [14:0] last);
    return off >= first && off <= last;
  endfunction

  function void reg_write(int unsigned d, logic [14:0] off, logic [31:0] w);
    int unsigned k;  // word of a setip-style array: off[6:2]
    int unsigned i;  // source of a sourcecfg or target register: off[11:2]
    k = 32'(off[6:2]);
    i = 32'(off[11:2]);
    if (off == MOffDomaincfg) begin
      ie[d] = w[MDomaincfgIe];
      dm[d] = has_idc(d) ? w[MDomaincfgDm] : 1'b1;
      cfg_gen_dom[d]++;
      unmask_domain(d);
    end else if (in_range(off, MOffSourcecfg1, MOffSourcecfgEnd)) begin
      if (valid_src(i)) write_sourcecfg(d, i, w);
    end else if (in_range(off, MOffMmsiaddrcfg, MOffSmsiaddrcfgh)) begin
      write_msiaddrcfg(d, off, w);
    end else if (in_range(off, MOffSetip, MOffSetipEnd)) begin
      for (int unsigned j = 0; j < 32; j++) if (w[j]) set_req(d, 32 * k + j);
    end else if (off == MOffSetipnum || off == MOffSetipnumLe) begin
      set_req(d, src_num(w));
    end else if (off == MOffSetipnumBe) begin
      set_req(d, src_num(bswap32(w)));
    end else if (in_range(off, MOffInClrip, MOffInClripEnd)) begin
      for (int unsigned j = 0; j < 32; j++) if (w[j]) clr_req(d, 32 * k + j);
    end else if (off == MOffClripnum) begin
      clr_req(d, src_num(w));
    end else if (in_range(off, MOffSetie, MOffSetieEnd)) begin
      for (int unsigned j = 0; j < 32; j++) if (w[j]) en_req(d, 32 * k + j, 1'b1);
    end else if (off == MOffSetienum) begin
      en_req(d, src_num(w), 1'b1);
    end else if (in_range(off, MOffClrie, MOffClrieEnd)) begin
      for (int unsigned j = 0; j < 32; j++) if (w[j]) en_req(d, 32 * k + j, 1'b0);
    end else if (off == MOffClrienum) begin
      en_req(d, src_num(w), 1'b0);
    end else if (off == MOffGenmsi) begin
      write_genmsi(d, w);
    end else if (in_range(off, MOffTarget1, MOffTargetEnd)) begin
      if (valid_src(i)) write_target(d, i, w);
    end else if (in_range(off, MOffIdc, MOffIdcEnd)) begin
      idc_write(d, off, w);
    end
    // Everything else (reserved offsets) is ignored.
    follow_direct_levels();
    deliver();
  endfunction

  // A read of claimi claims: reg_read has that side effect.
  function logic [31:0] reg_read(int unsigned d, logic [14:0] off);
    int unsigned        k;
    int unsigned        i;
    int unsigned        src;
    logic        [31:0] v;
    k = 32'(off[6:2]);
    i = 32'(off[11:2]);
    v = '0;
    if (off == MOffDomaincfg) begin
      v = MDomaincfgFixed | (32'(ie[d]) << MDomaincfgIe) | (32'(dm[d]) << MDomaincfgDm);
    end else if (in_range(off, MOffSourcecfg1, MOffSourcecfgEnd)) begin
      if (valid_src(i)) v = read_sourcecfg(d, i);
    end else if (in_range(off, MOffMmsiaddrcfg, MOffSmsiaddrcfgh)) begin
      v = read_msiaddrcfg(d, off);
    end else if (in_range(
            off, MOffSetip, MOffSetipEnd
        ) || in_range(
            off, MOffInClrip, MOffInClripEnd
        ) || in_range(
            off, MOffSetie, MOffSetieEnd
        )) begin
      for (int unsigned j = 0; j < 32; j++) begin
        src = 32 * k + j;
        if (owned_active(d, src)) begin
          if (off < MOffInClrip) v[j] = pend[src];
          else if (off < MOffSetie) v[j] = rect(src);
          else v[j] = en[src];
        end
      end
    end else if (off == MOffGenmsi) begin
      // A register of MSI delivery mode: zero while DM is 0, the fields again when DM returns
      // to 1 (register specification, section "genmsi").
      if (dm[d]) v = {genmsi_hart[d], 7'd0, genmsi_eiid[d]};
    end else if (in_range(off, MOffTarget1, MOffTargetEnd)) begin
      if (owned_active(d, i)) v = read_target(d, i);
    end else if (in_range(off, MOffIdc, MOffIdcEnd)) begin
      v = idc_read(d, off);
    end
    return v;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // External MSI failure
  // ---------------------------------------------------------------------------------------------
  // The external message msg failed (answered SLVERR or DECERR, or its B timed out): if it is
  // fresh (no sourcecfg or target write of its source and no domaincfg or msiaddrcfg write of
  // its domain since it was formed) and its source is still active in the sending domain, which
  // is still in MSI mode, the source is pending again by the rule of a setipnum write of that
  // domain and held (masked) until a write lifts it. Otherwise nothing changes: a re-pend never
  // reaches a source that another domain owns or that was reconfigured meanwhile.
  function bit msg_fresh(esk_model_msg_t msg);
    return msg.gen_src == cfg_gen_src[msg.src] && msg.gen_dom == cfg_gen_dom[msg.dom];
  endfunction

  function void msi_failed(esk_model_msg_t msg);
    if (msg.genmsi || !valid_src(msg.src) || msg.dom >= num_dom) return;
    if (!msg_fresh(msg)) return;
    if (!owned_active(msg.dom, msg.src) || !dm[msg.dom]) return;
    set_req(msg.dom, msg.src);
    masked[msg.src]   = 1'b1;
    err_held[msg.src] = 1'b1;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // IDCs
  // ---------------------------------------------------------------------------------------------
  function int unsigned idc_index(int unsigned d, int unsigned h);
    return d * num_idc + h;
  endfunction

  // IPRIO of source i as the IDC uses it.
  function int unsigned prio(int unsigned i);
    int unsigned p;
    p = 32'(target[i][7:0]) & ((32'd1 << cfg.IprioBits) - 1);
    return (p == 0) ? 1 : p;
  endfunction

  // Source i is a direct-mode candidate of the IDC of hart h in domain d.
  function bit idc_candidate(int unsigned d, int unsigned h, int unsigned i);
    if (!owned_active(d, i) || dm[d] || !pend[i] || !en[i]) return 1'b0;
    if (32'(target[i][31:18]) != h) return 1'b0;
    return m_idc_hart(cfg, d, h);
  endfunction

  // topi of the IDC of hart h in domain d: source in bits 25:16, IPRIO in 7:0; 0 when none.
  function logic [31:0] topi(int unsigned d, int unsigned h);
    int unsigned best;
    int unsigned best_p;
    int unsigned thr;
    if (!m_idc_hart(cfg, d, h)) return '0;
    thr    = 32'(ithreshold[idc_index(d, h)]);
    best   = 0;
    best_p = 0;
    for (int unsigned i = 1; i <= num_src; i++) begin
      if (idc_candidate(d, h, i) && (thr == 0 || prio(i) < thr)) begin
        if (best == 0 || prio(i) < best_p) begin
          best   = i;
          best_p = prio(i);
        end
      end
    end
    if (best == 0) return '0;
    return {6'd0, 10'(best), 8'd0, 8'(best_p)};
  endfunction

  // The line of the IDC of hart h in domain d; a domain in MSI mode adds nothing.
  function bit idc_line(int unsigned d, int unsigned h);
    int unsigned k;
    if (!m_idc_hart(cfg, d, h) || dm[d]) return 1'b0;
    k = idc_index(d, h);
    return ie[d] && idelivery[k] && (iforce[k] || topi(d, h) != 0);
  endfunction

  // The IDC hart and register of an offset in the IDC area; 0 when no IDC is there.
  function bit idc_decode(int unsigned d, logic [14:0] off, output int unsigned h,
                          output logic [4:0] r);
    h = (32'(off) - 32'(MOffIdc)) / MIdcStride;
    r = off[4:0];
    return m_idc_hart(cfg, d, h);
  endfunction

  function void idc_write(int unsigned d, logic [14:0] off, logic [31:0] w);
    int unsigned       h;
    logic        [4:0] r;
    int unsigned       k;
    if (!idc_decode(d, off, h, r)) return;
    k = idc_index(d, h);
    case (r)
      MIdcIdelivery:  idelivery[k] = w[0];
      MIdcIforce:     iforce[k] = w[0];
      MIdcIthreshold: ithreshold[k] = 8'(w & ((32'd1 << cfg.IprioBits) - 1));
      default:        ;  // topi and claimi ignore writes; reserved words
    endcase
  endfunction

  function logic [31:0] idc_read(int unsigned d, logic [14:0] off);
    int unsigned        h;
    logic        [ 4:0] r;
    int unsigned        k;
    logic        [31:0] t;
    if (!idc_decode(d, off, h, r)) return '0;
    k = idc_index(d, h);
    case (r)
      MIdcIdelivery:  return 32'(idelivery[k]);
      MIdcIforce:     return 32'(iforce[k]);
      MIdcIthreshold: return 32'(ithreshold[k]);
      MIdcTopi:       return topi(d, h);
      MIdcClaimi: begin
        t = topi(d, h);
        if (t == '0) iforce[k] = 1'b0;
        else pend[t[25:16]] = 1'b0;  // a level source follows its input again below
        follow_direct_levels();
        return t;
      end
      default:        return '0;
    endcase
  endfunction

endclass
