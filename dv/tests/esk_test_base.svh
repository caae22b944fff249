// esk_test_base: the base of every top-level test.
//
// Function: holds the environment, the test's name, the kinds of checks it claims (the verdict
// fails if one of them never happened) and its watchdog limit in fabric cycles. run() waits for
// the resets, runs body() and asks the environment for the verdict. Tests extend it and
// override body(); they build stimulus only, and every expected value comes from the
// scoreboard's reference model.
// Helpers: common setups used by several tests (the files' delivery and enables, an APLIC
// source in MSI mode aimed at a file) and random choices.
// Shards: a sweep test runs its points k with k % shards == shard (+shards=<n>, +shard=<i>;
// default one shard, every point), so that one dense sweep can be split over several runs that
// the test runner runs in parallel (dv/tests.list gives each shard its own entry).
class esk_test_base;

  esk_env            env;
  esk_pkg::esk_cfg_t cfg;
  string             name;
  bit                claims          [NumChk];
  int unsigned       watchdog_cycles;
  int unsigned       shard;
  int unsigned       shards;

  function new(esk_env env_in, string name_in);
    env  = env_in;
    cfg  = env_in.cfg;
    name = name_in;
    foreach (claims[k]) claims[k] = 1'b0;
    watchdog_cycles = 400000;
    if (!$value$plusargs("shards=%d", shards) || shards == 0) shards = 1;
    if (!$value$plusargs("shard=%d", shard)) shard = 0;
    if (shard >= shards) $fatal(1, "FAIL: +shard=%0d with +shards=%0d", shard, shards);
  endfunction

  // Point k of a sweep belongs to this run's shard.
  function bit in_shard(int unsigned k);
    return (k % shards) == shard;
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

  // The driver's machine_domains mask (sw/esk_aia_drv.h): bit d for a machine-level domain.
  function int unsigned machine_domains();
    machine_domains = 0;
    for (int unsigned d = 0; d < cfg.NumDomains; d++) begin
      if (cfg.DomainIsMachine[d]) machine_domains |= 32'd1 << d;
    end
  endfunction

  // The first hart of domain d's hart set.
  function int unsigned first_hart(int unsigned d);
    for (int unsigned h = 0; h < cfg.NumHarts; h++) begin
      if (cfg.DomainHarts[d][h]) return h;
    end
    return 0;
  endfunction

  // The file bank's bank of identity id of file f of hart h, as the file bank's unit page
  // specifies it: the row key {h, f, id >> 6} (the file field as wide as the files of a hart need,
  // the row field as wide as the rows of a file need, none for one row), and the bank the XOR of
  // the key's lowest bank bits with the next ones. Used to aim load traffic at one bank.
  function int unsigned bank_of(int unsigned h, int unsigned f, int unsigned id);
    int unsigned file_bits;
    int unsigned row_bits;
    int unsigned bank_bits;
    int unsigned key;
    int unsigned key_bits;
    int unsigned bank;
    file_bits = $clog2(files_per_hart());
    row_bits  = ((cfg.NumIds + 1) / 64 <= 1) ? 0 : $clog2((cfg.NumIds + 1) / 64);
    bank_bits = $clog2(cfg.NumBanks);
    key       = (((h << file_bits) | f) << row_bits) | (id / 64);
    key_bits  = ((cfg.NumHarts <= 1) ? 0 : $clog2(cfg.NumHarts)) + file_bits + row_bits;
    // The bank is the XOR of every bank-wide field of the row key (architecture specification,
    // section "File bank and the throughput argument").
    bank      = 0;
    for (int unsigned lsb = 0; lsb < key_bits; lsb += bank_bits) begin
      bank = bank ^ ((key >> lsb) & (cfg.NumBanks - 1));
    end
    return bank;
  endfunction

  // The eip (or eie) select and bit of identity id at the harts' XLEN (register specification,
  // section "Indirect registers").
  function logic [11:0] ireg_sel(int unsigned id, bit is_eie);
    int unsigned k;
    k = (cfg.HartXlen == 64) ? 2 * (id / 64) : id / 32;
    return (is_eie ? 12'h0C0 : 12'h080) + 12'(k);
  endfunction

  function int unsigned ireg_bit(int unsigned id);
    return (cfg.HartXlen == 64) ? id % 64 : id % 32;
  endfunction

  // Reads eip bit id of a file with the scoreboard holding the hart's CSR port (the access is
  // neither applied to the model nor compared); the caller judges the value.
  task eip_bit_unchecked(int unsigned h, int unsigned f, int unsigned id, output bit pending);
    esk_pkg::csr_rsp_t rsp;
    bit                held;
    held               = env.sb.hold_csr[h];
    env.sb.hold_csr[h] = 1'b1;
    env.csr_access(h, esk_pkg::CsrOpRead, esk_pkg::CsrRegIreg, esk_env::file_priv(f),
                   esk_env::file_vgein(f), ireg_sel(id, 1'b0), '0, rsp);
    env.sb.hold_csr[h] = held;
    pending            = rsp.rdata[ireg_bit(id)];
  endtask

  // Sets eip bit id of a file of the model to value (no access to the block): used only where
  // the specification allows either outcome and the block's outcome was read at the port.
  function void model_put_eip(int unsigned h, int unsigned f, int unsigned id, bit value);
    esk_pkg::csr_req_t req;
    esk_pkg::csr_rsp_t rsp;
    req.op    = value ? esk_pkg::CsrOpSet : esk_pkg::CsrOpClear;
    req.csr   = esk_pkg::CsrRegIreg;
    req.priv  = esk_env::file_priv(f);
    req.vgein = 6'(esk_env::file_vgein(f));
    req.isel  = ireg_sel(id, 1'b0);
    req.wdata = 64'd1 << ireg_bit(id);
    rsp       = env.sb.model.csr_access(h, req);
  endfunction

  // A register of the control and status page (register specification, section "Control and
  // status page": AplicBase + 0x2_0000, 32-bit registers under the APLIC slave's bus rules),
  // read or written with the scoreboard holding that access: the caller judges the value. The
  // response must be OKAY; anything else is a mismatch.

  task csp_read(int unsigned off, output logic [31:0] value);
    esk_axi_item        it;
    esk_pkg::axi_addr_t a;
    bit                 held;
    a = cfg.AplicBase + CspPage + 64'(off);
    held = env.sb.hold_reads[PortAplic];
    env.sb.hold_reads[PortAplic] = 1'b1;
    it = esk_axi_item::new_read(env.rand_id(), a, 8'd0, 3'd2, esk_pkg::AxiBurstIncr);
    env.axi(PortAplic, it);
    env.sb.hold_reads[PortAplic] = held;
    value                        = a[2] ? it.rdata[0][63:32] : it.rdata[0][31:0];
    if (it.rresp[0] != esk_pkg::AxiRespOkay) begin
      env.sb.mismatch(
          $sformatf(
          "control and status page read of offset 0x%03h: resp %0d, expected OKAY", off, it.rresp[0]
          ));
      value = '0;
    end
  endtask

  task csp_write(int unsigned off, logic [31:0] value);
    esk_axi_item        it;
    esk_pkg::axi_addr_t a;
    bit                 held;
    a = cfg.AplicBase + CspPage + 64'(off);
    held = env.sb.hold_aplic;
    env.sb.hold_aplic = 1'b1;
    it = esk_axi_item::new_write1(env.rand_id(), a, 3'd2, a[2] ? {value, 32'd0} : {32'd0, value},
                                  a[2] ? 8'hF0 : 8'h0F);
    env.axi(PortAplic, it);
    env.sb.hold_aplic = held;
    if (it.bresp != esk_pkg::AxiRespOkay) begin
      env.sb.mismatch(
          $sformatf(
          "control and status page write of offset 0x%03h: resp %0d, expected OKAY", off, it.bresp
          ));
    end
  endtask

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
