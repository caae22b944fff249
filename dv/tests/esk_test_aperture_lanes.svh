// esk_test_aperture_lanes: the byte lanes and strobes of IMSIC aperture writes (register
// specification, section "Page registers": in the word at offset 0, lanes 0..3 are seteipnum_le
// and lanes 4..7 seteipnum_be; a register applies only when all four of its strobes are set,
// little-endian first when all eight are).
//
// For every one of the 256 strobe patterns, a 64-bit beat at offset 0 of a file's page carries a
// little-endian identity in lanes 0..3 and a different, byte-swapped identity in lanes 4..7
// (sometimes an identity 0 or above NumIds in either half); also 32-bit beats at offset 4 with
// the big-endian value and random strobes, and 64-bit beats to the word at offset 8 (reserved).
// After each write every eip register of the file is read (compared with the model by the
// scoreboard) and the file is cleared again by eip writes. Files: every file of hart 0 and of
// the last hart, in turn.
class esk_test_aperture_lanes extends esk_test_base;

  function new(esk_env env_in);
    super.new(env_in, "aperture_lanes");
    claim(ChkAxiB);
    claim(ChkCsr);
    claim(ChkLine);
    watchdog_cycles = 3000000;
  endfunction

  function logic [31:0] pick_value();
    int unsigned r;
    r = rnd(9);
    if (r == 0) return 32'd0;
    if (r == 1) return 32'(cfg.NumIds + 1 + rnd(3));
    if (r == 2) return {8'($urandom_range(255, 1)), 24'(rand_id())};  // high bits set: out of range
    return 32'(rand_id());
  endfunction

  // Reads every eip register of the file (compared by the scoreboard), then clears them.
  task read_and_clear(int unsigned h, int unsigned f);
    logic        [63:0] v;
    int unsigned        step;
    step = (cfg.HartXlen == 64) ? 2 : 1;
    for (int unsigned k = 0; k < (cfg.NumIds + 1) / 32; k += step) begin
      env.ireg_read(h, f, 12'h080 + 12'(k), v);
      if (v != '0) env.ireg_write(h, f, 12'h080 + 12'(k), '0);
    end
  endtask

  virtual task body();
    int unsigned        harts[2];
    logic        [ 1:0] resp;
    logic        [31:0] le;
    logic        [31:0] be;
    int unsigned        h;
    int unsigned        f;
    int unsigned        n;
    harts[0] = 0;
    harts[1] = cfg.NumHarts - 1;
    n        = 0;
    for (int unsigned p = 0; p < 256; p++) begin
      h  = harts[p%2];
      f  = (p / 2) % files_per_hart();
      le = pick_value();
      be = pick_value();
      env.imsic_write(env.file_addr(h, f), {esk_model_pkg::bswap32(be), le}, 8'(p), resp);
      n++;
      if (p % 4 == 0) begin
        // The big-endian register alone, as a 32-bit beat at offset 4.
        env.imsic_write(env.file_addr(h, f) + 4, {esk_model_pkg::bswap32(pick_value()), 32'd0},
                        8'(rnd(255)), resp);
        // The reserved word at offset 8: nothing changes.
        env.imsic_write(env.file_addr(h, f) + 8, {$urandom(), 32'(rand_id())}, 8'hFF, resp);
        n += 2;
      end
      read_and_clear(h, f);
    end
    $display("TEST aperture_lanes: %0d aperture writes", n);
  endtask

endclass
