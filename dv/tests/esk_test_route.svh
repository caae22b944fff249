// esk_test_route: APLIC messages whose target does not fit the block's files are masked or
// refused, never misrouted (register specification, sections "MSI address", "target[i]",
// "Control and status page"; architecture specification, section "APLIC-to-file message
// path").
//
// The scoreboard holds every port here (nothing goes to the model): each case is judged at the
// ports by an oracle typed from the specification. A case configures one source in Detached
// mode (the root, or delegated to the first child domain), sets it pending with setipnum, waits,
// then reads eip of its EIID in every file of every hart, the MSI manager port's writes and the
// control and status page's routeerrcount and routeerrlast:
//   * refused: no file changed, no external write, routeerrcount one higher, routeerrlast V with
//     the source and domain;
//   * masked or refused (kept for cases the register specification leaves open; none here):
//     at most the one file the masked guest index names changed (else refused as above), never
//     a file of another hart, no external write;
//   * delivered: exactly the expected file, or exactly one external write of the expected
//     address and data (the MSI address formula typed here), routeerrcount unchanged.
// Cases: guest indices NumGuests+1 .. 63 of hart 0, refused (a guest index must name the
// target's own guest file; at bring-up guests 2 and 3 would land on hart 1, 4..7 leave the
// aperture); hart indices whose bits do not fit LHXW/HHXW (bring-up 2
// and 3) from both domains; at tensor-array an in-aperture address naming no file (a machine
// base inside the region's hole; bring-up has no hole inside its regions); an external base with
// a hart index and a guest index beyond the block's own files (legal, sent); more refused
// genmsi messages than messages in flight, then a good one (a dropped message frees its slot);
// a sourcecfg write with D = 1 in the leaf child domain leaves the register 0.
class esk_test_route extends esk_test_port_base;

  int unsigned next_eiid;
  int unsigned next_src;
  int unsigned cases;


  typedef enum int unsigned {
    ExpRefused,
    ExpMaskOrRefuse,
    ExpFile,
    ExpExternal
  } exp_e;

  function new(esk_env env_in);
    super.new(env_in, "route");
    claim(ChkCsr);
    claim(ChkAxiR);
    claim(ChkLine);
    watchdog_cycles = 3000000;
  endfunction

  // The last hart of domain d's hart set.
  function int unsigned last_hart(int unsigned d);
    int unsigned h;
    h = 0;
    for (int unsigned k = 0; k < cfg.NumHarts; k++) if (cfg.DomainHarts[d][k]) h = k;
    return h;
  endfunction

  // Waits for the message, then judges the outcome. exp_k is the expected file index (ExpFile,
  // or the one file a masked guest names for ExpMaskOrRefuse, or -1 when masking names no
  // file); exp_addr the external address (ExpExternal).
  task judge(string what, exp_e kind, int exp_k, longint unsigned exp_addr, int unsigned eiid,
             int unsigned d, int unsigned src, bit genmsi, logic [31:0] count_before);
    int unsigned        hits        [$];
    logic        [31:0] count_after;
    logic        [31:0] last;
    bit                 refused;
    bit                 ext_ok;
    env.wait_fabric(400);
    files_with(eiid, hits);
    csp_read(CspRouteErrCount, count_after);
    csp_read(CspRouteErrLast, last);
    cases++;
    what = $sformatf("route %s (domain %0d, source %0d, EIID %0d)", what, d, src, eiid);
    foreach (hits[k]) begin
      if (!((kind == ExpFile || kind == ExpMaskOrRefuse) && int'(hits[k]) == exp_k)) begin
        env.sb.mismatch($sformatf(
                        "%s: delivered to file %0d of hart %0d",
                        what,
                        hits[k] % files_per_hart(),
                        hits[k] / files_per_hart()
                        ));
      end
    end
    ext_ok = 1'b0;
    foreach (env.sb.held_msi_writes[k]) begin
      if (kind == ExpExternal && !ext_ok && env.sb.held_msi_writes[k].addr == exp_addr &&
          env.sb.held_msi_data[k].data[32*exp_addr[2]+:32] == 32'(eiid)) begin
        ext_ok = 1'b1;
      end else begin
        env.sb.mismatch($sformatf(
                        "%s: external write to 0x%0h data 0x%016h",
                        what,
                        env.sb.held_msi_writes[k].addr,
                        env.sb.held_msi_data[k].data
                        ));
      end
    end
    env.sb.held_msi_writes.delete();
    env.sb.held_msi_data.delete();
    refused = (kind == ExpRefused) || (kind == ExpMaskOrRefuse && hits.size() == 0);
    if (kind == ExpFile && hits.size() == 0) env.sb.mismatch({what, ": not delivered"});
    if (kind == ExpExternal && !ext_ok) begin
      env.sb.mismatch($sformatf("%s: no external write to 0x%0h", what, exp_addr));
    end
    if (refused) begin
      if (count_after != count_before + 1) begin
        env.sb.mismatch(
            $sformatf(
            "%s: refused, routeerrcount %0d, expected %0d", what, count_after, count_before + 1));
      end
      // routeerrlast: V 0, GENMSI 3, DOM 9:8, SRC 26:16
      if (last[0] != 1'b1 || last[3] != genmsi || 32'(last[9:8]) != d ||
          (!genmsi && 32'(last[26:16]) != src)) begin
        env.sb.mismatch($sformatf("%s: refused, routeerrlast 0x%08h", what, last));
      end
    end else if (count_after != count_before) begin
      env.sb.mismatch(
          $sformatf(
          "%s: not refused, routeerrcount %0d, expected %0d", what, count_after, count_before));
    end
    env.sb.checks[ChkAxiR] += 2;
    foreach (hits[k]) clear_eip(hits[k], eiid);
  endtask

  // One message of a source aimed at (hart index, guest); the source is cleared afterwards.
  task source_case(string what, int unsigned d, int unsigned hart_index, int unsigned guest,
                   exp_e kind, int exp_k, longint unsigned exp_addr);
    logic        [31:0] count0;
    int unsigned        src;
    int unsigned        eiid;
    src       = next_src;
    eiid      = next_eiid;
    next_src  = (next_src % cfg.NumSources) + 1;
    next_eiid = (next_eiid % cfg.NumIds) + 1;
    config_source(d, src, hart_index, guest, eiid);
    csp_read(CspRouteErrCount, count0);
    reg_wr(d, OffSetipnum, 32'(src));
    judge(what, kind, exp_k, exp_addr, eiid, d, src, 1'b0, count0);
    // The source (held pending after a refusal) is cleared and made inactive again.
    reg_wr(d, OffClripnum, 32'(src));
    reg_wr(d, OffSourcecfg + 4 * (src - 1), 32'(esk_pkg::SmInactive));
  endtask

  virtual task body();
    int unsigned        bad_hart;
    int unsigned        fit;
    logic        [31:0] count0;
    logic        [31:0] v;
    int unsigned        eiid;
    int unsigned        hits     [$];
    cases     = 0;
    next_eiid = 1;
    next_src  = 1;
    own_ports();
    domaincfg(0, 1'b1, 1'b1);
    domaincfg(1, 1'b1, 1'b1);
    msiaddr_own();
    env.sb.checks[ChkAxiB] += 6;
    // Reachable first: the case machinery sees a good message.
    source_case("machine file of hart 0", 0, 0, 0, ExpFile, esk_pkg::FileM, 0);
    source_case("supervisor file of the first child domain's last hart", 1, last_hart(1), 0,
                ExpFile, last_hart(1) * files_per_hart() + esk_pkg::FileS, 0);
    source_case("last guest file of hart 0", 1, 0, cfg.NumGuests, ExpFile,
                esk_pkg::FileS + cfg.NumGuests, 0);
    // Guest indices beyond the hart's guest files: refused (never masked onto another file).
    for (int unsigned g = cfg.NumGuests + 1; g < 64; g++) begin
      if (g > cfg.NumGuests + 4 && g != 63 && g != (1 << esk_pkg::guest_sel_w(
              cfg
          )) && g != (1 << esk_pkg::guest_sel_w(
              cfg
          )) + 1) begin
        continue;
      end
      // The file an address names must be the target's own (its hart and guest): no file of
      // the block is guest g's here, so whatever the address names, the message is refused.
      source_case($sformatf("guest %0d of hart 0", g), 1, 0, g, ExpRefused, 0, 0);
    end
    // Hart indices whose bits do not fit LHXW and HHXW: refused, from both domains.
    fit = 1 << (cfg.HartIdxBits + cfg.GroupBits);
    for (int unsigned n = 0; n < 3; n++) begin
      bad_hart = (n == 0) ? fit : (n == 1) ? fit + 1 : 16383;
      source_case($sformatf("machine file of hart index %0d", bad_hart), 0, bad_hart, 0, ExpRefused,
                  0, 0);
      source_case($sformatf("supervisor file of hart index %0d", bad_hart), 1, bad_hart, 0,
                  ExpRefused, 0, 0);
    end
    // An aperture address that names no file: the machine base moved into the hole after the
    // last hart of group 0 (tensor-array: offsets 0x8000-0xFF_FFFF of each group).
    if (cfg.GroupBits != 0 && (1 << (cfg.HartIdxBits + 12)) < (1 << (cfg.GroupShift + 24))) begin
      msiaddr((cfg.ImsicMBase >> 12) + (1 << cfg.HartIdxBits), cfg.ImsicSBase >> 12,
              cfg.HartIdxBits, cfg.GroupBits, cfg.GroupShift, 0, esk_pkg::guest_sel_w(cfg));
      source_case("machine base inside the aperture's hole", 0, 0, 0, ExpRefused, 0, 0);
      msiaddr_own();
    end else begin
      $display("%s", $sformatf({"TEST route: no hole inside the aperture's regions in this ",
                                "configuration: the in-aperture hole case is not run"}));
    end
    // External targets beyond the block's own files stay legal: bases outside the aperture,
    // wide hart fields.
    msiaddr(64'h8_0000, 64'h9_0000, 7, 0, 0, 0, 3);
    source_case("external machine target, hart index 100", 0, 100, 0, ExpExternal, 0, msi_addr(
                1'b0, 100, 0));
    source_case("external supervisor target, hart index 1, guest 5", 1, 1, 5, ExpExternal, 0,
                msi_addr(1'b1, 1, 5));
    msiaddr_own();
    // Refused genmsi messages, more than the messages in flight, then a good one: a dropped
    // message frees its slot.
    for (int unsigned n = 0; n < cfg.MsiInFlight + 2; n++) begin
      eiid      = next_eiid;
      next_eiid = (next_eiid % cfg.NumIds) + 1;
      csp_read(CspRouteErrCount, count0);
      genmsi(0, fit, eiid);
      judge($sformatf("genmsi %0d to hart index %0d", n, fit), ExpRefused, 0, 0, eiid, 0, 0, 1'b1,
            count0);
    end
    eiid      = next_eiid;
    next_eiid = (next_eiid % cfg.NumIds) + 1;
    csp_read(CspRouteErrCount, count0);
    genmsi(0, 0, eiid);
    judge("genmsi to hart 0 after the refused ones", ExpFile, esk_pkg::FileM, 0, eiid, 0, 0, 1'b1,
          count0);
    // A leaf domain ignores D: a sourcecfg write with D = 1 leaves the register 0.
    config_source(1, 5, 0, 0, 1);
    reg_wr(1, OffSourcecfg + 4 * (5 - 1), 32'h401);
    reg_rd(1, OffSourcecfg + 4 * (5 - 1), v);
    if (v != 32'd0) begin
      env.sb.mismatch(
          $sformatf("route: sourcecfg write 0x401 in the leaf domain reads 0x%08h, expected 0", v));
    end
    reg_rd(1, OffSetie, v);
    if (v[5] != 1'b0)
      env.sb.mismatch("route: the source made 0 by D = 1 in the leaf domain is still enabled");
    reg_wr(0, OffSourcecfg + 4 * (5 - 1), 32'(esk_pkg::SmInactive));
    $display("TEST route: %0d cases", cases);
    release_ports();
  endtask

endclass
