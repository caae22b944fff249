// esk_test_src_modes: every source mode in MSI delivery mode, on both configurations.
//
// Setup: the root's msiaddrcfg aimed at the block's own files, root domain IE and DM, hart 0's
// machine file delivering with every identity enabled. One source per mode (Inactive,
// Detached, Edge1, Edge0, Level1, Level0), each aimed at its own identity of that file.
// Stimulus per source, each step followed by a quiesce and exact reads of setip and in_clrip
// and a claim of everything pending (the claims return what the model predicts):
//   * wire: a rising edge, held; a falling edge; a short pulse (two fabric cycles, edge and
//     detached modes only); a pulse of eight always-on cycles;
//   * setipnum with the input low and with it high; setip; clripnum and in_clrip while the
//     domain's IE is 0 (pending held, then cleared or sent when IE returns to 1);
//   * a level source raised and held: one MSI, no second one while high; setipnum while high
//     re-pends it; dropped: nothing;
//   * a mode change while the input is high (no edge from the change itself).
// Wire changes are separated from configuration writes by a quiesce, and level sources hold
// each level for longer than the APLIC latency bound.
// Checks: B, R, CSR and line levels against the model.
class esk_test_src_modes extends esk_test_base;

  esk_pkg::esk_sm_e modes[6];

  function new(esk_env env_in);
    super.new(env_in, "src_modes");
    claim(ChkAxiB);
    claim(ChkAxiR);
    claim(ChkCsr);
    claim(ChkLine);
    watchdog_cycles = 2000000;
    modes = '{
        esk_pkg::SmInactive,
        esk_pkg::SmDetached,
        esk_pkg::SmEdge1,
        esk_pkg::SmEdge0,
        esk_pkg::SmLevel1,
        esk_pkg::SmLevel0
    };
  endfunction

  // Quiesce, read the pending and input words, claim everything of hart 0's machine file.
  task observe();
    logic [31:0] v;
    env.wait_quiet();
    env.check_lines();
    env.aplic_read(0, OffSetip, v);
    env.aplic_read(0, OffInClrip, v);
    env.claim_all(0, esk_pkg::FileM);
    env.check_lines();
  endtask

  task hold(int unsigned cycles = 200);
    env.wait_fabric(cycles);
  endtask

  virtual task body();
    int unsigned s;
    env.msiaddr_own();
    domaincfg(0, 1'b1, 1'b1);
    env.ireg_write(0, esk_pkg::FileM, esk_pkg::IselEidelivery, 64'd1);
    enable_all_ids(0, esk_pkg::FileM);
    foreach (modes[m]) begin
      s = m + 1;
      setup_source(0, s, modes[m], 0, 0, 20 + s);
    end
    read_region(0, 32'h0004, 32'h0018);
    read_region(0, 32'h3004, 32'h3018);
    observe();

    foreach (modes[m]) begin
      s = m + 1;
      $display("[%0t ps] source %0d, mode %0d", $time, s, modes[m]);
      // A rising edge, held, then a falling edge
      env.wire_set(s, 1'b1);
      hold();
      observe();
      env.wire_set(s, 1'b0);
      hold();
      observe();
      // setipnum with the input low, then with it high
      env.aplic_write(0, OffSetipnum, 32'(s));
      observe();
      env.wire_set(s, 1'b1);
      hold();
      observe();
      env.aplic_write(0, OffSetipnum, 32'(s));
      observe();
      env.aplic_write(0, OffSetip, 32'd1 << s);
      observe();
      // With IE 0: pending is held; clripnum clears it; setip again, then IE 1 sends it
      domaincfg(0, 1'b0, 1'b1);
      env.aplic_write(0, OffSetipnum, 32'(s));
      observe();
      env.aplic_write(0, OffClripnum, 32'(s));
      observe();
      env.aplic_write(0, OffSetip, 32'd1 << s);
      env.aplic_write(0, OffInClrip, 32'd1 << s);
      observe();
      env.aplic_write(0, OffSetipnum, 32'(s));
      observe();
      domaincfg(0, 1'b1, 1'b1);
      observe();
      env.wire_set(s, 1'b0);
      hold();
      observe();
      // A short pulse in the fabric clock (not for level modes: a level that drops before the
      // commit point may send nothing, see the scoreboard) and one in the always-on clock
      if (modes[m] != esk_pkg::SmLevel1 && modes[m] != esk_pkg::SmLevel0) begin
        env.wire_pulse(s, 2);
        hold();
        observe();
      end
      env.wire_pulse(s, 8, 1'b1);
      hold();
      observe();
      // A mode change with the input high: no edge from the change itself
      env.wire_set(s, 1'b1);
      hold();
      observe();
      env.aplic_write(0, OffSourcecfg + 4 * (s - 1), 32'(esk_pkg::SmEdge1));
      observe();
      env.aplic_write(0, OffSourcecfg + 4 * (s - 1), 32'(modes[m]));
      env.aplic_write(0, OffSetienum, 32'(s));
      observe();
      env.wire_set(s, 1'b0);
      hold();
      observe();
    end
    read_region(0, 32'h1C00, 32'h1C04);
    read_region(0, 32'h1E00, 32'h1E04);
  endtask

endclass
