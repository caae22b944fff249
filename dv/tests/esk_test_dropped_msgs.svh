// esk_test_dropped_msgs: messages refused at the route check do not keep a message slot
// (architecture specification, section "APLIC-to-file message path": a bad target masks, a
// genmsi that fails the route check is dropped and Busy clears).
//
// In the root domain (messages to the block's own files), more times than messages in flight:
// a genmsi with an EIID of 0 or above NumIds (dropped), Busy polled until it clears; a source
// aimed at EIID 0 set pending (held, masked). Then good genmsi writes and good sources to the
// machine file of hart 0, whose lines and claims the scoreboard checks against the model: each
// good message must still be delivered. Repeated for the first child domain and the supervisor
// file.
class esk_test_dropped_msgs extends esk_test_base;

  function new(esk_env env_in);
    super.new(env_in, "dropped_msgs");
    claim(ChkAxiB);
    claim(ChkAxiR);
    claim(ChkCsr);
    claim(ChkLine);
    watchdog_cycles = 2000000;
  endfunction

  // genmsi of domain d, then Busy (bit 12) polled until it clears; the scoreboard does not
  // compare Busy (the untimed model commits at once).
  task genmsi_wait(int unsigned d, int unsigned hart, int unsigned eiid);
    logic [31:0] v;
    env.aplic_write(d, OffGenmsi, {14'(hart), 7'd0, 11'(eiid)});
    for (int unsigned n = 0; n < 200; n++) begin
      env.aplic_read(d, OffGenmsi, v);
      if (!v[12]) return;
      env.wait_fabric(10);
    end
    env.sb.mismatch($sformatf("dropped_msgs: genmsi of domain %0d to EIID %0d stays Busy", d, eiid
                    ));
  endtask

  task one_domain(int unsigned d, int unsigned file, int unsigned first_src);
    int unsigned n;
    int unsigned s;
    n = cfg.MsiInFlight + 3;
    open_file(0, file, 1);
    enable_all_ids(0, file);
    for (int unsigned k = 0; k < n; k++) begin
      genmsi_wait(d, 0, (k % 2 == 0) ? 0 : cfg.NumIds + 1 + rnd(2047 - cfg.NumIds - 1));
    end
    for (int unsigned k = 0; k < n; k++) begin
      s = first_src + k;
      if (d != 0) delegate(s, d);
      setup_source(d, s, esk_pkg::SmDetached, 0, 0, 0);
      env.aplic_write(d, OffSetipnum, 32'(s));
    end
    env.wait_quiet();
    // Good messages after the refused ones.
    genmsi_wait(d, 0, 1 + rnd(cfg.NumIds - 1));
    for (int unsigned k = 0; k < n; k++) begin
      s = first_src + n + k;
      if (d != 0) delegate(s, d);
      setup_source(d, s, esk_pkg::SmDetached, 0, 0, 1 + rnd(cfg.NumIds - 1));
      env.aplic_write(d, OffSetipnum, 32'(s));
    end
    env.wait_quiet();
    env.check_lines();
    env.claim_all(0, file, cfg.NumIds + 1);
    env.check_lines();
  endtask

  virtual task body();
    int unsigned n;
    n = cfg.MsiInFlight + 3;
    domaincfg(0, 1'b1, 1'b1);
    domaincfg(1, 1'b1, 1'b1);
    env.msiaddr_own();
    one_domain(0, esk_pkg::FileM, 1);
    one_domain(1, esk_pkg::FileS, 1 + 2 * n);
  endtask

endclass
