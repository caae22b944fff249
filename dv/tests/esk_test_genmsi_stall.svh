// esk_test_genmsi_stall: a genmsi to an external target that finds no free external entry
// waits for one without holding up any other domain's genmsi, internal ones above all
// (architecture specification, section "APLIC-to-file message path": internal and external
// messages use separate resources; a genmsi without a free entry waits for one; register
// specification, section "genmsi").
//
// The scoreboard holds no port: the internal genmsi messages, the lines of the files they set,
// the claims and every external write are compared with the reference model; the genmsi Busy
// bits (which the untimed model does not have) are judged here at the APLIC port. Two phases:
// the root's messages external and the child domains' internal, then the other way round
// (msiaddrcfg bases). In each, AxiMstOutstanding messages of the external domain's sources go
// to a target that does not answer, so every external entry is in use; the external domain's
// genmsi to that target must stay Busy, with no further write at the port; then the genmsi of
// every domain of the other privilege level (internal in that phase) to its own first hart's
// file must clear Busy within the test's poll limit and be delivered (line and claim), while
// the stall lasts. Last the target answers: the
// outstanding writes and the waiting genmsi complete and its Busy clears.
class esk_test_genmsi_stall extends esk_test_ext_base;

  function new(esk_env env_in);
    super.new(env_in, "genmsi_stall");
    claim(ChkAxiB);
    claim(ChkCsr);
    claim(ChkLine);
    claim(ChkMsiOut);
    watchdog_cycles = 2000000;
  endfunction

  // genmsi Busy of domain d, read with the scoreboard holding the read (judged here).
  task busy(int unsigned d, output bit b);
    logic [31:0] v;
    bit          held;
    held                         = env.sb.hold_reads[PortAplic];
    env.sb.hold_reads[PortAplic] = 1'b1;
    reg_rd(d, OffGenmsi, v);
    env.sb.hold_reads[PortAplic] = held;
    b                            = v[12];
  endtask

  task phase(int unsigned de);
    longint unsigned a_never;
    int unsigned     src;
    int unsigned     w0;
    int unsigned     hart;
    int unsigned     file;
    int unsigned     eiid;
    int unsigned     id;
    int unsigned     n;
    bit              b;
    string           what;
    what = $sformatf("phase with domain %0d external", de);
    msiaddr_mix(de == 0, de != 0);
    a_never = addr_of(de, 0, 0);
    target(a_never, -1);
    w0 = writes_to(a_never);
    // Every external entry in use.
    for (int unsigned k = 0; k < cfg.AxiMstOutstanding; k++) begin
      src = take_src();
      ext_source(de, src, esk_pkg::SmDetached, 0, 0, take_eiid());
      env.aplic_write(de, OffSetipnum, 32'(src));
    end
    wait_writes(a_never, w0 + cfg.AxiMstOutstanding, 400, {what, ": messages"});
    // The external domain's genmsi waits for an entry.
    env.aplic_write(de, OffGenmsi, {14'd0, 7'd0, 11'(take_eiid())});
    env.wait_fabric(300);
    busy(de, b);
    if (!b)
      env.sb.mismatch($sformatf("%s %s: genmsi Busy cleared without a free entry", name, what));
    if (writes_to(a_never) != w0 + cfg.AxiMstOutstanding) begin
      env.sb.mismatch($sformatf(
                      "%s %s: %0d writes with every entry in use, expected %0d",
                      name,
                      what,
                      writes_to(
                          a_never
                      ) - w0,
                      cfg.AxiMstOutstanding
                      ));
    end
    // Every domain of the other level (internal in this phase: its base is the block's own)
    // sends a genmsi to its own files, while the stall lasts. Domains of the external domain's
    // level are external too here and may wait for room.
    for (int unsigned d = 0; d < cfg.NumDomains; d++) begin
      if (cfg.DomainIsMachine[d] == cfg.DomainIsMachine[de]) continue;
      hart = first_hart(d);
      file = cfg.DomainIsMachine[d] ? esk_pkg::FileM : esk_pkg::FileS;
      eiid = take_eiid();
      open_file(hart, file, eiid);
      genmsi(d, hart, eiid);
      env.check_lines();
      env.topei(hart, file, 1'b1, id);
      if (id != eiid) begin
        env.sb.mismatch(
            $sformatf(
            "%s %s: domain %0d's genmsi claimed as %0d, expected %0d", name, what, d, id, eiid));
      end
      env.ireg_write(hart, file, esk_pkg::IselEidelivery, 64'd0);
    end
    busy(de, b);
    if (!b) env.sb.mismatch($sformatf("%s %s: genmsi Busy cleared during the stall", name, what));
    // The target answers: the writes and the genmsi complete.
    env.msi.drv.release_target(esk_pkg::axi_addr_t'(a_never));
    wait_bs(a_never, writes_to(a_never), 2000, {what, ": B after the release"});
    n = 0;
    do begin
      env.wait_fabric(20);
      busy(de, b);
      n++;
    end while (b && n < 200);
    if (b) env.sb.mismatch($sformatf("%s %s: the waiting genmsi stays Busy", name, what));
    if (writes_to(a_never) != w0 + cfg.AxiMstOutstanding + 1) begin
      env.sb.mismatch($sformatf(
                      "%s %s: %0d writes after the release, expected %0d",
                      name,
                      what,
                      writes_to(
                          a_never
                      ) - w0,
                      cfg.AxiMstOutstanding + 1
                      ));
    end
    env.wait_quiet();
  endtask

  virtual task body();
    for (int unsigned d = 0; d < cfg.NumDomains; d++) domaincfg(d, 1'b1, 1'b1);
    targets_on();
    phase(0);
    phase(1);
    $display("TEST genmsi_stall: 2 phases, %0d writes at the MSI manager port",
             env.msi.drv.writes.size());
  endtask

endclass
