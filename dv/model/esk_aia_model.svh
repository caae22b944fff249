// esk_aia_model: the reference model of the whole block, as the scoreboard sees it.
//
// Function: the IMSIC aperture (write and read bursts), the APLIC slave (write and read bursts
// over the domains of esk_aplic_model), the wired inputs, the hart CSR ports, the interrupt
// lines of every hart, the list of external MSIs sent, and reset. Each bus method returns the
// expected AXI response; each CSR access the expected csr_rsp_t. Internal MSIs are applied to the
// model's interrupt files before the method returns; external MSIs are appended to ext_msis
// (address, data) for the scoreboard to match against the AXI master.
// Bus rules: register specification, sections "IMSIC aperture" and "Bus rules of the APLIC
// slave"; the control and status page at AplicBase + 0x2_0000 follows the APLIC slave's rules.
// At the APLIC slave an INCR beat past the 4 KiB page of the burst's start address answers
// SLVERR whatever its address and has no effect (register specification, "Interpretations",
// burst types and holes); a read beat so answered returns zero here.
// A read returns one response and one data word per beat; data of inactive byte lanes is zero
// here and not specified for the design.
// Lines: meip and seip of an IDC hart come from the IDCs of the machine-level (supervisor-level)
// direct-mode domains, ORed, while the machine (supervisor) file's eidelivery is 0x40000000, and
// from the file's own line otherwise (architecture specification, "IDC interfaces").
// External MSIs: ext_msi_done() takes the response (or timeout) of each external write, records
// errors and timeouts in the control and status page and re-pends the failing source when the
// message is fresh (esk_aplic_model::msi_failed).
// Power: clctrl SLEEP per cluster; a cluster is pending when one of its harts has meip, seip or
// sgeip; wake_expected(c) is asleep and pending (register specification, "Control and status
// page", cluster sleep), asleep being SLEEP = 1 or the release phase after SLEEP = 0 until the
// test has read ASLEEP = 0 (esk_csp_model::releasing); clstatus WAKE is that until the sleep
// period's wake handshake ended. The model takes SLEEP = 1 as asleep: ASLEEP follows SLEEP after
// the power controller's drain, which the untimed model does not have.
// Public methods: imsic_write/imsic_write1/imsic_read/imsic_read1 (aperture bursts),
// aplic_write/aplic_write32/aplic_read/aplic_read32 (APLIC slave bursts, the page included),
// aplic_decode (domain and offset of an address), csp_decode (offset in the control and status
// page), aplic_slave_decode (either), csp_read/csp_write (one page register), wire_set (a
// synchronized input level), csr_access (one hart CSR access), meip/seip/geip/sgeip/hgeip (the
// lines of a hart), idc_line (the OR of a hart's IDC lines at one level), hart_deliverable,
// cluster_pending, cluster_sleep, wake_expected (the wake rule), ext_msi_done (the B or timeout
// of an external MSI), claim_rollback (a claim whose answer was never taken), file_of (one
// interrupt file), set_file (replaces one), file_set (a set of one identity in one file),
// aplic_write_cancels (which sources a write beat would make ineligible had their messages not
// been sent), reset (the whole block), fabric_reset (a fabric reset alone). ext_msis lists the
// external MSIs not yet matched; sent_log every source message sent, for the scoreboard to pop.
// set_defer(hart, file, 1), by a caller that orders a file's sets itself (the scoreboard,
// esk_file_orders), makes file_set queue the file's sets in deferred_sets instead of applying
// them; reset keeps it.
class esk_aia_model;

  // The configuration is kept whole; this class reads only some of its fields.
  /* verilator lint_off UNUSEDSIGNAL */
  esk_pkg::esk_cfg_t          cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  esk_aperture_map            map;
  esk_aplic_model             aplic;
  esk_csp_model               csp;
  esk_imsic_file_model        files                  [];  // index hart * files_per_hart + file
  logic                [63:0] hgeie                  [];  // per hart
  int unsigned                fph;  // files per hart
  esk_model_msg_t             ext_msis               [$                                        ];
  // Every source message sent (internal and external), oldest first, for the scoreboard's
  // record of messages the block may still hold; its owner pops the entries.
  esk_model_sent_t            sent_log               [$                                        ];
  // Files whose sets are queued instead of applied (file_set), and the queue
  bit                         defer                  [];
  esk_model_file_set_t        deferred_sets          [$                                        ];

  function new(esk_pkg::esk_cfg_t cfg_in);
    string err;
    err = m_cfg_error(cfg_in);
    if (err != "") $fatal(1, "esk_aia_model: illegal configuration: %s", err);
    cfg   = cfg_in;
    fph   = m_files_per_hart(cfg);
    map   = new(cfg);
    csp   = new(cfg);
    aplic = new(cfg, map, csp);
    files = new[cfg.NumHarts * fph];
    // eidelivery 0x40000000 exists in the machine and supervisor files of the IDC harts.
    foreach (files[f]) begin
      files[f] = new(cfg.NumIds, cfg.HartXlen, (f / fph) < cfg.NumIdcHarts && (f % fph) <= MFileS);
    end
    hgeie = new[cfg.NumHarts];
    defer = new[cfg.NumHarts * fph];
    foreach (defer[f]) defer[f] = 1'b0;
    reset();
  endfunction

  function void reset();
    foreach (files[f]) files[f].reset();
    foreach (hgeie[h]) hgeie[h] = '0;
    aplic.reset();
    csp.reset();
    ext_msis.delete();
    sent_log.delete();
    deferred_sets.delete();
  endfunction

  // A fabric reset alone: every file, hgeie, the APLIC and the page's fabric registers are
  // reset; the page's always-on state (cluster sleep and wake, the denial cause) is kept.
  function void fabric_reset();
    foreach (files[f]) files[f].reset();
    foreach (hgeie[h]) hgeie[h] = '0;
    aplic.reset();
    csp.fabric_reset();
    ext_msis.delete();
    sent_log.delete();
    deferred_sets.delete();
  endfunction

  function esk_imsic_file_model file_of(int unsigned hart, int unsigned file);
    return files[hart*fph+file];
  endfunction

  // Replaces the state of one file (a caller that chose among states of it, esk_file_orders).
  function void set_file(int unsigned hart, int unsigned file, esk_imsic_file_model fm);
    files[hart*fph+file] = fm;
  endfunction

  function void set_defer(int unsigned hart, int unsigned file, bit value);
    defer[hart*fph+file] = value;
  endfunction

  // seteipnum of identity id in a file, by the aperture or an internal message of the APLIC: a
  // value of 0 or above NumIds is ignored. In a deferred file the set is not applied but queued
  // in deferred_sets, for a caller that orders it against the file's other events itself.
  function void file_set(int unsigned hart, int unsigned file, logic [31:0] id);
    esk_model_file_set_t fs;
    if (!defer[hart*fph+file]) begin
      file_of(hart, file).set_pending(id);
    end else if (id >= 32'd1 && id <= 32'(cfg.NumIds)) begin
      fs.hart = hart;
      fs.file = file;
      fs.id   = int'(id);
      deferred_sets.push_back(fs);
    end
  endfunction

  // The APLIC's messages: internal ones set their file, external ones are recorded.
  function void drain();
    esk_model_msg_t      msg;
    esk_model_sent_t     sent;
    esk_imsic_file_model fm;
    while (aplic.outbox.size() != 0) begin
      msg        = aplic.outbox.pop_front();
      sent.msg   = msg;
      sent.prior = 1'b0;
      if (msg.internal) begin
        fm         = file_of(msg.hart, msg.file);
        sent.prior = fm.eip[msg.id];
        file_set(msg.hart, msg.file, 32'(msg.id));
      end else begin
        ext_msis.push_back(msg);
      end
      if (!msg.genmsi && msg.src != 0) sent_log.push_back(sent);
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // IMSIC aperture
  // ---------------------------------------------------------------------------------------------
  // A write burst: data and strb hold one entry per beat (len + 1). Returns the B response.
  function logic [1:0] imsic_write(logic [63:0] addr, logic [63:0] data[$], logic [7:0] strb[$],
                                   logic [1:0] burst, int unsigned len, int unsigned size);
    logic        [ 1:0] resp;
    logic        [63:0] a;
    int unsigned        hart;
    int unsigned        file;
    resp = MRespOkay;
    if (data.size() <= len || strb.size() <= len) begin
      $fatal(1, "esk_aia_model: imsic_write needs %0d data and strobe beats", len + 1);
    end
    for (int unsigned n = 0; n <= len; n++) begin
      a = beat_addr(addr, burst, len, size, n);
      if (map.decode(a, hart, file) != ApFile) begin
        resp = resp_max(resp, MRespDecerr);
      end else if (burst != MBurstIncr) begin
        resp = resp_max(resp, MRespSlverr);
      end else if (a[11:3] == 9'd0) begin
        if (strb[n][3:0] == 4'hF) file_set(hart, file, data[n][31:0]);
        if (strb[n][7:4] == 4'hF) file_set(hart, file, bswap32(data[n][63:32]));
      end
    end
    return resp;
  endfunction

  // A single-beat 64-bit INCR write.
  function logic [1:0] imsic_write1(logic [63:0] addr, logic [63:0] data, logic [7:0] strb);
    logic [63:0] dq[$];
    logic [ 7:0] sq[$];
    dq.push_back(data);
    sq.push_back(strb);
    return imsic_write(addr, dq, sq, MBurstIncr, 0, 3);
  endfunction

  // A read burst: one response and one data word per beat.
  function void imsic_read(logic [63:0] addr, logic [1:0] burst, int unsigned len,
                           int unsigned size, output logic [1:0] resp[$],
                           output logic [63:0] data[$]);
    // A read changes nothing: the decoded hart and file are not needed.
    /* verilator lint_off UNUSEDSIGNAL */
    int unsigned hart;
    int unsigned file;
    /* verilator lint_on UNUSEDSIGNAL */
    resp.delete();
    data.delete();
    for (int unsigned n = 0; n <= len; n++) begin
      if (map.decode(beat_addr(addr, burst, len, size, n), hart, file) != ApFile) begin
        resp.push_back(MRespDecerr);
      end else if (burst != MBurstIncr) begin
        resp.push_back(MRespSlverr);
      end else begin
        resp.push_back(MRespOkay);
      end
      data.push_back('0);
    end
  endfunction

  function logic [1:0] imsic_read1(logic [63:0] addr, output logic [63:0] data);
    logic [ 1:0] rq[$];
    logic [63:0] dq[$];
    imsic_read(addr, MBurstIncr, 0, 3, rq, dq);
    data = dq[0];
    return rq[0];
  endfunction

  // ---------------------------------------------------------------------------------------------
  // APLIC slave
  // ---------------------------------------------------------------------------------------------
  // Domain of an address; returns 0 when the address is in no configured domain region.
  function bit aplic_decode(logic [63:0] a, output int unsigned d, output logic [14:0] off);
    logic [63:0] rel;
    d   = 0;
    off = '0;
    if (a < cfg.AplicBase) return 1'b0;
    rel = a - cfg.AplicBase;
    if (rel >= 64'(cfg.NumDomains) * 64'(MDomainSize)) return 1'b0;
    d   = int'(rel / 64'(MDomainSize));
    off = rel[14:0];
    return 1'b1;
  endfunction

  // Offset of an address in the control and status page; returns 0 when it is not in the page.
  function bit csp_decode(logic [63:0] a, output logic [11:0] off);
    logic [63:0] rel;
    off = '0;
    if (a < cfg.AplicBase) return 1'b0;
    rel = a - cfg.AplicBase;
    if (rel < 64'(MCspOffset) || rel >= 64'(MCspOffset) + 64'(MCspSize)) return 1'b0;
    off = rel[11:0];
    return 1'b1;
  endfunction

  // The address is served by the APLIC slave: a domain region or the control and status page.
  function bit aplic_slave_decode(logic [63:0] a);
    // Only whether the address decodes is needed here.
    /* verilator lint_off UNUSEDSIGNAL */
    int unsigned        d;
    logic        [14:0] off;
    logic        [11:0] coff;
    /* verilator lint_on UNUSEDSIGNAL */
    return aplic_decode(a, d, off) || csp_decode(a, coff);
  endfunction

  function void csp_write(logic [11:0] off, logic [31:0] w);
    csp.write(off, w);
  endfunction

  function logic [31:0] csp_read(logic [11:0] off);
    int c;
    c = csp.cluster_of(off);
    if (csp.is_clstatus(off)) begin
      return (32'(cluster_pending(c)) << MClPending) | (32'(cl_wake_status(c)) << MClWake) |
          (32'(csp.sleep[c]) << MClAsleep);
    end
    return csp.read(off);
  endfunction

  // An INCR beat at a outside the 4 KiB page of its burst's start address (APLIC slave rule).
  function bit aplic_beat_past_page(logic [63:0] start, logic [63:0] a, logic [1:0] burst);
    return burst == MBurstIncr && (a >> 12) != (start >> 12);
  endfunction

  function logic [1:0] aplic_write(logic [63:0] addr, logic [63:0] data[$], logic [7:0] strb[$],
                                   logic [1:0] burst, int unsigned len, int unsigned size);
    logic        [ 1:0] resp;
    int unsigned        d;
    logic        [14:0] off;
    logic        [11:0] coff;
    logic        [63:0] a;
    resp = MRespOkay;
    if (data.size() <= len || strb.size() <= len) begin
      $fatal(1, "esk_aia_model: aplic_write needs %0d data and strobe beats", len + 1);
    end
    for (int unsigned n = 0; n <= len; n++) begin
      a = beat_addr(addr, burst, len, size, n);
      if (aplic_beat_past_page(addr, a, burst)) begin
        resp = resp_max(resp, MRespSlverr);
      end else if (!aplic_slave_decode(a)) begin
        resp = resp_max(resp, MRespDecerr);
      end else if (burst != MBurstIncr) begin
        resp = resp_max(resp, MRespSlverr);
      end else if (csp_decode(a, coff)) begin
        coff[2:0] = 3'd0;
        if (strb[n][3:0] == 4'hF) csp_write(coff, data[n][31:0]);
        if (strb[n][7:4] == 4'hF) csp_write(coff | 12'h4, data[n][63:32]);
      end else begin
        void'(aplic_decode(a, d, off));
        off[2:0] = 3'd0;
        // The lower register first: its effects are complete before the upper one is written.
        if (strb[n][3:0] == 4'hF) aplic.reg_write(d, off, data[n][31:0]);
        drain();
        if (strb[n][7:4] == 4'hF) aplic.reg_write(d, off | 15'h4, data[n][63:32]);
        drain();
      end
    end
    return resp;
  endfunction

  // What one APLIC write beat (address a, one 64-bit data word and its strobes, burst type)
  // would do to the sources srcs had their messages not been sent: each is taken as pending with
  // the value in pend_in (1 for a message the model sent at an earlier event and the block may
  // still hold in its notifier), the beat's registers are applied, and for each source cancels
  // says whether it is no longer eligible (by the commit-point rule the block then cancels a
  // message it still holds) and pend_out its pending bit then. Nothing of the model changes and
  // nothing is sent; a beat outside the domain regions, of another burst type or to genmsi is
  // taken as changing nothing.
  function void aplic_write_cancels(logic [63:0] a, logic [63:0] data, logic [7:0] strb,
                                    logic [1:0] burst, int unsigned srcs[$], bit pend_in[$],
                                    output bit cancels[$], output bit pend_out[$]);
    int unsigned        d;
    logic        [14:0] off;
    aplic.cf_begin(srcs, pend_in);
    if (burst == MBurstIncr && aplic_decode(a, d, off)) begin
      off[2:0] = 3'd0;
      if (off != MOffGenmsi) begin
        if (strb[3:0] == 4'hF) aplic.reg_write(d, off, data[31:0]);
        if (strb[7:4] == 4'hF) aplic.reg_write(d, off | 15'h4, data[63:32]);
      end
    end
    aplic.cf_end(srcs, cancels, pend_out);
  endfunction

  // A single-beat write of one 32-bit register (4-byte aligned address, size 2).
  function logic [1:0] aplic_write32(logic [63:0] addr, logic [31:0] value);
    logic [63:0] dq[$];
    logic [ 7:0] sq[$];
    dq.push_back(addr[2] ? {value, 32'd0} : {32'd0, value});
    sq.push_back(addr[2] ? 8'hF0 : 8'h0F);
    return aplic_write(addr, dq, sq, MBurstIncr, 0, 2);
  endfunction

  function void aplic_read(logic [63:0] addr, logic [1:0] burst, int unsigned len,
                           int unsigned size, output logic [1:0] resp[$],
                           output logic [63:0] data[$]);
    int unsigned        d;
    logic        [14:0] off;
    logic        [11:0] coff;
    logic        [63:0] a;
    logic        [63:0] v;
    int unsigned        first_lane;
    int unsigned        last_lane;
    int unsigned        size_mask;
    resp.delete();
    data.delete();
    for (int unsigned n = 0; n <= len; n++) begin
      a = beat_addr(addr, burst, len, size, n);
      v = '0;
      if (aplic_beat_past_page(addr, a, burst)) begin
        resp.push_back(MRespSlverr);
      end else if (!aplic_slave_decode(a)) begin
        resp.push_back(MRespDecerr);
      end else if (burst != MBurstIncr) begin
        resp.push_back(MRespSlverr);
      end else begin
        void'(aplic_decode(a, d, off));
        // Active byte lanes of the beat: from its address to the end of its size-aligned
        // container within the 8-byte word.
        size_mask  = (1 << size) - 1;
        first_lane = 32'(a[2:0]);
        last_lane  = (first_lane & ~size_mask) + size_mask;
        if (last_lane > 7) last_lane = 7;
        off[2:0] = 3'd0;
        if (csp_decode(a, coff)) begin
          coff[2:0] = 3'd0;
          if (first_lane <= 3) v[31:0] = csp_read(coff);
          if (last_lane >= 4) v[63:32] = csp_read(coff | 12'h4);
        end else begin
          if (first_lane <= 3) v[31:0] = aplic.reg_read(d, off);
          if (last_lane >= 4) v[63:32] = aplic.reg_read(d, off | 15'h4);
          drain();
        end
        resp.push_back(MRespOkay);
      end
      data.push_back(v);
    end
  endfunction

  // A single-beat read of one 32-bit register (size 2); returns the register's value.
  function logic [1:0] aplic_read32(logic [63:0] addr, output logic [31:0] value);
    logic [ 1:0] rq[$];
    logic [63:0] dq[$];
    aplic_read(addr, MBurstIncr, 0, 2, rq, dq);
    value = addr[2] ? dq[0][63:32] : dq[0][31:0];
    return rq[0];
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Wired inputs
  // ---------------------------------------------------------------------------------------------
  // The input of source src as the gateway sees it after synchronization.
  function void wire_set(int unsigned src, bit level);
    aplic.wire_set(src, level);
    drain();
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Hart CSR port
  // ---------------------------------------------------------------------------------------------
  function logic [63:0] hgeip(int unsigned hart);
    logic [63:0] v;
    v = '0;
    for (int unsigned g = 1; g <= cfg.NumGuests && g < cfg.HartXlen; g++) begin
      v[g] = file_of(hart, MFileS + g).line();
    end
    return v;
  endfunction

  function logic [63:0] hgeie_mask();
    logic [63:0] m;
    m = '0;
    for (int unsigned g = 1; g <= cfg.NumGuests && g < cfg.HartXlen; g++) m[g] = 1'b1;
    return m;
  endfunction

  function esk_pkg::csr_rsp_t csr_access(int unsigned hart, esk_pkg::csr_req_t req);
    esk_pkg::csr_rsp_t        rsp;
    logic              [63:0] wdata;
    logic              [63:0] rdata;
    int unsigned              file;
    bit                       error;
    wdata = req.wdata;
    if (cfg.HartXlen == 32) wdata[63:32] = '0;
    rdata = '0;
    error = 1'b0;
    file  = 0;
    if (req.csr == esk_pkg::CsrRegIreg || req.csr == esk_pkg::CsrRegTopei) begin
      case (req.priv)
        esk_pkg::PrivM: file = MFileM;
        esk_pkg::PrivS: file = MFileS;
        esk_pkg::PrivVs: begin
          if (req.vgein == '0 || 32'(req.vgein) > cfg.NumGuests) error = 1'b1;
          else file = MFileS + int'(req.vgein);
        end
        default:        error = 1'b1;
      endcase
      if (!error) return file_of(hart, file).access(req);
    end else if (req.csr == esk_pkg::CsrRegHgeip) begin
      if (req.op != esk_pkg::CsrOpRead) error = 1'b1;
      else rdata = hgeip(hart);
    end else begin  // hgeie
      rdata       = hgeie[hart];
      hgeie[hart] = csr_apply(req.op, hgeie[hart], wdata) & hgeie_mask();
    end
    if (error) rdata = '0;
    if (cfg.HartXlen == 32) rdata[63:32] = '0;
    rsp.rdata = rdata;
    rsp.error = error;
    return rsp;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Interrupt lines of hart h
  // ---------------------------------------------------------------------------------------------
  // The OR of the lines of hart h's IDCs in the machine-level (machine = 1) or supervisor-level
  // domains.
  function bit idc_line(int unsigned hart, bit machine);
    bit v;
    v = 1'b0;
    for (int unsigned d = 0; d < cfg.NumDomains; d++) begin
      if (aplic.is_machine(d) == machine) v |= aplic.idc_line(d, hart);
    end
    return v;
  endfunction

  function bit meip(int unsigned hart);
    if (file_of(hart, MFileM).aplic_direct()) return idc_line(hart, 1'b1);
    return file_of(hart, MFileM).line();
  endfunction

  function bit seip(int unsigned hart);
    if (file_of(hart, MFileS).aplic_direct()) return idc_line(hart, 1'b0);
    return file_of(hart, MFileS).line();
  endfunction

  // geip[g-1] is the line of guest file g (bit g of hgeip).
  function logic [MMaxGuests-1:0] geip(int unsigned hart);
    logic [MMaxGuests-1:0] v;
    v = '0;
    for (int unsigned g = 1; g <= cfg.NumGuests; g++) begin
      v[g-1] = file_of(hart, MFileS + g).line();
    end
    return v;
  endfunction

  function bit sgeip(int unsigned hart);
    return |({geip(hart), 1'b0} & hgeie[hart]);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Cluster sleep and wake
  // ---------------------------------------------------------------------------------------------
  // A hart has a deliverable interrupt: meip, seip, or a guest line whose hgeie bit is set.
  function bit hart_deliverable(int unsigned hart);
    return meip(hart) || seip(hart) || sgeip(hart);
  endfunction

  function bit cluster_pending(int unsigned c);
    for (int unsigned k = 0; k < cfg.HartsPerCluster; k++) begin
      if (hart_deliverable(c * cfg.HartsPerCluster + k)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function bit cluster_sleep(int unsigned c);
    return csp.sleep[c];
  endfunction

  // The cluster is asleep (SLEEP = 1, or SLEEP = 0 while the release has not ended) and an
  // interrupt is deliverable to one of its harts (architecture specification, "Power and quiesce
  // interfaces"; power controller unit page, "Cluster sleep and wake": the wake is raised in
  // every phase in which the cluster is ASLEEP, and again after each acknowledge while this
  // holds). The model takes SLEEP = 1 as asleep from the write on: the quiesce before ASLEEP,
  // which raises no wake, is shorter than the scoreboard's wake bound.
  function bit wake_expected(int unsigned c);
    return (csp.sleep[c] || csp.releasing[c]) && cluster_pending(c);
  endfunction

  // clstatus WAKE once the cluster's handshakes have settled: the wake is expected (before the
  // first handshake of the sleep period ends; after it, WAKE is free while the wake is expected,
  // wake_free, since a new request follows each acknowledge).
  function bit cl_wake_status(int unsigned c);
    return wake_expected(c) && !csp.wake_done[c];
  endfunction

  // clstatus WAKE of cluster c may read either value: a handshake of this sleep period ended and
  // the wake is still expected, so requests follow one another.
  function bit wake_free(int unsigned c);
    return csp.wake_done[c] && wake_expected(c);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // External MSI completion and claim rollback
  // ---------------------------------------------------------------------------------------------
  // The external MSI msg was answered resp (its B), or timed out (timeout = 1, resp unused).
  // SLVERR, DECERR and a timeout are recorded and re-pend the source by the rule of
  // esk_aplic_model::msi_failed (a fresh message of a source still in its domain). A timeout
  // retires the write: its late B, if one comes, completes nothing, and the caller does not
  // pass it here (architecture specification, "AXI master to notifier").
  function void ext_msi_done(esk_model_msg_t msg, logic [1:0] resp, bit timeout);
    if (timeout) begin
      csp.record_msi_err(msg.src, msg.dom, msg.genmsi, 1'b1, 2'b00, msg.addr);
    end else if (resp != MRespSlverr && resp != MRespDecerr) begin
      return;
    end else begin
      csp.record_msi_err(msg.src, msg.dom, msg.genmsi, 1'b0, resp, msg.addr);
    end
    aplic.msi_failed(msg);
    aplic.deliver();
    drain();
  endfunction

  // A claim of identity id in file f of hart h whose answer the hart never took (its cluster was
  // reset): the claim is rolled back, the identity is pending again.
  function void claim_rollback(int unsigned hart, int unsigned file, int unsigned id);
    esk_imsic_file_model fm;
    fm = file_of(hart, file);
    if (id >= 1 && id <= cfg.NumIds) fm.eip[id] = 1'b1;
  endfunction

endclass
