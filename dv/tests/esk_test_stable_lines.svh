// esk_test_stable_lines: an interrupt line stays asserted while its file has a deliverable
// identity (register specification, section "Interrupt outputs": the line of a file is
// eidelivery == 1 and topei != 0), through every claim, eie write, eip write and eithreshold
// change that leaves one.
//
// For the machine, supervisor and first guest file of hart 0 and of the last hart: four
// identities spread over the file's rows are made pending and enabled; then, back to back with
// no think time, a claim, an eie clear of the new top, an eip clear and an eip set, two
// eithreshold changes that keep a deliverable identity, an eie set and a claim. From the first
// operation to the response of the last, the file's line at the hart port (meip, seip or
// geip) is sampled at every hart clock edge and must be 1 at each; the reference model confirms
// after every operation that a deliverable identity remains. Everything goes through the
// scoreboard as well (responses, and the lines outside the watched windows). Then the file is
// claimed empty and the line must fall (scoreboard).
class esk_test_stable_lines extends esk_test_base;

  bit          watch_on;
  int unsigned watch_hart;
  int unsigned watch_file;
  int unsigned drops;
  int unsigned samples;

  function new(esk_env env_in);
    super.new(env_in, "stable_lines");
    claim(ChkAxiB);
    claim(ChkCsr);
    claim(ChkLine);
    watchdog_cycles = 1000000;
  endfunction

  function bit port_line(int unsigned h, int unsigned f);
    if (f == esk_pkg::FileM) return env.lines_vifs[h].meip;
    if (f == esk_pkg::FileS) return env.lines_vifs[h].seip;
    return env.lines_vifs[h].geip[f-esk_pkg::FileS-1];
  endfunction

  // Samples the watched line at every edge of its hart's clock while watch_on.
  task watcher();
    forever begin
      @(posedge env.lines_vifs[watch_hart].clk_i);
      if (watch_on) begin
        samples++;
        if (port_line(watch_hart, watch_file) !== 1'b1) begin
          drops++;
          env.sb.mismatch($sformatf(
                          {
                            "stable lines: hart %0d file %0d line is %0b while ",
                            "a deliverable identity remains"
                          },
                          watch_hart,
                          watch_file,
                          port_line(
                              watch_hart, watch_file
                          )
                          ));
        end else begin
          env.sb.checks[ChkLine]++;
        end
      end
    end
  endtask

  task expect_deliverable(int unsigned h, int unsigned f, string after);
    if (!env.sb.model.file_of(h, f).line()) begin
      env.sb.mismatch($sformatf(
                      "stable lines: the model has no deliverable identity after %s", after));
    end
  endtask

  task one_file(int unsigned h, int unsigned f);
    int unsigned       ids  [4];
    int unsigned       rows;
    int unsigned       got;
    esk_pkg::csr_rsp_t rsp;
    rows = (cfg.NumIds + 1) / 64;
    // Four identities, ascending, in different rows where the file has them.
    for (int unsigned k = 0; k < 4; k++) begin
      if (rows >= 4) ids[k] = (k * rows / 4) * 64 + 1 + rnd(62);
      else ids[k] = 1 + k * (cfg.NumIds / 4) + rnd(cfg.NumIds / 4 - 1);
    end
    env.ireg_write(h, f, 12'h070, 64'd1);
    env.ireg_write(h, f, 12'h072, 64'd0);
    enable_all_ids(h, f);
    if (f > esk_pkg::FileS) begin
      env.csr_access(h, esk_pkg::CsrOpSet, esk_pkg::CsrRegHgeie, esk_pkg::PrivM, 0, '0,
                     64'd1 << (f - esk_pkg::FileS), rsp);
    end
    foreach (ids[k]) env.imsic_msi(h, f, 32'(ids[k]));
    env.check_lines();
    env.wait_quiet(16);
    watch_hart = h;
    watch_file = f;
    env.wait_fabric(2);
    watch_on = 1'b1;
    // claim of ids[0]: ids[1..3] remain
    env.topei(h, f, 1'b1, got);
    expect_deliverable(h, f, "a claim");
    // eie clear of the new top ids[1]: ids[2..3] remain
    env.eie_set(h, f, ids[1], 1'b0);
    expect_deliverable(h, f, "an eie clear");
    // eip clear of ids[2] and eip set of ids[0]: ids[0] and ids[3] remain
    env.ireg_write(h, f, ireg_sel(ids[2], 1'b0), 64'd1 << ireg_bit(ids[2]), esk_pkg::CsrOpClear);
    expect_deliverable(h, f, "an eip clear");
    env.ireg_write(h, f, ireg_sel(ids[0], 1'b0), 64'd1 << ireg_bit(ids[0]), esk_pkg::CsrOpSet);
    expect_deliverable(h, f, "an eip set");
    // eithreshold above ids[3], then just above ids[0]: ids[0] stays deliverable
    env.ireg_write(h, f, 12'h072, 64'(ids[3] + 1));
    expect_deliverable(h, f, "a threshold change");
    env.ireg_write(h, f, 12'h072, 64'(ids[0] + 1));
    expect_deliverable(h, f, "a threshold change");
    env.ireg_write(h, f, 12'h072, 64'd0);
    expect_deliverable(h, f, "a threshold change");
    // eie set of ids[1] again, then a claim of ids[0]: ids[1] and ids[3] remain
    env.eie_set(h, f, ids[1], 1'b1);
    expect_deliverable(h, f, "an eie set");
    env.topei(h, f, 1'b1, got);
    expect_deliverable(h, f, "a claim");
    watch_on = 1'b0;
    // The file claimed empty: the line falls (scoreboard).
    env.claim_all(h, f, cfg.NumIds + 1);
    env.check_lines();
  endtask

  virtual task body();
    int unsigned harts[2];
    int unsigned files[3];
    harts[0]   = 0;
    harts[1]   = cfg.NumHarts - 1;
    files[0]   = esk_pkg::FileM;
    files[1]   = esk_pkg::FileS;
    files[2]   = esk_pkg::FileS + 1;
    drops      = 0;
    samples    = 0;
    watch_on   = 1'b0;
    watch_hart = 0;
    watch_file = 0;
    foreach (env.csr[h]) begin
      env.csr[h].drv.think_max     = 0;
      env.csr[h].drv.rsp_ready_pct = 100;
    end
    fork
      watcher();
    join_none
    foreach (harts[i]) foreach (files[j]) one_file(harts[i], files[j]);
    $display("TEST stable_lines: %0d line samples while a deliverable identity remained, %0d low",
             samples, drops);
  endtask

endclass
