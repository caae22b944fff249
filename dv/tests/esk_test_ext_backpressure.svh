// esk_test_ext_backpressure: external MSIs while the external target stalls in every way the
// responder offers (AMBA AXI and ACE Protocol Specification: a subordinate may hold AWREADY and
// WREADY low and delay B without bound, and answer different IDs out of order).
//
// Both domains' messages leave through the MSI manager port (root msiaddrcfg bases outside the
// aperture). Rounds: sources of every domain are configured (Detached, enabled, a random
// external target each), each is set pending once by setipnum, while the responder runs one
// of: AW and W held for a while (the AXI master's queue fills), B held for a while (every ID
// stays outstanding), out-of-order B with long random stalls, slow random ready. Genmsi writes
// join in. The scoreboard matches every write at the MSI manager port with one model MSI (each
// exactly once) and, at the end, that none was lost.
class esk_test_ext_backpressure extends esk_test_base;

  function new(esk_env env_in);
    super.new(env_in, "ext_backpressure");
    claim(ChkAxiB);
    claim(ChkMsiOut);
    watchdog_cycles = 4000000;
  endfunction

  // The root's msiaddrcfg with both bases outside the aperture (register specification,
  // section "msiaddrcfg registers").
  task msiaddr_external();
    env.aplic_write(0, OffMmsiaddrcfg, 32'h0008_0000);
    env.aplic_write(0, OffSmsiaddrcfg, 32'h0009_0000);
    env.aplic_write(0, OffSmsiaddrcfgh, {9'd0, 3'd2, 20'd0});
    env.aplic_write(0, OffMmsiaddrcfgh, {16'd0, 4'd6, 12'd0});
  endtask

  task stall_mode(int unsigned mode, int unsigned cycles);
    case (mode)
      0:       env.msi.drv.hold_aw = 1'b1;
      1:       env.msi.drv.hold_b = 1'b1;
      default: ;
    endcase
    env.wait_fabric(cycles);
    env.msi.drv.hold_aw = 1'b0;
    env.msi.drv.hold_b  = 1'b0;
  endtask

  virtual task body();
    int unsigned        srcs  [$];
    int unsigned        d;
    int unsigned        n_src;
    logic        [31:0] v;
    n_src = (cfg.NumSources < 48) ? cfg.NumSources : 48;
    for (int unsigned dd = 0; dd < cfg.NumDomains; dd++) domaincfg(dd, 1'b1, 1'b1);
    msiaddr_external();
    env.msi.drv.b_ooo = 1'b1;
    for (int unsigned round = 0; round < 4; round++) begin
      env.msi.drv.stall_pct   = (round == 2) ? 30 : 0;
      env.msi.drv.stall_max   = 300;
      env.msi.drv.awready_pct = (round == 3) ? 10 : 70;
      env.msi.drv.wready_pct  = (round == 3) ? 10 : 70;
      srcs.delete();
      for (int unsigned s = 1; s <= n_src; s++) begin
        d = rnd(cfg.NumDomains - 1);
        if (d != 0) delegate(s, d);
        setup_source(d, s, esk_pkg::SmDetached, rnd(63), (d == 0) ? 0 : rnd(3), 1 + rnd(2000));
        srcs.push_back(s);
      end
      env.wait_quiet();
      fork
        stall_mode(round, 600);
      join_none
      srcs.shuffle();
      foreach (srcs[k]) begin
        for (int unsigned dd = 0; dd < cfg.NumDomains; dd++) begin
          // setipnum in the owning domain; the other domains ignore it.
          if (env.sb.model.aplic.owner[srcs[k]] == dd)
            env.aplic_write(dd, OffSetipnum, 32'(srcs[k]));
        end
        if (k % 8 == 0) begin
          d = rnd(cfg.NumDomains - 1);
          env.aplic_read(d, OffGenmsi, v);
          // A genmsi write is ignored while Busy: write only when the block reads Busy 0.
          if (!v[12]) env.aplic_write(d, OffGenmsi, {14'(rnd(63)), 7'd0, 11'(1 + rnd(2000))});
        end
      end
      env.wait_quiet();
      // Every model MSI matched before the next round (long stalls: up to 20,000 cycles).
      for (int unsigned n = 0; n < 1000 && env.sb.ext_msis_pending() != 0; n++) env.wait_fabric(20);
      for (int unsigned s = 1; s <= n_src; s++) begin
        env.aplic_write(env.sb.model.aplic.owner[s], OffSourcecfg + 4 * (s - 1),
                        32'(esk_pkg::SmInactive));
      end
    end
    env.msi.drv.b_ooo     = 1'b0;
    env.msi.drv.stall_pct = 0;
  endtask

endclass
