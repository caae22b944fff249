// esk_test_idc_handoff: the eidelivery hand-off between an IMSIC file and the APLIC's IDCs, on
// both configurations.
//
// Stimulus, from the register specification (sections "Indirect registers", "Interrupt
// outputs") and the architecture specification ("IDC interfaces"): eidelivery written 0, 1,
// 0x40000000 and 0x40000001 in the machine, supervisor and guest files of the IDC harts and of a
// hart without an IDC (0x40000000 is kept only in the M and S files of the IDC harts; elsewhere,
// and for every other value, bit 0 is kept). Then for every IDC (domain d, hart h) and the file
// of d's privilege level: the four combinations of "file has a deliverable identity" and "the
// IDC has a deliverable source", each under eidelivery 0, 1 and 0x40000000. Last, with both
// sides deliverable (and again with neither), eidelivery switched between 1 and 0x40000000
// eight times while a monitor samples the line at the hart port on every hart clock edge.
// Checks: responses and line levels against the reference model (scoreboard); eidelivery read
// values and the line at the hart port against the specification's rule (meip or seip is the
// file's line under 1, the OR of the hart's IDC lines of that level under 0x40000000, low under
// 0); during a switch between two sources that are both high (both low) the line never leaves
// its level (glitch-free).
class esk_test_idc_handoff extends esk_test_idc_base;

  function new(esk_env env_in);
    super.new(env_in, "idc_handoff");
    claim(ChkAxiB);
    claim(ChkAxiR);
    claim(ChkCsr);
    claim(ChkLine);
  endfunction

  virtual task body();
    eidelivery_warl();
    for (int unsigned d = 0; d < cfg.NumDomains; d++) begin
      if (!has_idc(d)) continue;
      direct_init(d);
      for (int unsigned h = 0; h < cfg.NumIdcHarts; h++) begin
        if (is_idc_hart(d, h)) one_idc(d, h);
      end
    end
    if (checks_done == 0) env.sb.mismatch("idc_handoff: no check of the test's own oracle ran");
    $display("idc_handoff: %0d checks against the specification's values", checks_done);
  endtask

  task eidel_expect(int unsigned h, int unsigned file, logic [31:0] written, logic [31:0] exp);
    logic [63:0] v;
    env.ireg_write(h, file, esk_pkg::IselEidelivery, 64'(written));
    env.ireg_read(h, file, esk_pkg::IselEidelivery, v);
    expect_eq(v[31:0], exp, $sformatf(
              "hart %0d file %0d eidelivery written 0x%08h", h, file, written));
    checks_done++;
    if (v[63:32] != 0)
      env.sb.mismatch($sformatf("hart %0d eidelivery upper bits 0x%08h", h, v[63:32]));
  endtask

  task eidelivery_warl();
    int unsigned hs       [$];
    bit          aplic_ok;
    hs.push_back(0);
    if (cfg.NumIdcHarts > 1) hs.push_back(cfg.NumIdcHarts - 1);
    if (cfg.NumIdcHarts < cfg.NumHarts) hs.push_back(cfg.NumIdcHarts);
    hs.push_back(cfg.NumHarts - 1);
    foreach (hs[k]) begin
      for (int unsigned f = 0; f < files_per_hart(); f++) begin
        aplic_ok = hs[k] < cfg.NumIdcHarts && f <= esk_pkg::FileS;
        eidel_expect(hs[k], f, EidelivAplic, aplic_ok ? EidelivAplic : 32'd0);
        eidel_expect(hs[k], f, 32'h4000_0001, 32'd1);
        eidel_expect(hs[k], f, 32'h8000_0000, 32'd0);
        eidel_expect(hs[k], f, 32'd1, 32'd1);
        if (aplic_ok) eidel_expect(hs[k], f, EidelivAplic, EidelivAplic);
        eidel_expect(hs[k], f, 32'd0, 32'd0);
      end
    end
  endtask

  task one_idc(int unsigned d, int unsigned h);
    bit                 m;
    int unsigned        file;
    int unsigned        src;
    int unsigned        id;
    int unsigned        got;
    logic        [31:0] modes[3];
    m     = is_machine(d);
    file  = m ? esk_pkg::FileM : esk_pkg::FileS;
    src   = 1 + 8 * d + h;
    id    = 1 + rnd(cfg.NumIds - 1);
    modes = '{32'd0, 32'd1, EidelivAplic};
    $display("idc_handoff: domain %0d IDC of hart %0d, file %0d, source %0d, identity %0d", d, h,
             file, src, id);
    direct_source(d, src, esk_pkg::SmDetached, h, 1);
    env.eie_set(h, file, id);
    for (int unsigned c = 0; c < 4; c++) begin
      // c[0]: the file has identity id pending; c[1]: the IDC has source src pending
      if (c[0]) env.imsic_msi(h, file, id);
      if (c[1]) env.aplic_write(d, OffSetipnum, 32'(src));
      foreach (modes[k]) begin
        eidelivery(h, m, modes[k]);
        line_expect(h, m, (modes[k] == 32'd1) ? c[0] : (modes[k] == EidelivAplic) ? c[1] : 1'b0,
                    $sformatf("eidelivery 0x%08h, file %0d, IDC %0d", modes[k], c[0], c[1]));
      end
      if (c[0]) env.topei(h, file, 1'b1, got);
      if (c[1]) idc_expect(d, h, IdcClaimi, topi_value(src, 1), "claim of the IDC's source");
    end
    // Switches with both sides high, then both low, monitored at the hart port
    env.imsic_msi(h, file, id);
    env.aplic_write(d, OffSetipnum, 32'(src));
    switch_watch(h, m, 1'b1);
    env.topei(h, file, 1'b1, got);
    idc_expect(d, h, IdcClaimi, topi_value(src, 1), "claim after the switches");
    switch_watch(h, m, 1'b0);
    eidelivery(h, m, 32'd0);
    env.aplic_write(d, OffSourcecfg + 4 * (src - 1), 32'd0);
    settle();
  endtask

  // Eight eidelivery switches between 1 and 0x40000000 with both line sources at level lvl.
  task switch_watch(int unsigned h, bit m, bit lvl);
    bit          done;
    int unsigned bad;
    int unsigned samples;
    eidelivery(h, m, 32'd1);
    line_expect(h, m, lvl, "before the switches");
    done    = 1'b0;
    bad     = 0;
    samples = 0;
    fork
      begin
        while (!done) begin
          @(posedge env.lines_vifs[h].clk_i);
          samples++;
          if (port_line(h, m) != lvl) bad++;
        end
      end
      begin
        for (int unsigned n = 0; n < 8; n++) begin
          eidelivery(h, m, n[0] ? 32'd1 : EidelivAplic);
          env.wait_fabric(rnd(6));
        end
        eidelivery(h, m, EidelivAplic);
        env.wait_fabric(64);
        done = 1'b1;
      end
    join
    checks_done++;
    if (bad != 0 || samples == 0) begin
      env.sb.mismatch($sformatf(
                      "hart %0d %s left level %0d in %0d of %0d samples across eidelivery switches",
                      h,
                      m ? "meip" : "seip",
                      lvl,
                      bad,
                      samples
                      ));
    end
    line_expect(h, m, lvl, "after the switches");
  endtask

endclass
