// esk_test_child_modes: wired inputs of inactive and detached sources of each child domain in
// MSI delivery mode, on both configurations.
//
// Rule under test (register specification, sourcecfg source modes; "The RISC-V Advanced
// Interrupt Architecture", APLIC chapter, source modes): the input of an inactive source and of
// a detached source is ignored, whichever domain owns the source and whatever its delivery
// mode; a detached source is still pended by setipnum, an inactive one is not.
// Setup: the root's msiaddrcfg aimed at the block's own files. For each child domain d: DM = 1
// (MSI) and IE = 1 in d; source 2d delegated by the root to d, left inactive by d (the
// sourcecfg a delegation leaves), then made detached and aimed at d's first hart's supervisor
// file, enabled.
// Stimulus per mode: the wire raised, held, dropped, and a pulse of two fabric cycles; in
// detached mode then setipnum of the source (it pends and is sent), and a claim of the
// identity.
// Checks: the exact reads of sourcecfg, setip and target in every domain after each step, the
// lines, the claim, every B and R, against the reference model.
class esk_test_child_modes extends esk_test_base;

  function new(esk_env env_in);
    super.new(env_in, "child_modes");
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

  task wire_steps(int unsigned s);
    env.wire_set(s, 1'b1);
    env.wait_fabric(100);
    observe(s);
    env.wire_set(s, 1'b0);
    env.wait_fabric(100);
    observe(s);
    env.wire_set(s, 1'b1);
    env.wait_fabric(2);
    env.wire_set(s, 1'b0);
    env.wait_fabric(100);
    observe(s);
  endtask

  virtual task body();
    int unsigned s;
    int unsigned h;
    int unsigned id;
    int unsigned got;
    env.msiaddr_own();
    domaincfg(0, 1'b1, 1'b1);
    for (int unsigned d = 1; d < cfg.NumDomains; d++) begin
      s  = 2 * d;
      h  = first_hart(d);
      id = rand_id();
      $display("[%0t ps] child domain %0d: source %0d, hart %0d, identity %0d", $time, d, s, h, id);
      domaincfg(d, 1'b1, 1'b1);
      delegate(s, d);
      observe(s);
      // Inactive in d (as the delegation leaves it)
      wire_steps(s);
      // Detached in d, aimed at the hart's supervisor file
      open_file(h, esk_pkg::FileS, id);
      setup_source(d, s, esk_pkg::SmDetached, h, 0, id);
      observe(s);
      wire_steps(s);
      env.aplic_write(d, OffSetipnum, 32'(s));
      observe(s);
      env.topei(h, esk_pkg::FileS, 1'b1, got);
      env.check_lines();
      // Back to inactive for the end of the test
      env.aplic_write(d, OffSourcecfg + 4 * (s - 1), 32'(esk_pkg::SmInactive));
      observe(s);
    end
  endtask

endclass
