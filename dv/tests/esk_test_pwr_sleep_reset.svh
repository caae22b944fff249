// esk_test_pwr_sleep_reset: a fabric reset alone while a cluster is asleep and powered down
// (its hart clock stopped), on both configurations.
//
// Rule under test (architecture specification, "Power and quiesce interfaces", cluster sleep
// state): clctrl SLEEP and each cluster's sleep and wake state are held in the always-on domain,
// so a fabric reset does not lose them: after the reset the page still reads SLEEP = 1 and
// ASLEEP = 1 for the sleeping cluster, the cluster's crossings stay held (its port closed), and
// the wake rule applies to it as before the reset.
// Stimulus, for the first and the last cluster, on the cluster's first hart h (its machine file
// with eidelivery 1 and every identity enabled):
//   1. SLEEP = 1, ASLEEP awaited, the cluster powered down (hart clock stopped, reset held).
//   2. The fabric reset alone (rst_fabric_ni; the always-on and cluster resets untouched),
//      asserted at a time not aligned to any clock and held FabResetHoldPs; the reference model
//      takes the fabric reset (its always-on state kept).
//   3. Re-initialisation as far as software can reach a sleeping cluster: the block's idle
//      Q-channel handshake (accepted within the idle bound), SettleCycles fabric cycles for the
//      page's status to be synchronized again, then clctrl and clstatus read.
//   4. The cluster's power controller powers it up on its own; SLEEP = 0, ASLEEP awaited low;
//      the hart re-initialises its file (eidelivery 1, its identities enabled: the fabric reset
//      cleared them); SLEEP = 1, ASLEEP, power-down; an MSI: the first deliverable interrupt
//      after the reset and re-initialisation must raise the wake, and its claim after SLEEP = 0
//      returns it.
// Checks: clctrl SLEEP reads 1 after the reset (scoreboard against the model, which keeps it);
// clstatus ASLEEP reads 1 in every read of step 3 (the status tells the truth: the cluster is
// powered down) and WAKE 0 (no interrupt is deliverable: the files were reset); no wake request
// from the reset (scoreboard's wake rule); the Q-channel accept; step 4 as in pwr_wake.
// Not reachable at the ports: an interrupt deliverable to the sleeping cluster between the reset
// and its power-up, since the fabric reset clears every file's eidelivery and enables and only
// the cluster's own harts can set them again.
class esk_test_pwr_sleep_reset extends esk_test_pwr_base;

  localparam int unsigned FabResetHoldPs = 20000;
  localparam int unsigned SettleCycles = 64;
  localparam int unsigned StatusReads = 4;
  localparam int unsigned WakeAon = 40;

  int unsigned n_cases;

  function new(esk_env env_in);
    super.new(env_in, "pwr_sleep_reset");
    claim(ChkAxiB);
    claim(ChkAxiR);
    claim(ChkCsr);
    n_cases = 0;
  endfunction

  // The fabric reset alone, the model reset with the fabric (its always-on state kept).
  task fabric_reset();
    #($urandom_range(1999) + 1);
    env.rst_vif.fabric_n = 1'b0;
    $display("[%0t ps] fabric reset asserted", $time);
    env.sb.lines_armed = 1'b0;
    env.wait_fabric(2);
    env.imsic.drv.flush();
    env.aplic.drv.flush();
    env.sb.reset(1'b1);
    for (int unsigned s = 1; s <= cfg.NumSources; s++) env.sb.model.wire_set(s, env.wires.level(s));
    hold_lines();
    #(FabResetHoldPs);
    env.rst_vif.fabric_n = 1'b1;
    while (env.imsic_vif.rst_ni !== 1'b1) env.wait_fabric(1);
    env.wait_fabric(8);
    env.sb.lines_armed = 1'b1;
  endtask

  task one(int unsigned c);
    int unsigned            h;
    int unsigned            id;
    int unsigned            got;
    bit                     accepted;
    logic            [31:0] v;
    longint unsigned        t;
    h  = c * cfg.HartsPerCluster;
    id = rand_id();
    open_file(h, esk_pkg::FileM, id);
    enable_all_ids(h, esk_pkg::FileM);
    env.wait_quiet();

    // 1, 2: asleep, powered down, the fabric reset.
    sleep(c);
    env.wake.power_down(c);
    fabric_reset();
    release_lines();

    // 3: the block idle, status read.
    wait_qactive_low();
    request(accepted, 1'b1);
    leave();
    env.wait_fabric(SettleCycles);
    csp_read(OffClctrl + 8 * c, v);
    $display("TEST pwr_sleep_reset: cluster %0d after the fabric reset: clctrl 0x%08h", c, v);
    for (int unsigned n = 0; n < StatusReads; n++) begin
      csp_read(OffClstatus + 8 * c, v);
      $display("TEST pwr_sleep_reset: cluster %0d after the fabric reset: clstatus 0x%08h", c, v);
      check(v[0] == 1'b1, $sformatf(
            {
              "cluster %0d, powered down and asleep: ASLEEP reads 0 after ",
              "a fabric reset (read %0d)"
            },
            c,
            n
            ));
      check(v[1] == 1'b0, $sformatf("cluster %0d: WAKE reads 1 after a fabric reset", c));
      env.wait_fabric(8);
    end
    check(env.wake_vif.wake_req[c] !== 1'b1, $sformatf(
          "cluster %0d: a wake request with no deliverable interrupt after the fabric reset", c));

    // 4: powered up by its own power controller, re-initialised, asleep again, woken.
    env.wake.power_up(c);
    wake_up(c);
    open_file(h, esk_pkg::FileM, id);
    enable_all_ids(h, esk_pkg::FileM);
    env.wait_quiet();
    sleep(c);
    env.wake.power_down(c);
    t = longint'($time);
    env.imsic_msi(h, esk_pkg::FileM, id);
    for (int unsigned n = 0; n < WakeAon && env.wake.rise_time[c] <= t; n++) wait_aon(1);
    check(env.wake.rise_time[c] > t, $sformatf(
          "cluster %0d: the first deliverable interrupt after the fabric reset raised no wake", c));
    if (env.wake.rise_time[c] <= t) env.wake.power_up(c);
    for (int unsigned n = 0; n < 400 && !env.wake.powered[c]; n++) wait_aon(1);
    wake_up(c);
    env.check_lines();
    env.topei(h, esk_pkg::FileM, 1'b1, got);
    env.check_lines();
    n_cases++;
  endtask

  virtual task body();
    int unsigned last;
    last = cfg.NumClusters - 1;
    env.wait_quiet();
    one(0);
    if (last != 0) one(last);
    check(n_cases == ((last != 0) ? 2 : 1), "not every case ran");
  endtask

endclass
