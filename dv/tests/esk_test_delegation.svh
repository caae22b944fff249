// esk_test_delegation: delegation of sources to each child domain, on both configurations.
//
// Setup: the root's msiaddrcfg aimed at the block's own files. For each child domain d: a
// source delegated by the root to d (the root's sourcecfg reads D = 1 and the child index,
// the other children read 0), configured by d as Edge1 and aimed at d's first hart, first at
// its supervisor file and then at its guest file 1 (guest index 1); d's IE and DM set, the
// files delivering and enabled. A wired edge then raises seip (then geip and sgeip), and the
// claim through the S (then VS) CSR access returns the identity.
// Route check: d's target rewritten to a hart outside d's hart set (when there is one) or to
// an identity above NumIds: the source stays pending and masked (nothing is sent); a
// rewrite to a reachable file lifts the mask and the MSI is sent. Then the root takes the
// source back with D = 0 (d reads 0, the source is reset in the root), and a second source is
// delegated and then re-delegated by the root while pending in d.
// Every quiesce is followed by exact reads of sourcecfg, setip and target in every domain.
// Checks: B, R, CSR and line levels against the model.
class esk_test_delegation extends esk_test_base;

  function new(esk_env env_in);
    super.new(env_in, "delegation");
    claim(ChkAxiB);
    claim(ChkAxiR);
    claim(ChkCsr);
    claim(ChkLine);
    watchdog_cycles = 2000000;
  endfunction

  task observe(int unsigned s);
    logic [31:0] v;
    env.wait_quiet();
    env.check_lines();
    for (int unsigned d = 0; d < cfg.NumDomains; d++) begin
      env.aplic_read(d, OffSourcecfg + 4 * (s - 1), v);
      env.aplic_read(d, OffSetip + 4 * (s / 32), v);
      env.aplic_read(d, OffTarget + 4 * (s - 1), v);
    end
  endtask

  // A hart outside domain d's hart set, or NumHarts when every hart is in it.
  function int unsigned outside_hart(int unsigned d);
    for (int unsigned h = 0; h < cfg.NumHarts; h++) begin
      if (!cfg.DomainHarts[d][h]) return h;
    end
    return cfg.NumHarts;
  endfunction

  task edge_and_claim(int unsigned s, int unsigned hart, int unsigned file);
    int unsigned got;
    env.wire_set(s, 1'b1);
    env.wait_fabric(100);
    observe(s);
    env.topei(hart, file, 1'b1, got);
    env.check_lines();
    env.wire_set(s, 1'b0);
    env.wait_fabric(100);
    observe(s);
  endtask

  virtual task body();
    int unsigned       s;
    int unsigned       s2;
    int unsigned       h;
    int unsigned       id;
    int unsigned       oh;
    int unsigned       got;
    esk_pkg::csr_rsp_t rsp;
    env.msiaddr_own();
    domaincfg(0, 1'b1, 1'b1);
    for (int unsigned d = 1; d < cfg.NumDomains; d++) begin
      s  = 2 * d;
      s2 = 2 * d + 1;
      h  = first_hart(d);
      id = rand_id();
      $display("[%0t ps] child domain %0d: source %0d, hart %0d, identity %0d", $time, d, s, h, id);
      // Delegation and the views of every domain
      env.aplic_write(0, OffSourcecfg + 4 * (s - 1), 32'(esk_pkg::SmEdge1));
      delegate(s, d);
      observe(s);
      domaincfg(d, 1'b1, 1'b1);
      setup_source(d, s, esk_pkg::SmEdge1, h, 0, id);
      observe(s);
      // Supervisor file
      open_file(h, esk_pkg::FileS, id);
      edge_and_claim(s, h, esk_pkg::FileS);
      // Guest file 1, with hgeie so that sgeip follows
      open_file(h, esk_pkg::FileS + 1, id);
      env.csr_access(h, esk_pkg::CsrOpSet, esk_pkg::CsrRegHgeie, esk_pkg::PrivM, 0, '0, 64'd2, rsp);
      env.aplic_write(d, OffTarget + 4 * (s - 1), msi_target(h, 1, id));
      edge_and_claim(s, h, esk_pkg::FileS + 1);
      // Route check: an unreachable file masks the source, a rewrite lifts the mask
      oh = outside_hart(d);
      if (oh < cfg.NumHarts) begin
        env.aplic_write(d, OffTarget + 4 * (s - 1), msi_target(oh, 0, id));
      end else begin
        env.aplic_write(d, OffTarget + 4 * (s - 1), msi_target(h, 0, cfg.NumIds + 1));
      end
      env.wire_set(s, 1'b1);
      env.wait_fabric(100);
      observe(s);
      env.wire_set(s, 1'b0);
      env.wait_fabric(100);
      observe(s);
      env.aplic_write(d, OffTarget + 4 * (s - 1), msi_target(h, 0, id));
      observe(s);
      env.topei(h, esk_pkg::FileS, 1'b1, got);
      env.check_lines();
      // Taken back by the root with D = 0
      env.aplic_write(0, OffSourcecfg + 4 * (s - 1), 32'(esk_pkg::SmEdge1));
      observe(s);
      // A pending source re-delegated to the root's other child, or taken back
      delegate(s2, d);
      domaincfg(d, 1'b0, 1'b1);
      setup_source(d, s2, esk_pkg::SmDetached, h, 0, id);
      env.aplic_write(d, OffSetipnum, 32'(s2));
      observe(s2);
      if (cfg.NumDomains > 2) delegate(s2, (d == 1) ? 2 : 1);
      else env.aplic_write(0, OffSourcecfg + 4 * (s2 - 1), 32'(esk_pkg::SmDetached));
      observe(s2);
      domaincfg(d, 1'b1, 1'b1);
      observe(s2);
      env.claim_all(h, esk_pkg::FileS);
      env.claim_all(h, esk_pkg::FileS + 1);
      env.check_lines();
    end
  endtask

endclass
