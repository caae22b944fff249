// esk_test_aplic_access: APLIC register access shapes and domain ownership (register
// specification, sections "Bus rules of the APLIC slave" and "Interpretations", item 1).
//
// Sources are spread over the domains (delegated from the root) and made active (Detached or
// Edge1); every domain's IE stays 0, so nothing is sent and all state stays readable. Then, from
// every domain (owning or not), in random order:
//   * the word registers setip[k], in_clrip[k], setie[k] and clrie[k] for every k, written with
//     32-bit beats, with 64-bit beats covering two registers, and with multi-beat INCR bursts
//     (2 to 8 beats, some with beats whose strobes are partial or zero);
//   * setipnum, clripnum, setienum and clrienum of random sources (owned by another domain as
//     often as not);
//   * target[i] of random sources, single and in bursts;
// and after each group the register ranges of that domain and of a random one are read back in
// bursts (read_region). Last, six setienum writes queued while the manager holds BREADY low
// (the slave waits with a B), then every domain read back. The scoreboard compares every
// response and read with the model.
// Size: 3 rounds of NumDomains groups at bring-up; at tensor-array, where 512 sources make each
// read-back 16 times longer, 1 round; the first round visits every domain once in turn (the
// later ones pick domains at random); +rounds=<n> sets the number of rounds.
class esk_test_aplic_access extends esk_test_base;

  int unsigned rounds;

  function new(esk_env env_in);
    super.new(env_in, "aplic_access");
    claim(ChkAxiB);
    claim(ChkAxiR);
    watchdog_cycles = 4000000;
    rounds          = (cfg.NumSources > 64) ? 1 : 3;
    void'($value$plusargs("rounds=%d", rounds));
    if (rounds == 0) rounds = 1;
  endfunction

  // A write burst of beats 64-bit beats from domain d's offset off; data random, strobes all
  // set except now and then a partial or empty beat.
  task burst_write(int unsigned d, int unsigned off, int unsigned beats);
    esk_axi_item it;
    it = esk_axi_item::new_write(env.rand_id(), env.aplic_addr(d, off & ~7), 8'(beats - 1), 3'd3,
                                 esk_pkg::AxiBurstIncr);
    for (int unsigned n = 0; n < beats; n++) begin
      it.data.push_back({$urandom(), $urandom()});
      case (rnd(
          7
      ))
        0:       it.strb.push_back(8'h00);
        1:       it.strb.push_back(8'(rnd(255)));
        default: it.strb.push_back(8'hFF);
      endcase
    end
    env.axi(PortAplic, it);
  endtask

  // One 64-bit beat at an 8-byte-aligned offset: two registers.
  task pair_write(int unsigned d, int unsigned off);
    esk_axi_item it;
    it = esk_axi_item::new_write1(env.rand_id(), env.aplic_addr(d, off & ~7), 3'd3,
                                  {$urandom(), $urandom()}, 8'hFF);
    env.axi(PortAplic, it);
  endtask

  task word_group(int unsigned d, int unsigned base);
    int unsigned words;
    int unsigned w;
    words = (cfg.NumSources + 32) / 32;
    for (int unsigned k = 0; k < words; k++) begin
      case (rnd(
          2
      ))
        0: env.aplic_write(d, base + 4 * k, $urandom());
        1: pair_write(d, base + 4 * k);
        default: begin
          w = 2 + rnd(6);
          burst_write(d, base + 4 * k, w);
        end
      endcase
    end
  endtask

  task read_back(int unsigned d);
    int unsigned words;
    words = (cfg.NumSources + 32) / 32;
    read_region(d, OffSetip, OffSetip + 4 * (words - 1));
    read_region(d, OffInClrip, OffInClrip + 4 * (words - 1));
    read_region(d, OffSetie, OffSetie + 4 * (words - 1));
    read_region(d, OffSourcecfg, OffSourcecfg + 4 * (cfg.NumSources - 1));
    read_region(d, OffTarget, OffTarget + 4 * (cfg.NumSources - 1));
  endtask

  virtual task body();
    int unsigned owner;
    int unsigned d;
    int unsigned s;
    // Sources over the domains, active in their owner.
    for (int unsigned src = 1; src <= cfg.NumSources; src++) begin
      owner = rnd(cfg.NumDomains - 1);
      if (owner != 0) delegate(src, owner);
      env.aplic_write(owner, OffSourcecfg + 4 * (src - 1), 32'((rnd(1
                      ) == 0) ? esk_pkg::SmDetached : esk_pkg::SmEdge1));
    end
    for (int unsigned round = 0; round < rounds; round++) begin
      for (int unsigned k = 0; k < cfg.NumDomains; k++) begin
        d = (round == 0) ? k : rnd(cfg.NumDomains - 1);
        $display("[%0t ps] aplic_access round %0d: domain %0d", $time, round, d);
        word_group(d, OffSetie);
        word_group(d, OffSetip);
        word_group(d, OffClrie);
        word_group(d, OffInClrip);
        for (int unsigned n = 0; n < 16; n++) begin
          s = 1 + rnd(cfg.NumSources - 1);
          case (rnd(
              3
          ))
            0:       env.aplic_write(d, OffSetipnum, 32'(s));
            1:       env.aplic_write(d, OffClripnum, 32'(s));
            2:       env.aplic_write(d, OffSetienum, 32'(s));
            default: env.aplic_write(d, OffClrienum, 32'(s));
          endcase
        end
        for (int unsigned n = 0; n < 8; n++) begin
          s = 1 + rnd(cfg.NumSources - 1);
          if (rnd(1) == 0) env.aplic_write(d, OffTarget + 4 * (s - 1), $urandom());
          else burst_write(d, OffTarget + 4 * (s - 1), 1 + rnd(4));
        end
        read_back(d);
        read_back(rnd(cfg.NumDomains - 1));
      end
    end
    held_b();
  endtask

  // Six setienum writes queued back to back while the manager holds BREADY low, so that the
  // register slice's B stage fills and the slave waits with its own B; then BREADY again and
  // every domain's enables read back.
  task held_b();
    esk_axi_item        its[6];
    esk_pkg::axi_addr_t a;
    int unsigned        s;
    env.aplic.drv.bready_pct = 0;
    foreach (its[n]) begin
      a = env.aplic_addr(rnd(cfg.NumDomains - 1), OffSetienum);
      s = 1 + rnd(cfg.NumSources - 1);
      its[n] = esk_axi_item::new_write1(
          env.rand_id(), a, 3'd2, a[2] ? {32'(s), 32'd0} : {32'd0, 32'(s)}, a[2] ? 8'hF0 : 8'h0F);
      env.axi_send(PortAplic, its[n]);
    end
    env.wait_fabric(200);
    env.aplic.drv.bready_pct = 75;
    foreach (its[n]) while (!its[n].done) env.wait_fabric(1);
    for (int unsigned d = 0; d < cfg.NumDomains; d++) read_back(d);
  endtask

endclass
