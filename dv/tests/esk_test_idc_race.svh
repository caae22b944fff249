// esk_test_idc_race: a claimi read racing a wired edge and racing a domaincfg.DM switch, judged at
// the ports with the reference model, on both configurations.
//
// Commit point of a read (IDC unit page, section "Register access and ready", and
// "Interpretations"): a topi or claimi read reflects every change at the IDC's inputs up to the
// cycle it is first presented to the IDC and may or may not reflect later ones; it never answers
// a source that is not eligible in its acceptance cycle. At the ports that cycle lies after the
// read's AR handshake and before its R handshake. A wire driven at fabric edge t reaches the
// APLIC's pending bit and idc_pend by t + 3 F and nothing of it exists before t + F (the first
// synchronizer sample; architecture specification, "Latency budgets", "Wired edge to the hart
// line in direct mode"). So an edge with t + 3 F at or before the AR handshake is certainly
// before the read, an edge with t + F at or after the R handshake certainly after it, and
// anything between may fall either way. The APLIC slave takes one transaction
// at a time, in the order they reach its idle front end (APLIC unit page, "AXI slave
// behaviour"), so of a claimi read and a domaincfg write whose AR and AW handshakes are at least
// OrderMargin cycles apart the earlier one is applied first; closer ones may go either way.
//
// Stimulus, for each tested IDC (domain d, hart k; every IDC at bring-up; at tensor-array the
// first IDC of the root and the last of the other domains), with k's file at eidelivery
// 0x40000000:
//   * other source: source A (Edge1, IPRIO 2) pending; a rising edge of source B (Edge1, IPRIO
//     1) driven at offsets -EdgeBefore..+EdgeAfter fabric cycles (every offset at bring-up, every
//     other one at tensor-array) from the moment a claimi read is queued on the APLIC port (no
//     valid gaps, R always ready);
//   * claimed source: A pending alone, the rising edge on A itself at the same offsets;
//   * DM switch: A pending in direct mode, a claimi read and a domaincfg write of IE 1, DM 1
//     queued -DmSpread..+DmSpread cycles apart, then the drain in MSI mode and the switch back.
// Checks: during each race the scoreboard holds the APLIC reads (and writes), the wires and the
// lines; the test decides the order from the block's answers (the claimi value; for the claimed
// source a topi read afterwards, also held), checks that order against the certain windows
// above, applies the events to the reference model in that order and compares the model's
// claimi value, topi value and B response with the block's. Then the holds end and the
// scoreboard checks everything after the race against the model; the drain (claimi loop, and
// topei claims in MSI mode) must deliver each source exactly once per race. Reach: each kind must
// show both orders at least once, and some races must fall in the uncertain window.
class esk_test_idc_race extends esk_test_idc_base;

  localparam int unsigned EdgeBefore = 8;  // offsets of the edge, fabric cycles
  localparam int unsigned EdgeAfter = 24;
  localparam int unsigned DmSpread = 4;
  localparam int unsigned OrderMargin = 2;  // fabric cycles between AR and AW for a sure order
  localparam int unsigned PrioA = 2;
  localparam int unsigned PrioB = 1;

  // Orders seen per kind: [kind][0 read first, 1 other event first]; kinds 0 other source,
  // 1 claimed source, 2 DM switch
  int unsigned seen[3][2];
  int unsigned uncertain;
  int unsigned lost;
  int unsigned twice;

  function new(esk_env env_in);
    super.new(env_in, "idc_race");
    claim(ChkAxiB);
    claim(ChkAxiR);
    claim(ChkCsr);
    claim(ChkLine);
    foreach (seen[a, b]) seen[a][b] = 0;
    uncertain = 0;
    lost      = 0;
    twice     = 0;
  endfunction

  virtual task body();
    env.msiaddr_own();
    for (int unsigned d = 0; d < cfg.NumDomains; d++) begin
      if (!has_idc(d)) continue;
      direct_init(d);
      for (int unsigned h = 0; h < cfg.NumIdcHarts; h++) begin
        if (!is_idc_hart(d, h) || !tested_idc(d, h)) continue;
        one_idc(d, h);
      end
    end
    $display("%s",
             $sformatf(
                 {"idc_race: orders (read first / other first): other source %0d/%0d, claimed ",
                  "%0d/%0d, DM %0d/%0d; %0d races in the uncertain window"}, seen[0][0],
                   seen[0][1], seen[1][0], seen[1][1], seen[2][0], seen[2][1], uncertain));
    for (int unsigned k = 0; k < 3; k++) begin
      checks_done++;
      if (seen[k][0] == 0 || seen[k][1] == 0) begin
        env.sb.mismatch($sformatf("idc_race: kind %0d did not show both orders", k));
      end
    end
    checks_done++;
    if (uncertain == 0) env.sb.mismatch("idc_race: no race fell in the uncertain window");
    if (lost != 0 || twice != 0) begin
      env.sb.mismatch($sformatf("idc_race: %0d interrupts lost, %0d delivered twice", lost, twice));
    end
  endtask

  // Every IDC at bring-up; otherwise the first IDC hart of the root and the last of every other
  // domain (the run stays within the runner's time limit).
  function bit tested_idc(int unsigned d, int unsigned h);
    int unsigned first;
    int unsigned last;
    if (cfg.NumIdcHarts <= 2) return 1'b1;
    first = cfg.NumIdcHarts;
    last  = 0;
    for (int unsigned k = 0; k < cfg.NumIdcHarts; k++) begin
      if (is_idc_hart(d, k)) begin
        if (k < first) first = k;
        last = k;
      end
    end
    return (d == 0) ? h == first : h == last;
  endfunction

  task one_idc(int unsigned d, int unsigned h);
    bit          m;
    int unsigned file;
    int unsigned sa;
    int unsigned sb;
    int          step;
    m    = is_machine(d);
    file = m ? esk_pkg::FileM : esk_pkg::FileS;
    sa   = 1 + 8 * d + h;
    sb   = cfg.NumSources - 4 * d - h;  // the last source word
    step = (cfg.NumSources >= 256) ? 2 : 1;  // every offset at bring-up, every other one else
    $display("idc_race: domain %0d IDC of hart %0d, sources %0d and %0d", d, h, sa, sb);
    eidelivery(h, m, EidelivAplic);
    direct_source(d, sa, esk_pkg::SmEdge1, h, PrioA);
    direct_source(d, sb, esk_pkg::SmEdge1, h, PrioB);
    // in MSI mode the direct-mode target of sa reads as identity PrioA of hart h's file
    env.eie_set(h, file, PrioA);
    settle();
    for (int o = -int'(EdgeBefore); o <= int'(EdgeAfter); o += step) begin
      edge_race(d, h, sa, sb, o, 1'b0);
    end
    for (int o = -int'(EdgeBefore); o <= int'(EdgeAfter); o += step) begin
      edge_race(d, h, sa, sa, o, 1'b1);
    end
    for (int o = -int'(DmSpread); o <= int'(DmSpread); o++) dm_race(d, h, file, sa, o);
    env.aplic_write(d, OffSourcecfg + 4 * (sa - 1), 32'd0);
    env.aplic_write(d, OffSourcecfg + 4 * (sb - 1), 32'd0);
    eidelivery(h, m, 32'd0);
    settle();
  endtask

  // Holds the scoreboard's view of the APLIC port, the wires and the lines.
  function void hold(bit on);
    env.sb.hold_reads[PortAplic] = on;
    env.sb.hold_aplic            = on;
    env.sb.hold_wires            = on;
    foreach (env.sb.hold_lines[hh]) env.sb.hold_lines[hh] = on;
  endfunction

  function void release_all();
    hold(1'b0);
    env.sb.update_all(env.sb.aplic_bound(), env.sb.idc_bound(esk_scoreboard::IdcEvRead));
    foreach (env.sb.hold_lines[hh]) begin
      env.sb.release_lines(hh, env.sb.idc_bound(esk_scoreboard::IdcEvRead));
    end
  endfunction

  function esk_axi_item claimi_item(int unsigned d, int unsigned h, int unsigned r = IdcClaimi);
    return esk_axi_item::new_read(env.rand_id(), env.aplic_addr(d, idc_off(h, r)), 8'd0, 3'd2,
                                  esk_pkg::AxiBurstIncr);
  endfunction

  static function logic [31:0] rd32(esk_axi_item it);
    return it.addr[2] ? it.rdata[0][63:32] : it.rdata[0][31:0];
  endfunction

  // A claimi read of IDC h and a rising edge of source se driven o fabric cycles after the read
  // is queued. same: se is the pending source sa itself (else se is the better source sb).
  task edge_race(int unsigned d, int unsigned h, int unsigned sa, int unsigned se, int o, bit same);
    esk_axi_item            c_it;
    esk_axi_item            t_it;
    longint unsigned        t_drive;
    longint unsigned        fab;
    bit                     sure_before;
    bit                     sure_after;
    bit                     edge_first;
    logic            [31:0] got;
    logic            [31:0] top_after;
    logic            [31:0] v;
    int unsigned            gap_save;
    int unsigned            rready_save;
    int unsigned            srcs        [$];
    int unsigned            n_a;
    int unsigned            n_e;
    string                  what;
    fab = env.fabric_ps;
    env.aplic_write(d, OffSetipnum, 32'(sa));
    settle();
    gap_save                 = env.aplic.drv.gap_pct;
    rready_save              = env.aplic.drv.rready_pct;
    env.aplic.drv.gap_pct    = 0;
    env.aplic.drv.rready_pct = 100;
    c_it                     = claimi_item(d, h);
    hold(1'b1);
    t_drive = 0;
    fork
      begin
        if (o < 0) begin
          env.wait_fabric(-o);
          env.axi_send(PortAplic, c_it);
        end else begin
          env.axi_send(PortAplic, c_it);
        end
      end
      begin
        if (o > 0) env.wait_fabric(o);
        env.wires.set(se, 1'b1);
        t_drive = longint'($time);
      end
    join
    while (!c_it.done) env.wait_fabric(1);
    env.wait_fabric(4 * env.sb.idc_settle_cycles());
    got       = rd32(c_it);
    // The claimed source: whether the edge re-pended it shows in topi (held too)
    top_after = '0;
    if (same) begin
      t_it = claimi_item(d, h, IdcTopi);
      env.axi(PortAplic, t_it);
      top_after = rd32(t_it);
    end
    env.aplic.drv.gap_pct = gap_save;
    env.aplic.drv.rready_pct = rready_save;
    sure_before = t_drive + 3 * fab <= c_it.aw_time;
    sure_after = t_drive + fab >= c_it.resp_time;
    what = $sformatf(
        "idc_race: domain %0d IDC %0d %s edge at offset %0d (%0d ps, AR %0d, R %0d)",
        d,
        h,
        same ? "claimed-source" : "other-source",
        o,
        t_drive,
        c_it.aw_time,
        c_it.resp_time
    );
    if (same) begin
      expect_eq(got, topi_value(sa, PrioA), {what, ": claimi"});
      edge_first = top_after == '0;  // the claim cleared the pending bit the edge had set
      if (top_after != '0) expect_eq(top_after, topi_value(sa, PrioA), {what, ": topi after"});
    end else begin
      edge_first = got == topi_value(se, PrioB);
      if (!edge_first) expect_eq(got, topi_value(sa, PrioA), {what, ": claimi"});
    end
    checks_done++;
    if ((edge_first && sure_after) || (!edge_first && sure_before)) begin
      env.sb.mismatch($sformatf(
                      "%s: the edge was applied %s the read, outside the window",
                      what,
                      edge_first ? "before" : "after"
                      ));
    end
    if (!sure_before && !sure_after) uncertain++;
    seen[same?1 : 0][edge_first]++;
    // The reference model in the order the block shows
    if (edge_first) env.sb.model.wire_set(se, 1'b1);
    void'(env.sb.model.aplic_read32(c_it.addr, v));
    expect_eq(got, v, {what, ": claimi against the model"});
    if (!edge_first) env.sb.model.wire_set(se, 1'b1);
    if (same) begin
      void'(env.sb.model.aplic_read32(env.aplic_addr(d, idc_off(h, IdcTopi)), v));
      expect_eq(top_after, v, {what, ": topi after, against the model"});
    end
    release_all();
    settle();
    env.wire_set(se, 1'b0);
    settle();
    // Drain: each source of the race exactly once (the claimed one twice when re-pended)
    claim_loop(d, h, srcs);
    n_a = (got[25:16] == 10'(sa)) ? 1 : 0;
    n_e = (got[25:16] == 10'(se)) ? 1 : 0;
    foreach (srcs[k]) begin
      if (srcs[k] == sa) n_a++;
      if (srcs[k] == se) n_e++;
    end
    checks_done++;
    if (same) begin
      if (n_a != (edge_first ? 1 : 2)) begin
        lost += (n_a < (edge_first ? 1 : 2)) ? 1 : 0;
        twice += (n_a > (edge_first ? 1 : 2)) ? 1 : 0;
        env.sb.mismatch($sformatf("%s: source %0d claimed %0d times", what, sa, n_a));
      end
    end else if (n_a != 1 || n_e != 1) begin
      lost += (n_a < 1 || n_e < 1) ? 1 : 0;
      twice += (n_a > 1 || n_e > 1) ? 1 : 0;
      env.sb.mismatch($sformatf(
                      "%s: sources %0d and %0d claimed %0d and %0d times", what, sa, se, n_a, n_e));
    end
    settle();
  endtask

  // A claimi read of IDC h and a domaincfg write of IE 1, DM 1, queued o cycles apart (o < 0:
  // the write first), with source sa pending in direct mode.
  task dm_race(int unsigned d, int unsigned h, int unsigned file, int unsigned sa, int o);
    esk_axi_item               c_it;
    esk_axi_item               w_it;
    esk_pkg::axi_addr_t        a;
    logic               [31:0] value;
    logic               [31:0] got;
    logic               [31:0] v;
    logic               [ 1:0] b_exp;
    bit                        write_first;
    bit                        sure_read;
    bit                        sure_write;
    int unsigned               gap_save;
    int unsigned               rready_save;
    int unsigned               srcs        [$];
    int unsigned               id;
    int unsigned               n;
    string                     what;
    env.aplic_write(d, OffSetipnum, 32'(sa));
    settle();
    value = {23'd0, 1'b1, 5'd0, 1'b1, 2'd0};
    a = env.aplic_addr(d, OffDomaincfg);
    w_it = esk_axi_item::new_write1(env.rand_id(), a, 3'd2, a[2] ? {value, 32'd0} : {32'd0, value},
                                    a[2] ? 8'hF0 : 8'h0F);
    c_it = claimi_item(d, h);
    gap_save = env.aplic.drv.gap_pct;
    rready_save = env.aplic.drv.rready_pct;
    env.aplic.drv.gap_pct = 0;
    env.aplic.drv.rready_pct = 100;
    hold(1'b1);
    fork
      begin
        if (o > 0) env.wait_fabric(o);
        env.axi_send(PortAplic, c_it);
      end
      begin
        if (o < 0) env.wait_fabric(-o);
        env.axi_send(PortAplic, w_it);
      end
    join
    while (!(c_it.done && w_it.done)) env.wait_fabric(1);
    env.wait_fabric(4 * env.sb.idc_settle_cycles());
    env.aplic.drv.gap_pct = gap_save;
    env.aplic.drv.rready_pct = rready_save;
    got = rd32(c_it);
    what = $sformatf(
        "idc_race: domain %0d IDC %0d DM switch at offset %0d (AR %0d, AW %0d)",
        d,
        h,
        o,
        c_it.aw_time,
        w_it.aw_time
    );
    write_first = got == '0;
    if (!write_first) expect_eq(got, topi_value(sa, PrioA), {what, ": claimi"});
    sure_read  = c_it.aw_time + OrderMargin * env.fabric_ps <= w_it.aw_time;
    sure_write = w_it.aw_time + OrderMargin * env.fabric_ps <= c_it.aw_time;
    checks_done++;
    if ((write_first && sure_read) || (!write_first && sure_write)) begin
      env.sb.mismatch($sformatf(
                      "%s: the %s was applied first, against the port order",
                      what,
                      write_first ? "domaincfg write" : "claimi read"
                      ));
    end
    if (!sure_read && !sure_write) uncertain++;
    seen[2][write_first]++;
    if (write_first) b_exp = env.sb.model.aplic_write32(a, value);
    void'(env.sb.model.aplic_read32(c_it.addr, v));
    expect_eq(got, v, {what, ": claimi against the model"});
    if (!write_first) b_exp = env.sb.model.aplic_write32(a, value);
    checks_done++;
    if (w_it.bresp != b_exp) begin
      env.sb.mismatch($sformatf("%s: domaincfg B %0d, the model gives %0d", what, w_it.bresp, b_exp
                      ));
    end
    release_all();
    settle();
    // Drain in MSI mode: the source's message (identity PrioA) when the write came first
    n = write_first ? 0 : 1;
    for (int unsigned k = 0; k < 8; k++) begin
      env.topei(h, file, 1'b1, id);
      if (id == 0) break;
      if (id == PrioA) n++;
    end
    claim_loop(d, h, srcs);
    n += srcs.size();
    checks_done++;
    if (n != 1) begin
      lost += (n < 1) ? 1 : 0;
      twice += (n > 1) ? 1 : 0;
      env.sb.mismatch($sformatf("%s: source %0d delivered %0d times", what, sa, n));
    end
    domaincfg(d, 1'b1, 1'b0);
    settle();
  endtask

endclass
