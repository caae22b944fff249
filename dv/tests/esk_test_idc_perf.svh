// esk_test_idc_perf: latencies of direct delivery, printed as PERF lines, on both configurations.
//
// Figures and targets (design values of the IDC unit page, section "Latency", and the
// architecture specification, section "Latency budgets", "Wired edge to the hart line in direct
// mode" and "claimi to the next topi"; the subsystem idle, the hart's file at eidelivery
// 0x40000000):
//   direct_edge_to_line  from the fabric edge that drives a rising wire (the first synchronizer
//                        flop samples it at the next edge, F1) to the first hart clock edge at
//                        which meip is high at the hart port: target 10 F + 3 H (F10 the line
//                        register of the M file, then the two-flop synchronizer), in ps;
//   idc_claim_next_read  a claimi read and an idelivery read of the same IDC issued in the same
//                        cycle on the APLIC port, the manager agent without valid gaps and with
//                        R ready always high: fabric cycles from the R handshake of the claimi to
//                        that of the idelivery read, which the IDC never holds: the APLIC slave's
//                        read-to-read spacing (no target: the APLIC slave has no throughput
//                        target, APLIC unit page, "Register pipeline");
//   idc_claim_next_topi_port  the same with a topi read in place of the idelivery read, with two
//                        sources pending. The IDC answers the claimi in A+1 with the claim pulse
//                        and accepts the next topi read in A+1+NumWords+4 (IDC unit page,
//                        "Latency"; architecture specification, "Latency budgets", "claimi to
//                        the next topi"), so its R handshake may follow the claimi's by at most
//                        NumWords + 5 cycles, or by the slave's own spacing when that is longer:
//                        target max(idc_claim_next_read, NumWords + 5). The IDC's own wait (claim
//                        pulse to the acceptance of the next topi read, NumWords + 4) is not
//                        visible at the block's ports when the slave's spacing is longer (at
//                        bring-up); the IDC unit testbench measures it (PERF idc_claim_next_topi
//                        of tb_esk_idc).
// Each figure is the worst over Reps repetitions; a figure above its target is a FAIL line.
// Stimulus: root in direct mode, IE 1, IDC of hart 0 delivering, Edge1 sources aimed at hart 0.
// Checks: the scoreboard checks every response and line level against the reference model; the
// topi read must return the second source (the specification's next top), and the claimi the
// first.
class esk_test_idc_perf extends esk_test_idc_base;

  localparam int unsigned Reps = 8;

  function new(esk_env env_in);
    super.new(env_in, "idc_perf");
    claim(ChkAxiB);
    claim(ChkAxiR);
    claim(ChkCsr);
    claim(ChkLine);
  endfunction

  function int unsigned num_words();
    return (cfg.NumSources + 1 + 63) / 64;
  endfunction

  virtual task body();
    longint unsigned worst_ps;
    longint unsigned t;
    longint unsigned target_ps;
    int unsigned     worst_cyc;
    int unsigned     worst_read;
    int unsigned     target_cyc;
    int unsigned     c;
    int unsigned     src_a;
    int unsigned     src_b;
    src_a = 1;
    src_b = cfg.NumSources;  // the last source word: the rescan walks every word
    direct_init(0);
    eidelivery(0, 1'b1, EidelivAplic);
    direct_source(0, src_a, esk_pkg::SmEdge1, 0, 1);
    direct_source(0, src_b, esk_pkg::SmEdge1, 0, 2);
    settle();
    worst_ps = 0;
    for (int unsigned r = 0; r < Reps; r++) begin
      edge_to_line(src_a, t);
      if (t > worst_ps) worst_ps = t;
      idc_expect(0, 0, IdcClaimi, topi_value(src_a, 1), "claim of the edge");
      env.wire_set(src_a, 1'b0);
      settle();
    end
    target_ps = 10 * env.fabric_ps + 3 * env.hart_ps;
    $display("PERF direct_edge_to_line %0d ps target %0d", worst_ps, target_ps);
    if (worst_ps > target_ps) begin
      $display("FAIL: direct_edge_to_line %0d ps above its target %0d ps", worst_ps, target_ps);
    end
    worst_read = 0;
    for (int unsigned r = 0; r < Reps; r++) begin
      env.aplic_write(0, OffSetipnum, 32'(src_a));
      settle();
      claim_then_read(src_a, IdcIdelivery, 32'd1, c);
      if (c > worst_read) worst_read = c;
      settle();
    end
    $display("PERF idc_claim_next_read %0d cycles", worst_read);
    worst_cyc = 0;
    for (int unsigned r = 0; r < Reps; r++) begin
      env.aplic_write(0, OffSetipnum, 32'(src_a));
      env.aplic_write(0, OffSetipnum, 32'(src_b));
      settle();
      claim_then_topi(src_a, src_b, c);
      if (c > worst_cyc) worst_cyc = c;
      idc_expect(0, 0, IdcClaimi, topi_value(src_b, 2), "claim of the second source");
      settle();
    end
    target_cyc = (worst_read > num_words() + 5) ? worst_read : num_words() + 5;
    $display("PERF idc_claim_next_topi_port %0d cycles target %0d", worst_cyc, target_cyc);
    checks_done++;
    if (worst_read == 0) env.sb.mismatch("idc_perf: no read-to-read spacing was measured");
    if (worst_cyc > target_cyc) begin
      $display("FAIL: idc_claim_next_topi_port %0d cycles above its target %0d", worst_cyc,
               target_cyc);
    end
  endtask

  // A rising edge of src; t is the time from the driving fabric edge to meip high at the port.
  task edge_to_line(int unsigned src, output longint unsigned t);
    longint unsigned t0;
    t0 = 0;
    t  = 0;
    fork
      begin
        env.wires.set(src, 1'b1);
        t0 = longint'($time);
      end
      begin
        @(posedge env.imsic_vif.clk_i);
        while (env.lines_vifs[0].meip !== 1'b1) @(posedge env.lines_vifs[0].clk_i);
        t = longint'($time);
      end
    join
    checks_done++;
    if (t < t0 || t0 == 0) env.sb.mismatch("idc_perf: meip rose before the edge was driven");
    t = t - t0;
    settle();
  endtask

  task claim_then_topi(int unsigned src_a, int unsigned src_b, output int unsigned cycles);
    claim_then_read(src_a, IdcTopi, topi_value(src_b, 2), cycles);
  endtask

  // A claimi read and a read of register r of the same IDC, issued in the same cycle; cycles
  // from the claimi's R handshake to the other's. The second read must return exp.
  task claim_then_read(int unsigned src_a, int unsigned r, logic [31:0] exp,
                       output int unsigned cycles);
    int unsigned gap_save;
    int unsigned rready_save;
    esk_axi_item c_it;
    esk_axi_item t_it;
    int unsigned n;
    int unsigned c_at;
    int unsigned t_at;
    c_it = esk_axi_item::new_read(env.rand_id(), env.aplic_addr(0, idc_off(0, IdcClaimi)), 8'd0,
                                  3'd2, esk_pkg::AxiBurstIncr);
    t_it = esk_axi_item::new_read(env.rand_id(), env.aplic_addr(0, idc_off(0, r)), 8'd0, 3'd2,
                                  esk_pkg::AxiBurstIncr);
    gap_save = env.aplic.drv.gap_pct;
    rready_save = env.aplic.drv.rready_pct;
    env.aplic.drv.gap_pct = 0;
    env.aplic.drv.rready_pct = 100;
    env.axi_send(PortAplic, c_it);
    env.axi_send(PortAplic, t_it);
    n    = 0;
    c_at = 0;
    t_at = 0;
    while (!(c_it.done && t_it.done) && n < 10000) begin
      @(posedge env.imsic_vif.clk_i);
      n++;
      if (c_it.done && c_at == 0) c_at = n;
      if (t_it.done && t_at == 0) t_at = n;
    end
    env.aplic.drv.gap_pct    = gap_save;
    env.aplic.drv.rready_pct = rready_save;
    cycles                   = (t_at > c_at) ? t_at - c_at : 0;
    expect_eq(c_it.rdata[0][63:32], topi_value(src_a, 1), "idc_perf claimi");
    expect_eq(r[2] ? t_it.rdata[0][63:32] : t_it.rdata[0][31:0], exp,
              "idc_perf read after the claim");
    checks_done++;
    if (t_at <= c_at) env.sb.mismatch("idc_perf: the second read answered before the claimi read");
  endtask

endclass
