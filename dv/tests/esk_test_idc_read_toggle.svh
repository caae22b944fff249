// esk_test_idc_read_toggle: topi and claimi reads while a level source of the same IDC toggles
// faster than a rescan, on both configurations.
//
// The IDC holds a topi or claimi read while its IDC is rescanned; each loss of its cached source
// is a new trigger (IDC unit page, sections "Rescan triggers" and "Register access and ready",
// "Bound of the wait"), and the page gives no bound while such triggers continue. Until it
// does, this test judges completion against a limit of its own, ReadWatchdog: the APLIC slave's
// round trip for an IDC access (APLIC unit page, "Register pipeline": 7 cycles, and one cycle
// for each of the two register slices) plus four rescans of NumWords + 4 cycles.
// Stimulus, for each IDC (domain d, hart k): source S (Edge1, IPRIO 2, in the last source word)
// pending, source L (Level1, IPRIO 1, the better one) aimed at k; L's input toggled every 2 to 6
// fabric cycles while a topi read and then a claimi read are issued on the APLIC port (the
// scoreboard holds the wires, the APLIC reads and the lines meanwhile: the model is untimed and
// a level source that toggles within the latency bound is outside its windows). If a read has
// not completed ReadWatchdog cycles after its AR handshake, the toggling stops (so that the read
// completes and the run goes on) and the wait is reported as a mismatch.
// Checks: each read completes within ReadWatchdog; topi and claimi return S or L with its IPRIO
// (S has been eligible throughout, so 0 is wrong); the claimi's outcome is applied to the model
// (L low at the end; S claimed or not); after the holds end the scoreboard compares every later
// response and line with the model, and the drain claims S exactly once over the round.
class esk_test_idc_read_toggle extends esk_test_idc_base;

  localparam int unsigned PrioL = 1;
  localparam int unsigned PrioS = 2;
  localparam int unsigned Rounds = 4;

  int unsigned worst_wait;
  int unsigned late_reads;

  function new(esk_env env_in);
    super.new(env_in, "idc_read_toggle");
    claim(ChkAxiB);
    claim(ChkAxiR);
    claim(ChkCsr);
    claim(ChkLine);
    worst_wait = 0;
    late_reads = 0;
  endfunction

  function int unsigned num_words();
    return (cfg.NumSources + 1 + 63) / 64;
  endfunction

  // The test's own limit on a read's AR-to-R time while the level source toggles (see above).
  function int unsigned read_watchdog();
    return 7 + 2 + 4 * (num_words() + 4);
  endfunction

  virtual task body();
    for (int unsigned d = 0; d < cfg.NumDomains; d++) begin
      if (!has_idc(d)) continue;
      direct_init(d);
      for (int unsigned h = 0; h < cfg.NumIdcHarts; h++) begin
        if (is_idc_hart(d, h)) one_idc(d, h);
      end
    end
    $display("PERF idc_read_toggling %0d cycles target %0d", worst_wait, read_watchdog());
    checks_done++;
    if (late_reads != 0) begin
      env.sb.mismatch($sformatf(
                      "idc_read_toggle: %0d reads waited longer than %0d cycles (worst %0d)",
                      late_reads,
                      read_watchdog(),
                      worst_wait
                      ));
    end
  endtask

  task one_idc(int unsigned d, int unsigned h);
    bit                 m;
    int unsigned        sl;
    int unsigned        ss;
    int unsigned        srcs[$];
    int unsigned        n_s;
    logic        [31:0] got;
    m  = is_machine(d);
    sl = 1 + 8 * d + h;
    ss = cfg.NumSources - 4 * d - h;
    $display("idc_read_toggle: domain %0d IDC of hart %0d, level source %0d, edge source %0d", d,
             h, sl, ss);
    eidelivery(h, m, EidelivAplic);
    direct_source(d, ss, esk_pkg::SmEdge1, h, PrioS);
    direct_source(d, sl, esk_pkg::SmLevel1, h, PrioL);
    settle();
    for (int unsigned r = 0; r < Rounds; r++) begin
      env.aplic_write(d, OffSetipnum, 32'(ss));
      settle();
      n_s = 0;
      toggled_read(d, h, sl, ss, IdcTopi, got);
      toggled_read(d, h, sl, ss, IdcClaimi, got);
      if (got[25:16] == 10'(ss)) n_s++;
      claim_loop(d, h, srcs);
      foreach (srcs[k]) if (srcs[k] == ss) n_s++;
      checks_done++;
      if (n_s != 1) begin
        env.sb.mismatch(
            $sformatf(
            "idc_read_toggle: domain %0d IDC %0d: source %0d claimed %0d times", d, h, ss, n_s));
      end
      settle();
    end
    env.aplic_write(d, OffSourcecfg + 4 * (sl - 1), 32'd0);
    env.aplic_write(d, OffSourcecfg + 4 * (ss - 1), 32'd0);
    eidelivery(h, m, 32'd0);
    settle();
  endtask

  // One read of register r of IDC h while source sl toggles; the value in got.
  task toggled_read(int unsigned d, int unsigned h, int unsigned sl, int unsigned ss,
                    int unsigned r, output logic [31:0] got);
    esk_axi_item        it;
    bit                 stop;
    bit                 late;
    int unsigned        cycles;
    int unsigned        n;
    logic        [31:0] v;
    string              what;
    it = esk_axi_item::new_read(env.rand_id(), env.aplic_addr(d, idc_off(h, r)), 8'd0, 3'd2,
                                esk_pkg::AxiBurstIncr);
    env.sb.hold_reads[PortAplic] = 1'b1;
    env.sb.hold_wires = 1'b1;
    foreach (env.sb.hold_lines[hh]) env.sb.hold_lines[hh] = 1'b1;
    stop = 1'b0;
    late = 1'b0;
    fork
      begin
        // toggling starts before the read and goes on until it has answered
        while (!stop) begin
          env.wires.set(sl, !env.wires.level(sl));
          env.wait_fabric(1 + rnd(4));
        end
        env.wires.set(sl, 1'b0);
      end
      begin
        env.wait_fabric(8);
        env.axi_send(PortAplic, it);
        n = 0;
        while (!it.done) begin
          env.wait_fabric(1);
          n++;
          if (it.aw_time != 0 && !late &&
              longint'($time) > it.aw_time + read_watchdog() * env.fabric_ps) begin
            late = 1'b1;
            stop = 1'b1;
          end
        end
        stop = 1'b1;
      end
    join
    env.wait_fabric(8);
    got    = it.addr[2] ? it.rdata[0][63:32] : it.rdata[0][31:0];
    cycles = 32'((it.resp_time - it.aw_time) / env.fabric_ps);
    if (cycles > worst_wait) worst_wait = cycles;
    what = $sformatf("idc_read_toggle: domain %0d IDC %0d offset 0x%02h", d, h, r);
    if (late) begin
      late_reads++;
      $display("%s: no answer %0d cycles after AR while source %0d toggled; %0d cycles in all",
               what, read_watchdog(), sl, cycles);
    end
    checks_done++;
    if (got != topi_value(ss, PrioS) && got != topi_value(sl, PrioL)) begin
      env.sb.mismatch($sformatf("%s: read 0x%08h, expected source %0d or %0d", what, got, ss, sl));
    end
    // The model: the level input low at the end; the read with S as its answer when it claimed S
    env.sb.model.wire_set(sl, 1'b0);
    if (r == IdcClaimi && got == topi_value(ss, PrioS)) begin
      void'(env.sb.model.aplic_read32(it.addr, v));
      expect_eq(v, got, {what, ": the model's claimi with the level source low"});
    end
    env.sb.hold_reads[PortAplic] = 1'b0;
    env.sb.hold_wires            = 1'b0;
    env.sb.update_all(env.sb.aplic_bound(), env.sb.idc_bound(esk_scoreboard::IdcEvWire));
    foreach (env.sb.hold_lines[hh]) begin
      env.sb.release_lines(hh, env.sb.idc_bound(esk_scoreboard::IdcEvWire));
    end
    settle();
  endtask

endclass
