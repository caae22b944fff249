// esk_test_base: the base of every top-level test.
//
// Function: holds the environment, the test's name, the kinds of checks it claims (the verdict
// fails if one of them never happened) and its watchdog limit in fabric cycles. run() waits for
// the resets, runs body() and asks the environment for the verdict. Tests extend it and
// override body(); they build stimulus only, and every expected value comes from the
// scoreboard's reference model.
// Helpers: common setups used by several tests (the files' delivery and enables, an APLIC
// source in MSI mode aimed at a file) and random choices.
class esk_test_base;

  esk_env            env;
  esk_pkg::esk_cfg_t cfg;
  string             name;
  bit                claims          [NumChk];
  int unsigned       watchdog_cycles;

  function new(esk_env env_in, string name_in);
    env  = env_in;
    cfg  = env_in.cfg;
    name = name_in;
    foreach (claims[k]) claims[k] = 1'b0;
    watchdog_cycles = 400000;
  endfunction

  function void claim(esk_chk_e k);
    claims[k] = 1'b1;
  endfunction

  virtual task body();
  endtask

  task run();
    $display("TEST %s: %0d harts, %0d guests, %0d identities, %0d sources, %0d domains", name,
             cfg.NumHarts, cfg.NumGuests, cfg.NumIds, cfg.NumSources, cfg.NumDomains);
    env.wait_reset_done();
    body();
    env.finish(claims);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------------------------
  function int unsigned files_per_hart();
    return esk_pkg::files_per_hart(cfg);
  endfunction

  // A random value in 0..max.
  function int unsigned rnd(int unsigned max);
    return $urandom_range(max);
  endfunction

  function int unsigned rand_id();
    return 1 + rnd(cfg.NumIds - 1);
  endfunction

  // Opens a file for delivery: eidelivery 1 and the enable of identity id.
  task open_file(int unsigned hart, int unsigned file, int unsigned id);
    env.ireg_write(hart, file, esk_pkg::IselEidelivery, 64'd1);
    env.eie_set(hart, file, id);
  endtask

  // Enables every identity of a file (every eie register at its XLEN width).
  task enable_all_ids(int unsigned hart, int unsigned file);
    int unsigned regs;
    int unsigned step;
    step = (cfg.HartXlen == 64) ? 2 : 1;
    regs = (cfg.NumIds + 1) / 32;
    for (int unsigned k = 0; k < regs; k += step) begin
      env.ireg_write(hart, file, esk_pkg::IselEie0 + 12'(k), '1);
    end
  endtask

  // Target register value in MSI mode.
  // Only the field widths of the arguments are used.
  /* verilator lint_off UNUSEDSIGNAL */
  static function logic [31:0] msi_target(int unsigned hart_index, int unsigned guest,
                                          int unsigned eiid);
    /* verilator lint_on UNUSEDSIGNAL */
    return {14'(hart_index), 6'(guest), 1'b0, 11'(eiid)};
  endfunction

  // Source src of domain d in mode sm, aimed at hart_index / guest / eiid, enabled.
  task setup_source(int unsigned d, int unsigned src, esk_pkg::esk_sm_e sm, int unsigned hart_index,
                    int unsigned guest, int unsigned eiid);
    env.aplic_write(d, OffSourcecfg + 4 * (src - 1), 32'(sm));
    env.aplic_write(d, OffTarget + 4 * (src - 1), msi_target(hart_index, guest, eiid));
    env.aplic_write(d, OffSetienum, 32'(src));
  endtask

  // domaincfg with IE and DM.
  task domaincfg(int unsigned d, bit ie, bit dm);
    env.aplic_write(d, OffDomaincfg, {23'd0, ie, 5'd0, dm, 2'd0});
  endtask

  // Delegates src from the root to child domain d (the root's children in increasing index).
  task delegate(int unsigned src, int unsigned d);
    env.aplic_write(0, OffSourcecfg + 4 * (src - 1), 32'h400 | 32'(child_index(d)));
  endtask

  // Child index of domain d among its parent's children.
  function int unsigned child_index(int unsigned d);
    int unsigned k;
    k = 0;
    for (int unsigned c = 1; c < d; c++) begin
      if (cfg.DomainParent[c] == cfg.DomainParent[d]) k++;
    end
    return k;
  endfunction

  // The first hart of domain d's hart set.
  function int unsigned first_hart(int unsigned d);
    for (int unsigned h = 0; h < cfg.NumHarts; h++) begin
      if (cfg.DomainHarts[d][h]) return h;
    end
    return 0;
  endfunction

  // Reads every 32-bit register of domain d's region from offset first to last (inclusive) with
  // 64-bit INCR bursts of up to 16 beats; the scoreboard compares each beat with the model.
  task read_region(int unsigned d, int unsigned first, int unsigned last);
    esk_axi_item it;
    int unsigned off;
    int unsigned beats;
    off = first & ~7;
    while (off <= last) begin
      beats = ((last - off) / 8) + 1;
      if (beats > 16) beats = 16;
      if ((off % 32'h1000) + 8 * beats > 32'h1000) beats = (32'h1000 - (off % 32'h1000)) / 8;
      it = esk_axi_item::new_read(env.rand_id(), env.aplic_addr(d, off), 8'(beats - 1), 3'd3,
                                  esk_pkg::AxiBurstIncr);
      env.axi(PortAplic, it);
      off += 8 * beats;
    end
  endtask

endclass
