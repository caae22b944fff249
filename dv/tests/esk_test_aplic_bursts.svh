// esk_test_aplic_bursts: the APLIC slave's INCR bursts that no other test makes (register
// specification, section "Bus rules of the APLIC slave"): 32-bit (narrow) multi-beat bursts,
// which step by 4 bytes, and bursts that run past the 4 KiB page of their start address, whose
// beats past the page answer SLVERR and have no effect (and so do the later beats).
//
// Stimulus: every source active (Detached) in a domain chosen at random, every domain's IE left
// 0 (nothing is sent, all state stays readable); then, for every domain:
//   * narrow bursts: setie and setip word ranges written with 32-bit INCR bursts of 2 to 8
//     beats from random word offsets (each beat's strobes on the lanes of its address), the
//     same ranges read back with 32-bit read bursts, and target[] written and read the same way;
//   * page crossings: for every page boundary of the region (0x1000, 0x2000, 0x3000, 0x4000), a
//     64-bit write burst that starts one or two beats below the boundary and has one to three
//     beats past it, and a read burst of the same shape. The write data are chosen so that a
//     beat taking effect anywhere in the first words of its start page would change state that
//     is read back: domaincfg IE and DM, sourcecfg modes, setipnum_le with the number of an
//     active source, genmsi and target[1];
//   * the domain's registers (domaincfg, sourcecfg, setip, setie, genmsi, target) read back with
//     64-bit bursts that stay in their pages.
// Checks: every B and R response and every read-back against the model (the scoreboard). The
// beats below a boundary land on reserved words, so the crossing bursts change nothing.
class esk_test_aplic_bursts extends esk_test_base;

  localparam int unsigned PageBytes = 32'h1000;

  function new(esk_env env_in);
    super.new(env_in, "aplic_bursts");
    claim(ChkAxiB);
    claim(ChkAxiR);
    watchdog_cycles = 3000000;
  endfunction

  // A 32-bit INCR write burst of beats beats from domain d's offset off (4-byte aligned).
  task narrow_write(int unsigned d, int unsigned off, int unsigned beats);
    esk_axi_item        it;
    logic        [31:0] v;
    it = esk_axi_item::new_write(env.rand_id(), env.aplic_addr(d, off), 8'(beats - 1), 3'd2,
                                 esk_pkg::AxiBurstIncr);
    for (int unsigned n = 0; n < beats; n++) begin
      v = $urandom();
      if (((off >> 2) + n) % 2 == 0) begin
        it.data.push_back({32'd0, v});
        it.strb.push_back(8'h0F);
      end else begin
        it.data.push_back({v, 32'd0});
        it.strb.push_back(8'hF0);
      end
    end
    env.axi(PortAplic, it);
  endtask

  task narrow_read(int unsigned d, int unsigned off, int unsigned beats);
    esk_axi_item it;
    it = esk_axi_item::new_read(env.rand_id(), env.aplic_addr(d, off), 8'(beats - 1), 3'd2,
                                esk_pkg::AxiBurstIncr);
    env.axi(PortAplic, it);
  endtask

  // Four narrow bursts of 2 to 8 beats inside the words first..last (byte offsets, at least
  // two words) of one register range, each written and then read.
  task narrow_range(int unsigned d, int unsigned first, int unsigned last);
    int unsigned nwords;
    int unsigned beats;
    int unsigned off;
    nwords = (last - first) / 4 + 1;
    for (int unsigned n = 0; n < 4; n++) begin
      beats = 2 + rnd(((nwords < 8) ? nwords : 8) - 2);
      off   = first + 4 * rnd(nwords - beats);
      narrow_write(d, off, beats);
      narrow_read(d, off, beats);
    end
  endtask

  // Both 32-bit halves of every beat carry word.
  task cross_write(int unsigned d, int unsigned off, int unsigned beats, logic [31:0] word);
    esk_axi_item it;
    it = esk_axi_item::new_write(env.rand_id(), env.aplic_addr(d, off), 8'(beats - 1), 3'd3,
                                 esk_pkg::AxiBurstIncr);
    for (int unsigned n = 0; n < beats; n++) begin
      it.data.push_back({word, word});
      it.strb.push_back(8'hFF);
    end
    env.axi(PortAplic, it);
  endtask

  task cross_read(int unsigned d, int unsigned off, int unsigned beats);
    esk_axi_item it;
    it = esk_axi_item::new_read(env.rand_id(), env.aplic_addr(d, off), 8'(beats - 1), 3'd3,
                                esk_pkg::AxiBurstIncr);
    env.axi(PortAplic, it);
  endtask

  task read_back(int unsigned d);
    int unsigned words;
    words = (cfg.NumSources + 32) / 32;
    read_region(d, OffDomaincfg, OffSourcecfg + 4 * (cfg.NumSources - 1));
    read_region(d, OffSetip, OffSetip + 4 * (words - 1));
    read_region(d, OffSetie, OffSetie + 4 * (words - 1));
    read_region(d, OffGenmsi, OffTarget + 4 * (cfg.NumSources - 1));
  endtask

  virtual task body();
    int unsigned        owner    [];
    int unsigned        below;
    int unsigned        past;
    int unsigned        boundary;
    int unsigned        src;
    int unsigned        words;
    logic        [31:0] word;
    owner = new[cfg.NumSources + 1];
    words = (cfg.NumSources + 32) / 32;
    for (int unsigned s = 1; s <= cfg.NumSources; s++) begin
      owner[s] = rnd(cfg.NumDomains - 1);
      if (owner[s] != 0) delegate(s, owner[s]);
      env.aplic_write(owner[s], OffSourcecfg + 4 * (s - 1), 32'(esk_pkg::SmDetached));
    end
    for (int unsigned d = 0; d < cfg.NumDomains; d++) begin
      $display("[%0t ps] aplic_bursts: domain %0d, narrow bursts", $time, d);
      narrow_range(d, OffSetie, OffSetie + 4 * (words - 1));
      narrow_range(d, OffSetip, OffSetip + 4 * (words - 1));
      narrow_range(d, OffTarget, OffTarget + 4 * (cfg.NumSources - 1));
      $display("[%0t ps] aplic_bursts: domain %0d, page crossings", $time, d);
      for (int unsigned p = 1; p <= 4; p++) begin
        boundary = p * PageBytes;
        below    = 1 + rnd(1);
        past     = 1 + rnd(2);
        // An active source of this domain where there is one.
        src      = 1 + rnd(cfg.NumSources - 1);
        for (int unsigned s = 1; s <= cfg.NumSources; s++) begin
          if (owner[s] == d) src = s;
        end
        // The first words of the start page p - 1.
        case (p)
          1:       word = 32'h0000_0104;  // domaincfg IE and DM; sourcecfg SM Edge1
          3:       word = 32'(src);  // setipnum_le (setipnum_be reads it byte-swapped: no source)
          default: word = $urandom();  // page 3: genmsi and target[1]
        endcase
        cross_write(d, boundary - 8 * below, below + past, word);
        cross_read(d, boundary - 8 * below, below + past);
      end
      read_back(d);
    end
  endtask

endclass
