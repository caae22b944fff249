// esk_test_no_hol: a stalled external MSI target does not stop internal delivery or genmsi, and
// no external message is lost or doubled while the MSI manager port is stalled (architecture
// specification, section "APLIC-to-file message path": internal messages never cross the fabric;
// requirements: the AXI master keeps 8 outstanding IDs).
//
// The scoreboard holds every port; the oracle is at the ports. The root domain's messages go to
// the block's own files, the first child domain's to an external base (smsiaddrcfg outside the
// aperture). Two phases, each with the external target stalled in its own way:
//   * B held: the responder takes every write and sends no B, so every external message stays
//     outstanding;
//   * AW held: the responder takes no address or data, so the AXI master's queue fills.
// In each phase, with the target stalled, more external messages are made than messages in
// flight and outstanding writes together, then internal messages from the root (more than the
// messages in flight) and one root genmsi: each internal message must be in its file (eip read
// at the hart port) and genmsi Busy must clear, all while the target is still stalled. Then the
// stall ends, and every external message must appear exactly once at the MSI manager port
// (address and data typed from the specification's MSI address formula).
class esk_test_no_hol extends esk_test_port_base;

  int unsigned next_src;
  int unsigned next_eiid;

  function new(esk_env env_in);
    super.new(env_in, "no_hol");
    claim(ChkCsr);
    claim(ChkAxiR);
    claim(ChkLine);
    watchdog_cycles = 3000000;
  endfunction

  function int unsigned take_src();
    take_src = next_src;
    next_src++;
  endfunction

  function int unsigned take_eiid();
    take_eiid = next_eiid;
    next_eiid = (next_eiid % cfg.NumIds) + 1;
  endfunction

  task phase(bit aw_stall);
    int unsigned     ext_eiid [$];
    int unsigned     int_eiid [$];
    int unsigned     src;
    int unsigned     eiid;
    int unsigned     hits     [$];
    int unsigned     seen;
    int unsigned     n_ext;
    int unsigned     n_int;
    string           what;
    longint unsigned ext_addr;
    what  = aw_stall ? "AW held" : "B held";
    n_ext = cfg.MsiInFlight + cfg.AxiMstOutstanding + 2;
    n_int = cfg.MsiInFlight + 2;
    env.sb.held_msi_writes.delete();
    env.sb.held_msi_data.delete();
    env.msi.drv.hold_aw = aw_stall;
    env.msi.drv.hold_b  = !aw_stall;
    // External messages: child-domain sources aimed at hart 0's supervisor file address.
    for (int unsigned n = 0; n < n_ext; n++) begin
      src  = take_src();
      eiid = take_eiid();
      config_source(1, src, 0, 0, eiid);
      reg_wr(1, OffSetipnum, 32'(src));
      ext_eiid.push_back(eiid);
    end
    env.wait_fabric(100);
    // Internal messages from the root to hart 0's machine file, and a genmsi.
    for (int unsigned n = 0; n < n_int; n++) begin
      src  = take_src();
      eiid = take_eiid();
      config_source(0, src, 0, 0, eiid);
      reg_wr(0, OffSetipnum, 32'(src));
      int_eiid.push_back(eiid);
    end
    eiid = take_eiid();
    genmsi(0, 0, eiid);
    int_eiid.push_back(eiid);
    env.wait_fabric(300);
    foreach (int_eiid[k]) begin
      files_with(int_eiid[k], hits);
      if (hits.size() != 1 || hits[0] != esk_pkg::FileM) begin
        env.sb.mismatch($sformatf(
                        "no_hol %s: internal message of EIID %0d %s",
                        what,
                        int_eiid[k],
                        (hits.size() == 0) ? "not delivered while the external target is stalled" :
                                                       "delivered to the wrong file"
                        ));
      end
      foreach (hits[j]) clear_eip(hits[j], int_eiid[k]);
    end
    // The stall ends: every external message exactly once.
    env.msi.drv.hold_aw = 1'b0;
    env.msi.drv.hold_b  = 1'b0;
    env.wait_fabric(60 * n_ext + 400);
    ext_addr = msi_addr(1'b1, 0, 0);
    foreach (ext_eiid[k]) begin
      seen = 0;
      foreach (env.sb.held_msi_writes[j]) begin
        if (env.sb.held_msi_writes[j].addr == ext_addr &&
            env.sb.held_msi_data[j].data[32*ext_addr[2]+:32] == 32'(ext_eiid[k])) begin
          seen++;
        end
      end
      if (seen != 1) begin
        env.sb.mismatch($sformatf(
                        {
                          "no_hol %s: external message of EIID %0d to 0x%0h ",
                          "sent %0d times, expected once"
                        },
                        what,
                        ext_eiid[k],
                        ext_addr,
                        seen
                        ));
      end
    end
    if (env.sb.held_msi_writes.size() != ext_eiid.size()) begin
      env.sb.mismatch($sformatf(
                      "no_hol %s: %0d external writes, expected %0d",
                      what,
                      env.sb.held_msi_writes.size(),
                      ext_eiid.size()
                      ));
    end
  endtask

  virtual task body();
    next_src  = 1;
    next_eiid = 1;
    own_ports();
    domaincfg(0, 1'b1, 1'b1);
    domaincfg(1, 1'b1, 1'b1);
    // The root's machine files are the block's own, the supervisor base is external.
    msiaddr(cfg.ImsicMBase >> 12, 64'h9_0000, cfg.HartIdxBits, cfg.GroupBits, cfg.GroupShift, 0,
            esk_pkg::guest_sel_w(cfg));
    phase(1'b0);
    phase(1'b1);
    release_ports();
  endtask

endclass
