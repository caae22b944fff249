// esk_test_idc_regs: directed test of every IDC register and rule, on both configurations.
//
// Stimulus, from the register specification (sections "domaincfg", "target[i]", "Interrupt
// delivery controllers (IDC)", "Interpretations"): domaincfg.DM written both ways in every
// domain (writable where the hart set holds an IDC hart, read-only 1 elsewhere); the IDC
// structures of harts outside the domain's IDC harts and the reserved words of a structure
// (read zero, writes ignored); then for every IDC (domain d, hart h), with the hart's M or S file
// at eidelivery 0x40000000: reset values; idelivery, iforce and ithreshold WARL (topi read under
// the maximum ithreshold); iforce (a line with topi 0, under IE and idelivery and ithreshold 1,
// cleared by a claimi that returns 0); five Edge1 sources aimed at h with IPRIOs 4, 2, 2, 6
// and 2 (the last at the domain's highest source number) set by setipnum: topi and the line
// under ithreshold 0, 3, 2, 1 and the maximum; the claimi loop (lowest IPRIO first, ties to the
// lowest source); a Level1 source (pending follows the input:
// claimi, clripnum and setipnum do not change it); a Detached source (setipnum, claimi clears);
// the target's IPRIO WARL (0 read as 1, IprioBits bits, bits 17:8 zero). Last, per domain, a
// pending Detached source aimed in turn at hart indices that are not IDC harts of the domain:
// NumIdcHarts, each IDC hart plus the power of two at or above NumIdcHarts (indices that share
// their low bits with an IDC hart), the last hart and the largest Hart Index; the target reads
// back as written, no IDC of the domain shows the source and the source stays pending, until
// it is aimed at an IDC hart and that IDC delivers it.
// Checks: every response and line level against the reference model (scoreboard); every value
// read and every line level above also against the value the specification gives for this
// stimulus (the test's own oracle).
class esk_test_idc_regs extends esk_test_idc_base;

  function new(esk_env env_in);
    super.new(env_in, "idc_regs");
    claim(ChkAxiB);
    claim(ChkAxiR);
    claim(ChkCsr);
    claim(ChkLine);
  endfunction

  virtual task body();
    for (int unsigned d = 0; d < cfg.NumDomains; d++) dm_rules(d);
    for (int unsigned d = 0; d < cfg.NumDomains; d++) empty_structures(d);
    for (int unsigned d = 0; d < cfg.NumDomains; d++) begin
      if (!has_idc(d)) continue;
      direct_init(d);
      for (int unsigned h = 0; h < cfg.NumIdcHarts; h++) begin
        if (is_idc_hart(d, h)) one_idc(d, h);
      end
      other_hart_targets(d);
    end
    if (checks_done == 0) env.sb.mismatch("idc_regs: no check of the test's own oracle ran");
    $display("idc_regs: %0d checks against the specification's values", checks_done);
  endtask

  // DM writable only in a domain with IDC harts; domaincfg reads 0x80 in 31:24, BE 0.
  task dm_rules(int unsigned d);
    logic [31:0] dm_ro;
    dm_ro = has_idc(d) ? 32'h0 : 32'h4;
    reg_expect(d, OffDomaincfg, 32'h8000_0000 | dm_ro, "reset");
    domaincfg(d, 1'b0, 1'b1);
    reg_expect(d, OffDomaincfg, 32'h8000_0004, "DM written 1");
    env.aplic_write(d, OffDomaincfg, 32'hFFFF_FEFB);  // every bit but IE and DM
    reg_expect(d, OffDomaincfg, 32'h8000_0000 | dm_ro, "DM written 0, read-only bits written 1");
    domaincfg(d, 1'b1, 1'b0);
    reg_expect(d, OffDomaincfg, 32'h8000_0100 | dm_ro, "IE 1, DM written 0");
    domaincfg(d, 1'b0, 1'b1);
  endtask

  // Structures of harts that are not IDC harts of d, and reserved words, read zero.
  task empty_structures(int unsigned d);
    int unsigned hs[$];
    hs.push_back(0);
    hs.push_back(cfg.NumIdcHarts);
    hs.push_back(cfg.NumHarts - 1);
    hs.push_back(255);
    foreach (hs[k]) begin
      if (is_idc_hart(d, hs[k]) || idc_off(hs[k], IdcClaimi) > 32'h7FFF) continue;
      idc_write(d, hs[k], IdcIdelivery, 32'd1);
      idc_write(d, hs[k], IdcIforce, 32'd1);
      idc_write(d, hs[k], IdcIthreshold, 32'd1);
      idc_expect(d, hs[k], IdcIdelivery, 32'd0, "idelivery of a hart without an IDC here");
      idc_expect(d, hs[k], IdcIforce, 32'd0, "iforce of a hart without an IDC here");
      idc_expect(d, hs[k], IdcIthreshold, 32'd0, "ithreshold of a hart without an IDC here");
      idc_expect(d, hs[k], IdcTopi, 32'd0, "topi of a hart without an IDC here");
      idc_expect(d, hs[k], IdcClaimi, 32'd0, "claimi of a hart without an IDC here");
    end
    for (int unsigned h = 0; h < cfg.NumIdcHarts; h++) begin
      if (!is_idc_hart(d, h)) continue;
      for (int unsigned r = 32'h0C; r <= 32'h14; r += 4) begin
        idc_write(d, h, r, '1);
        idc_expect(d, h, r, 32'd0, "reserved word");
      end
    end
  endtask

  task one_idc(int unsigned d, int unsigned h);
    bit          m;
    int unsigned base;
    int unsigned s    [5];
    int unsigned sl;
    int unsigned sdet;
    int unsigned got  [$];
    int unsigned order[$];
    m    = is_machine(d);
    base = 1 + 8 * d;
    s[0] = base;
    s[1] = base + 1;
    s[2] = base + 2;
    s[3] = base + 3;
    s[4] = cfg.NumSources - d;  // the domain's highest source: the last source word
    sl   = base + 4;
    sdet = base + 5;
    $display("idc_regs: domain %0d IDC of hart %0d", d, h);
    eidelivery(h, m, EidelivAplic);

    // Reset values and WARL
    idc_expect(d, h, IdcIforce, 32'd0, "iforce reset");
    idc_expect(d, h, IdcTopi, 32'd0, "topi, nothing pending");
    idc_write(d, h, IdcIdelivery, 32'hFFFF_FFFE);
    idc_expect(d, h, IdcIdelivery, 32'd0, "idelivery bit 0 written 0");
    idc_write(d, h, IdcIdelivery, 32'hFFFF_FFFF);
    idc_expect(d, h, IdcIdelivery, 32'd1, "idelivery written all ones");
    idc_write(d, h, IdcIthreshold, 32'hFFFF_FFFF);
    idc_expect(d, h, IdcIthreshold, iprio_max(), "ithreshold written all ones");
    idc_expect(d, h, IdcTopi, 32'd0, "topi under the maximum ithreshold, nothing pending");
    idc_write(d, h, IdcIthreshold, 32'd1 << cfg.IprioBits);
    idc_expect(d, h, IdcIthreshold, 32'd0, "ithreshold above its IprioBits");
    idc_write(d, h, IdcTopi, '1);
    idc_write(d, h, IdcClaimi, '1);
    idc_expect(d, h, IdcTopi, 32'd0, "topi after writes");

    // iforce: a line with topi 0, under IE and idelivery
    line_expect(h, m, 1'b0, "idelivery 1, nothing pending");
    idc_write(d, h, IdcIforce, 32'hFFFF_FFFF);
    idc_expect(d, h, IdcIforce, 32'd1, "iforce written all ones");
    line_expect(h, m, 1'b1, "iforce 1");
    idc_expect(d, h, IdcTopi, 32'd0, "topi under iforce");
    idc_write(d, h, IdcIthreshold, 32'd1);
    idc_expect(d, h, IdcTopi, 32'd0, "topi under iforce and ithreshold 1");
    idc_write(d, h, IdcIthreshold, 32'd0);
    idc_write(d, h, IdcIdelivery, 32'd0);
    line_expect(h, m, 1'b0, "iforce 1, idelivery 0");
    idc_expect(d, h, IdcTopi, 32'd0, "topi under iforce 1, idelivery 0");
    idc_write(d, h, IdcIdelivery, 32'd1);
    line_expect(h, m, 1'b1, "iforce 1, idelivery 1 again");
    domaincfg(d, 1'b0, 1'b0);
    line_expect(h, m, 1'b0, "iforce 1, IE 0");
    domaincfg(d, 1'b1, 1'b0);
    line_expect(h, m, 1'b1, "iforce 1, IE 1 again");
    idc_expect(d, h, IdcClaimi, 32'd0, "claimi with nothing pending");
    idc_expect(d, h, IdcIforce, 32'd0, "iforce after a claimi that returned 0");
    line_expect(h, m, 1'b0, "iforce cleared by claimi");

    // Priorities: IPRIOs 4, 2, 2, 6, 2 on Edge1 sources set by setipnum
    direct_source(d, s[0], esk_pkg::SmEdge1, h, 4);
    direct_source(d, s[1], esk_pkg::SmEdge1, h, 2);
    direct_source(d, s[2], esk_pkg::SmEdge1, h, 2);
    direct_source(d, s[3], esk_pkg::SmEdge1, h, 6);
    direct_source(d, s[4], esk_pkg::SmEdge1, h, 2);
    idc_expect(d, h, IdcTopi, 32'd0, "topi, sources enabled, none pending");
    foreach (s[k]) env.aplic_write(d, OffSetipnum, 32'(s[k]));
    idc_expect(d, h, IdcTopi, topi_value(s[1], 2), "lowest IPRIO, ties to the lowest source");
    line_expect(h, m, 1'b1, "a source pending");
    idc_write(d, h, IdcIthreshold, 32'd3);
    idc_expect(d, h, IdcTopi, topi_value(s[1], 2), "ithreshold 3");
    idc_write(d, h, IdcIthreshold, 32'd2);
    idc_expect(d, h, IdcTopi, 32'd0, "ithreshold 2 excludes IPRIO 2 and above");
    idc_write(d, h, IdcIthreshold, 32'd1);
    idc_expect(d, h, IdcTopi, 32'd0, "ithreshold 1 excludes every IPRIO");
    line_expect(h, m, 1'b0, "ithreshold 1");
    line_expect(h, m, 1'b0, "every source at or above ithreshold");
    idc_write(d, h, IdcIthreshold, iprio_max());
    idc_expect(d, h, IdcTopi, topi_value(s[1], 2), "ithreshold at its maximum");
    line_expect(h, m, 1'b1, "ithreshold at its maximum");
    idc_write(d, h, IdcIthreshold, 32'd5);
    order = '{s[1], s[2], s[4], s[0]};  // IPRIO 6 is not below 5
    claim_loop(d, h, got);
    check_order(got, order, d, h, "claimi loop under ithreshold 5");
    idc_expect(d, h, IdcTopi, 32'd0, "topi, only IPRIO 6 left under ithreshold 5");
    idc_write(d, h, IdcIthreshold, 32'd0);
    idc_expect(d, h, IdcTopi, topi_value(s[3], 6), "ithreshold 0");
    order = '{s[3]};
    claim_loop(d, h, got);
    check_order(got, order, d, h, "claimi loop under ithreshold 0");
    line_expect(h, m, 1'b0, "every source claimed");
    read_setip(d);

    // Level1: the pending bit follows the input
    direct_source(d, sl, esk_pkg::SmLevel1, h, 3);
    env.aplic_write(d, OffSetipnum, 32'(sl));
    idc_expect(d, h, IdcTopi, 32'd0, "Level1 input low, setipnum");
    env.wire_set(sl, 1'b1);
    settle();
    idc_expect(d, h, IdcTopi, topi_value(sl, 3), "Level1 input high");
    idc_expect(d, h, IdcClaimi, topi_value(sl, 3), "claimi of a level source");
    idc_expect(d, h, IdcTopi, topi_value(sl, 3), "level source still high after its claim");
    env.aplic_write(d, OffClripnum, 32'(sl));
    idc_expect(d, h, IdcTopi, topi_value(sl, 3), "level source after clripnum");
    line_expect(h, m, 1'b1, "level source high");
    env.wire_set(sl, 1'b0);
    settle();
    idc_expect(d, h, IdcTopi, 32'd0, "Level1 input low again");
    line_expect(h, m, 1'b0, "level source low");

    // Detached: setipnum sets, claimi clears
    direct_source(d, sdet, esk_pkg::SmDetached, h, 1);
    env.aplic_write(d, OffSetipnum, 32'(sdet));
    line_expect(h, m, 1'b1, "detached source pending");  // the line rises before the claim
    idc_expect(d, h, IdcClaimi, topi_value(sdet, 1), "claimi of a detached source");
    idc_expect(d, h, IdcTopi, 32'd0, "detached source after its claim");

    // Target IPRIO WARL in direct mode
    target_warl(d, s[0], h, 0, 1, "IPRIO 0 reads 1");
    target_warl(d, s[0], h, 32'hFF, iprio_max(), "IPRIO bits above IprioBits read 0");
    target_warl(d, s[0], h, 32'd1 << cfg.IprioBits, 1, "implemented IPRIO bits 0 read 1");
    env.aplic_write(d, OffTarget + 4 * (s[0] - 1), {14'(h), 10'h3FF, 8'd3});
    reg_expect(d, OffTarget + 4 * (s[0] - 1), direct_target(h, 3), "target bits 17:8 read 0");
    // a source at IPRIO 0 (stored as 1) is delivered at IPRIO 1
    target_warl(d, s[0], h, 0, 1, "IPRIO 0 again");
    env.aplic_write(d, OffSetipnum, 32'(s[0]));
    line_expect(h, m, 1'b1, "source written with IPRIO 0 pending");
    idc_expect(d, h, IdcClaimi, topi_value(s[0], 1), "claimi of a source written with IPRIO 0");

    // Clean up: the sources become Inactive
    foreach (s[k]) env.aplic_write(d, OffSourcecfg + 4 * (s[k] - 1), 32'd0);
    env.aplic_write(d, OffSourcecfg + 4 * (sl - 1), 32'd0);
    env.aplic_write(d, OffSourcecfg + 4 * (sdet - 1), 32'd0);
    idc_expect(d, h, IdcTopi, 32'd0, "sources inactive");
    line_expect(h, m, 1'b0, "end of the IDC's sequence");
  endtask

  // A pending source aimed at hart indices that are not IDC harts of d is stored and read back
  // but never eligible for an IDC (section "target[i]"); aimed at an IDC hart, it is delivered.
  task other_hart_targets(int unsigned d);
    bit                 m;
    int unsigned        src;
    int unsigned        p2;
    int unsigned        idcs[$];
    int unsigned        hs  [$];
    logic        [31:0] v;
    m   = is_machine(d);
    src = 1 + 8 * d + 6;  // not one of one_idc's sources
    for (int unsigned h = 0; h < cfg.NumIdcHarts; h++) if (is_idc_hart(d, h)) idcs.push_back(h);
    p2 = 1;
    while (p2 < cfg.NumIdcHarts) p2 <<= 1;
    hs.push_back(cfg.NumIdcHarts);
    foreach (idcs[k]) if (idcs[k] + p2 != cfg.NumIdcHarts) hs.push_back(idcs[k] + p2);
    if (!is_idc_hart(d, cfg.NumHarts - 1) && cfg.NumHarts - 1 > hs[$]) begin
      hs.push_back(cfg.NumHarts - 1);
    end
    hs.push_back(16383);
    $display("idc_regs: domain %0d, source %0d aimed at hart indices without an IDC here", d, src);
    direct_init(d);
    foreach (idcs[k]) eidelivery(idcs[k], m, EidelivAplic);
    direct_source(d, src, esk_pkg::SmDetached, hs[0], 1);
    env.aplic_write(d, OffSetipnum, 32'(src));
    foreach (hs[j]) begin
      target_warl(d, src, hs[j], 1, 1, $sformatf("target at hart index %0d, read back", hs[j]));
      foreach (idcs[k]) begin
        idc_expect(d, idcs[k], IdcTopi, 32'd0, $sformatf("source at hart index %0d", hs[j]));
        line_expect(idcs[k], m, 1'b0, $sformatf("source at hart index %0d", hs[j]));
      end
      env.aplic_read(d, OffSetip + 4 * (src / 32), v);
      expect_bit(v[src%32], 1'b1, $sformatf(
                 "domain %0d setip of source %0d at hart index %0d", d, src, hs[j]));
    end
    env.aplic_write(d, OffTarget + 4 * (src - 1), direct_target(idcs[0], 1));
    idc_expect(d, idcs[0], IdcTopi, topi_value(src, 1), "source aimed at an IDC hart");
    line_expect(idcs[0], m, 1'b1, "source aimed at an IDC hart");
    idc_expect(d, idcs[0], IdcClaimi, topi_value(src, 1), "claimi of that source");
    line_expect(idcs[0], m, 1'b0, "that source claimed");
    env.aplic_write(d, OffSourcecfg + 4 * (src - 1), 32'd0);
  endtask

  task target_warl(int unsigned d, int unsigned src, int unsigned h, int unsigned p_written,
                   int unsigned p_read, string what);
    env.aplic_write(d, OffTarget + 4 * (src - 1), direct_target(h, p_written));
    reg_expect(d, OffTarget + 4 * (src - 1), direct_target(h, p_read), what);
  endtask

  task read_setip(int unsigned d);
    for (int unsigned k = 0; k <= cfg.NumSources / 32; k++) begin
      reg_expect(d, OffSetip + 4 * k, 32'd0, "setip after every claim");
    end
  endtask

  function void check_order(int unsigned got[$], int unsigned exp[$], int unsigned d,
                            int unsigned h, string what);
    string g;
    string e;
    checks_done++;
    g = "";
    e = "";
    foreach (got[k]) g = {g, $sformatf(" %0d", got[k])};
    foreach (exp[k]) e = {e, $sformatf(" %0d", exp[k])};
    if (g != e) begin
      env.sb.mismatch(
          $sformatf("domain %0d IDC %0d %s: claimed%s, the specification gives%s", d, h, what, g, e
          ));
    end
  endfunction

endclass
