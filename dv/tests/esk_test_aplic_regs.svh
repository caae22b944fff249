// esk_test_aplic_regs: directed test of every APLIC domain register: reset values and access
// rules, on both configurations.
//
// Stimulus, with every domain's IE left 0 while pending state is exercised (nothing is sent,
// so every read is exact):
//   * reset values: every register of every domain region, 0x0000 to 0x3FFF and the start of
//     the IDC area, read with 64-bit INCR bursts (at tensor-array, where each region read takes
//     about 25,000 fabric cycles, every implemented register and the first and last 16 words of
//     each reserved range and of the sourcecfg and target words above NumSources; every word
//     with +full_regions);
//   * domaincfg: all ones, then partial strobes (ignored), then back;
//   * sourcecfg in the root: every SM encoding (reserved ones included) on owned sources, a
//     rewrite of the same value, D = 1 to each child and to a child index that names none; in a
//     child: D = 1 (read-only zero there), SM writes (the reserved encodings too), sources it
//     does not own (ignored); taking a source back with D = 0;
//   * targets under DM 0 (IPRIO 0 stored as 1) and DM 1 (guest index read-only zero in the
//     machine domain, stored in a child), on active and inactive sources, and above NumSources;
//   * setie/clrie words, setienum/clrienum; setip words, setipnum, setipnum_le, setipnum_be,
//     in_clrip words and clripnum on detached, edge and level sources, with values 0 and above
//     NumSources;
//   * 64-bit beats writing two registers at once;
//   * msiaddrcfg: writes in the root, the child views, writes in a child (ignored), the lock;
//   * genmsi: ignored with DM 0; with DM 1 one MSI to hart 0's machine file, Busy polled until
//     clear (Busy is the design's timing, the model reads 0), the identity claimed;
//   * every register region read again.
// Checks: every B and R against the model; the CSR claim; the lines.
class esk_test_aplic_regs extends esk_test_base;

  localparam int unsigned EdgeBytes = 32'h40;  // read at each end of a range read sparsely

  bit full_regions;  // read every word of the register regions

  function new(esk_env env_in);
    super.new(env_in, "aplic_regs");
    claim(ChkAxiB);
    claim(ChkAxiR);
    claim(ChkCsr);
    watchdog_cycles = 3000000;
    full_regions    = (cfg.NumSources <= 64) || $test$plusargs("full_regions");
  endfunction

  // The words first..last (byte offsets) of a reserved or unimplemented range: all of them with
  // full_regions or when the range is short, else the first and last EdgeBytes.
  task read_range_edges(int unsigned d, int unsigned first, int unsigned last);
    if (first > last) return;
    if (full_regions || last - first < 2 * EdgeBytes) begin
      read_region(d, first, last);
    end else begin
      read_region(d, first, first + EdgeBytes - 4);
      read_region(d, last - EdgeBytes + 4, last);
    end
  endtask

  task read_all(int unsigned d);
    int unsigned n;
    n = cfg.NumSources;
    if (full_regions) begin
      read_region(d, 32'h0000, 32'h3FFC);
    end else begin
      read_region(d, OffDomaincfg, scfg(n));  // domaincfg, sourcecfg[1..n]
      read_range_edges(d, scfg(n + 1), 32'h0FFC);  // sourcecfg above NumSources
      read_range_edges(d, 32'h1000, OffMmsiaddrcfg - 4);  // reserved
      read_region(d, OffMmsiaddrcfg, OffSetipnumBe);  // msiaddrcfg to setipnum_be
      read_range_edges(d, OffSetipnumBe + 4, OffGenmsi - 4);  // reserved
      read_region(d, OffGenmsi, tgt(n));  // genmsi, target[1..n]
      read_range_edges(d, tgt(n + 1), 32'h3FFC);  // target above NumSources
    end
    read_region(d, 32'h4000, 32'h40FC);
    read_region(d, 32'h7FF0, 32'h7FFC);
  endtask

  // A 64-bit beat over two registers at off (8-byte aligned), with strobes strb.
  task write64(int unsigned d, int unsigned off, logic [63:0] v, logic [7:0] strb = 8'hFF);
    esk_axi_item it;
    it = esk_axi_item::new_write1(env.rand_id(), env.aplic_addr(d, off), 3'd3, v, strb);
    env.axi(PortAplic, it);
  endtask

  function int unsigned scfg(int unsigned src);
    return OffSourcecfg + 4 * (src - 1);
  endfunction

  function int unsigned tgt(int unsigned src);
    return OffTarget + 4 * (src - 1);
  endfunction

  virtual task body();
    logic        [31:0] v;
    int unsigned        n;
    int unsigned        nd;
    int unsigned        s;
    int unsigned        got;
    int unsigned        polls;
    n  = cfg.NumSources;
    nd = cfg.NumDomains;

    // Reset values
    $display("[%0t ps] aplic_regs: reset values", $time);
    for (int unsigned d = 0; d < nd; d++) read_all(d);
    env.aplic_read(0, 32'h8000 * nd - 4, v);  // last register of the last domain

    // domaincfg
    $display("[%0t ps] aplic_regs: domaincfg, sourcecfg, targets, enables, pending", $time);
    for (int unsigned d = 0; d < nd; d++) begin
      env.aplic_write(d, OffDomaincfg, 32'hFFFF_FFFF);
      env.aplic_read(d, OffDomaincfg, v);
      write64(d, OffDomaincfg, 64'h0, 8'h07);  // partial strobes: ignored
      env.aplic_read(d, OffDomaincfg, v);
      domaincfg(d, 1'b0, 1'b0);
      env.aplic_read(d, OffDomaincfg, v);
    end

    // sourcecfg in the root: every SM encoding, on sources 1..8
    for (int unsigned sm = 0; sm < 8; sm++) begin
      env.aplic_write(0, scfg(1 + sm), 32'hFFFF_F800 | sm);  // bits above 10 and D = 0
      env.aplic_read(0, scfg(1 + sm), v);
      env.aplic_write(0, scfg(1 + sm), sm);  // the same value again
      env.aplic_read(0, scfg(1 + sm), v);
    end
    env.aplic_write(0, scfg(n), 32'(esk_pkg::SmEdge1));  // the last source
    env.aplic_write(0, scfg(n + 1), 32'(esk_pkg::SmEdge1));  // above NumSources: no source
    env.aplic_read(0, scfg(n), v);
    env.aplic_read(0, scfg(n + 1), v);
    // Delegation: to each child, and to a child index naming no child
    for (int unsigned d = 1; d < nd; d++) begin
      s = 9 + d;
      env.aplic_write(0, scfg(s), 32'(esk_pkg::SmDetached));
      delegate(s, d);
      for (int unsigned e = 0; e < nd; e++) env.aplic_read(e, scfg(s), v);
      env.aplic_write(d, scfg(s), 32'h400 | 32'(esk_pkg::SmEdge0));  // D read-only zero here
      env.aplic_read(d, scfg(s), v);
      // The reserved SM encodings written by the owning child, then Edge0 again.
      for (int unsigned sm = 2; sm < 4; sm++) begin
        env.aplic_write(d, scfg(s), sm);
        env.aplic_read(d, scfg(s), v);
      end
      env.aplic_write(d, scfg(s), 32'(esk_pkg::SmEdge0));
      env.aplic_read(d, scfg(s), v);
      env.aplic_write(d, scfg(s + 1), 32'(esk_pkg::SmEdge1));  // not owned by d: ignored
      env.aplic_read(d, scfg(s + 1), v);
      delegate(s, d);  // the same child again: no delegation change
      env.aplic_read(d, scfg(s), v);
    end
    env.aplic_write(0, scfg(20), 32'h400 | 32'(nd - 1));  // no such child index
    env.aplic_read(0, scfg(20), v);
    env.aplic_write(0, scfg(21), 32'h400 | 32'h3FF);
    env.aplic_read(0, scfg(21), v);

    // Targets under DM 0 and DM 1
    for (int unsigned d = 0; d < nd; d++) begin
      s = (d == 0) ? 5 : 9 + d;  // an active source of d (root: Edge1)
      for (int unsigned dm = 0; dm < 2; dm++) begin
        domaincfg(d, 1'b0, dm[0]);
        env.aplic_write(d, tgt(s), 32'hFFFF_FFFF);
        env.aplic_read(d, tgt(s), v);
        env.aplic_write(d, tgt(s), 32'h0004_2000);  // IPRIO 0 under DM 0
        env.aplic_read(d, tgt(s), v);
        env.aplic_write(d, tgt(1), 32'h1234_5678);  // inactive in the root, not owned elsewhere
        env.aplic_read(d, tgt(1), v);
      end
      env.aplic_write(d, tgt(n + 1), 32'hFFFF_FFFF);
      env.aplic_read(d, tgt(n + 1), v);
    end

    // Enables and pending bits, IE 0 in every domain (DM 1: MSI-mode pending rules)
    for (int unsigned d = 0; d < nd; d++) domaincfg(d, 1'b0, 1'b1);
    env.aplic_write(0, scfg(2), 32'(esk_pkg::SmDetached));
    env.aplic_write(0, scfg(5), 32'(esk_pkg::SmEdge1));
    env.aplic_write(0, scfg(7), 32'(esk_pkg::SmLevel1));
    env.aplic_write(0, OffSetie, 32'hFFFF_FFFF);
    env.aplic_read(0, OffSetie, v);
    env.aplic_write(0, OffClrie, 32'h0000_00F0);
    env.aplic_read(0, OffSetie, v);
    env.aplic_read(0, OffClrie, v);
    env.aplic_write(0, OffSetienum, 32'd5);
    env.aplic_write(0, OffClrienum, 32'd2);
    env.aplic_write(0, OffSetienum, 32'(n + 1));
    env.aplic_write(0, OffSetienum, 32'd0);
    env.aplic_read(0, OffSetie, v);
    env.aplic_read(0, OffSetienum, v);
    env.aplic_write(0, OffSetip, 32'hFFFF_FFFF);
    env.aplic_read(0, OffSetip, v);
    env.aplic_write(0, OffInClrip, 32'hFFFF_FFFF);
    env.aplic_read(0, OffSetip, v);
    env.aplic_read(0, OffInClrip, v);
    env.aplic_write(0, OffSetipnum, 32'd2);
    env.aplic_write(0, OffSetipnumLe, 32'd5);
    env.aplic_write(0, OffSetipnumBe, esk_model_pkg::bswap32(32'd4));
    env.aplic_write(0, OffSetipnum, 32'd7);  // level source, input low: no effect
    env.aplic_write(0, OffSetipnum, 32'(n + 1));
    env.aplic_read(0, OffSetip, v);
    env.aplic_read(0, OffSetipnum, v);
    env.aplic_write(0, OffClripnum, 32'd5);
    env.aplic_read(0, OffSetip, v);
    env.aplic_read(0, OffClripnum, v);
    // Child domains: their own sources only
    for (int unsigned d = 1; d < nd; d++) begin
      env.aplic_write(d, OffSetie, 32'hFFFF_FFFF);
      env.aplic_write(d, OffSetip, 32'hFFFF_FFFF);
      env.aplic_read(d, OffSetie, v);
      env.aplic_read(d, OffSetip, v);
      env.aplic_read(0, OffSetip, v);
    end
    // Two registers in one 64-bit beat: sourcecfg[2] and [3], setie[0] and setie[1]
    write64(0, scfg(2), {32'(esk_pkg::SmEdge0), 32'(esk_pkg::SmLevel0)});
    env.aplic_read(0, scfg(2), v);
    env.aplic_read(0, scfg(3), v);
    write64(0, OffSetie, 64'hFFFF_FFFF_FFFF_FFFF, 8'hF0);
    env.aplic_read(0, OffSetie + 4, v);
    // A source taken back by the root with D = 0
    if (nd > 1) begin
      env.aplic_write(0, scfg(10), 32'(esk_pkg::SmLevel1));
      for (int unsigned e = 0; e < nd; e++) env.aplic_read(e, scfg(10), v);
    end

    $display("[%0t ps] aplic_regs: msiaddrcfg, genmsi", $time);
    // msiaddrcfg: root writes, child views, child writes ignored, the lock
    env.aplic_write(0, OffMmsiaddrcfg, 32'hFFFF_FFFF);
    env.aplic_write(0, OffMmsiaddrcfgh, 32'h7FFF_FFFF);
    env.aplic_write(0, OffSmsiaddrcfg, 32'hFFFF_FFFF);
    env.aplic_write(0, OffSmsiaddrcfgh, 32'hFFFF_FFFF);
    for (int unsigned d = 0; d < nd; d++) read_region(d, 32'h1BC0, 32'h1BCC);
    for (int unsigned d = 1; d < nd; d++) begin
      env.aplic_write(d, OffSmsiaddrcfg, 32'h0);
      env.aplic_write(d, OffMmsiaddrcfgh, 32'h0);
    end
    for (int unsigned d = 0; d < nd; d++) read_region(d, 32'h1BC0, 32'h1BCC);
    env.msiaddr_own(1'b1);  // locked
    env.aplic_write(0, OffMmsiaddrcfg, 32'h0);
    env.aplic_write(0, OffSmsiaddrcfgh, 32'h0);
    env.aplic_write(0, OffMmsiaddrcfgh, 32'h0);
    for (int unsigned d = 0; d < nd; d++) read_region(d, 32'h1BC0, 32'h1BCC);

    // genmsi: DM 0 ignores it; DM 1 sends one MSI to hart 0's machine file
    open_file(0, esk_pkg::FileM, 9);
    domaincfg(0, 1'b0, 1'b0);
    env.aplic_write(0, OffGenmsi, 32'd9);
    env.aplic_read(0, OffGenmsi, v);
    domaincfg(0, 1'b0, 1'b1);
    env.aplic_write(0, OffGenmsi, 32'd9);
    polls = 0;
    do begin
      env.aplic_read(0, OffGenmsi, v);
      polls++;
    end while (v[12] && polls < 200);
    if (v[12]) env.sb.mismatch("genmsi Busy did not clear after 200 reads");
    env.wait_quiet();
    env.topei(0, esk_pkg::FileM, 1'b1, got);

    // Everything again
    $display("[%0t ps] aplic_regs: every register region again", $time);
    env.wait_quiet();
    for (int unsigned d = 0; d < nd; d++) read_all(d);
  endtask

endclass
