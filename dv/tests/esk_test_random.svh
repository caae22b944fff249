// esk_test_random: constrained-random test with backpressure and errors, on fixed seeds, on
// both configurations.
//
// Each round:
//   1. Configuration (nothing else running): every domain disabled (IE 0), then the root's
//      msiaddrcfg aimed at the block's own files, or (odd rounds) the machine-level base moved
//      outside the aperture so that the root domain's MSIs leave through the MSI manager port,
//      and every fourth round the supervisor-level base too; rounds 1, 5, 9, ... random
//      msiaddrcfg fields with both bases outside the aperture; every domain's DM first, with
//      IE 0 (DM 1, sometimes a child with DM 0); up to 16 random sources, each owned by a
//      random domain (delegated from the root), in a random mode, aimed at a random file of a
//      random hart of its domain (one in ten unreachable: a hart outside the domain, an EIID
//      out of range, or a guest page of the hart that is no file), most enabled; then every
//      domain IE 1; every file's eidelivery, eithreshold, enables and every hart's hgeie
//      random. One hart is chosen as the CSR hart; the round's first three sources aim at its
//      files (each owned by a domain in MSI mode that holds it, enabled, reachable), and any
//      other source may. Another hart is the race
//      hart, one of its guest files the race file and one identity the race identity: only that
//      identity is enabled there (eithreshold 0), and no APLIC source and no random MSI targets
//      that file.
//   2. Traffic, all at once with random valid gaps and backpressure on every port:
//      * the aperture: random MSIs (little- and big-endian, both registers, partial strobes,
//        identities 0 and above NumIds) to every hart but the race file, a quarter of them to
//        the CSR hart's files, INCR bursts, WRAP, FIXED and reserved bursts (SLVERR), holes
//        (DECERR), reads of every shape, up to 12 outstanding, W before or after AW;
//      * the APLIC: set/clear pending and enable by number and by word on the round's sources,
//        random register reads and error bursts; while traffic runs the scoreboard leaves out
//        of a read's data only the bits of sources with an event in flight (their setip and
//        in_clrip bits and their target registers, esk_scoreboard::src_in_flight) and compares
//        every other register and bit, genmsi's Busy by its port rule, and every response;
//      * the wires of the round's sources, against the fabric or the always-on clock;
//      * the CSR hart: random accesses of every kind to its files, claims included, and now
//        and then a claim followed back to back by eithreshold and eie writes and a topei read,
//        which land while the claim's rescan runs; the same files take the aperture's MSIs and
//        the APLIC's messages at the same time, overlapping the accesses. A third of the
//        accesses are overlap pairs: one to three MSIs to the file on consecutive cycles
//        (identities of the access's word, now and then two in one beat) and an eip, eie,
//        eithreshold or eidelivery access (read, write, set or clear) or a topei read or claim,
//        launched at a random offset of 0 to 12 fabric cycles either way. At most three
//        aperture writes per file are open at a time; an hgeip or hgeie access waits until no
//        aperture write to a guest file is open, and none starts while it is outstanding;
//      * the race hart: claims and topei reads of the race file racing MSIs that set the race
//        identity, launched at random offsets of 0 to 12 fabric cycles either way, judged by
//        the scoreboard's port-level claim oracle (its lines are held while the oracle is open).
//      A source takes a new register or wire stimulus only after a cool-down longer than the
//      APLIC latency bound, and not while an external MSI of it is outstanding or predicted
//      (its B may re-pend it), so the model and the block see each source's events in one
//      order (scoreboard, windows).
//      The order of the CSR hart's sets and accesses is judged at the ports (the scoreboard's
//      order_track, esk_file_orders): a set whose B (for an APLIC message, the scoreboard's
//      APLIC bound from its event, as the block commits it inside) came before an access's
//      request is before it, a set accepted after the access's response is after it, any other
//      order is legal and the response and the state after it must come from one order; an
//      order an answer leaves open is decided by the next answer that depends on it.
//   3. Quiesce, then exact checks: every pending, enable and input word, sourcecfg and target
//      of the round's sources; genmsi in every domain in MSI mode (Busy polled, each poll judged
//      by the scoreboard's genmsi Busy rule at the ports: 1 while the external genmsi write has
//      not been answered at the MSI manager port, 0 once it and the domain's earlier MSIs have
//      committed); every eip word
//      of the CSR hart's files (which decides every order left open); every file of every
//      hart read through topei and claimed until empty, in parallel over the harts.
// The external target (MSI manager port) answers out of order across IDs, with random ready,
// now and then a long B stall, and during the traffic phase now and then SLVERR or DECERR (the
// source is pending again and held; the model does the same and records the error); before the
// next configuration an unchanged root domaincfg write releases the held sources.
// Size: per configuration a default number of stimulus transactions (DefaultTxnsBringUp,
// DefaultTxnsTensor), or +txns=<n> (about n stimulus transactions, at least two rounds) or
// +rounds=<n>.
// Strict line rule, always on (+strict_lines, which random_lines gives, changes nothing now): the
// scoreboard's stable-line mode (a CSR write does not free the lines; a line at the model's
// level must stay there until the model's level changes), and the CSR hart's lines must stay
// high through every CSR access that leaves a deliverable identity, judged at its port at every
// hart clock edge.
// Relaxed in an open order, in both line modes and only there: a line of the CSR hart whose
// level differs between the orders still open (or whose file has an access with an open order
// outstanding) is not judged until the order closes, then it must reach the model's level within
// the scoreboard's close bound; the rule above judges an access only when the line is high in
// every order before it and right after its response without the open sets (sets only add
// pending bits, so that is the lowest level any order gives); an hgeip read does not compare
// the bits of guest files with open sets or that took a set during the read. Outside these
// windows every check is as strict as without overlap.
// Checks: B, R, CSR, external MSIs and line levels against the model; the CSR hart's accesses
// against every legal order at the ports; the race file's claims against the claim oracle.
class esk_test_random extends esk_test_base;

  // Default stimulus transactions per run (+txns): sized so that a run of random or
  // random_lines stays well within the runner's time limit per run at each configuration.
  localparam int unsigned DefaultTxnsBringUp = 2400;
  localparam int unsigned DefaultTxnsTensor = 900;
  localparam int unsigned RaceOffsetMax = 12;  // fabric cycles between a race set and claim
  // Fabric cycles between the MSI and the CSR access of an overlap pair, either way
  localparam int unsigned OverlapOffsetMax = 12;
  // Aperture writes to one file of the CSR hart between handshake and B, at most: the
  // scoreboard tries every order of the open sets around an access (esk_file_orders)
  localparam int unsigned MaxOpenSets = 3;
  localparam int unsigned MsgSourcesToCsrHart = 3;  // sources a round aims at the CSR hart

  int unsigned rounds;
  int unsigned txns;
  bit line_low[];  // per file of the CSR hart: its port line was low since the last mark
  int unsigned strict_checks;  // CSR accesses judged by the strict line rule
  bit strict_lines;  // judge the CSR hart's lines by the strict rule (always)
  int unsigned ap_writes;  // aperture transactions per round
  int unsigned aplic_ops;  // APLIC transactions per round
  int unsigned wire_ops;  // wire changes per round
  int unsigned csr_ops;  // CSR accesses per round on the CSR hart
  int unsigned csr_hart;
  int unsigned srcs[$];  // the round's sources
  longint unsigned free_at[];  // per source: earliest time of its next stimulus
  longint unsigned cool_ps;
  esk_pkg::axi_addr_t holes[$];
  // Aperture writes to the CSR hart's files that have not answered, and their files
  esk_axi_item mix_items[$];
  int unsigned mix_files[$];
  bit vector_busy;  // an hgeip or hgeie access of the CSR hart is outstanding
  int unsigned overlap_pairs;  // MSI and CSR access pairs launched at random offsets
  int unsigned mix_msis;  // aperture writes sent to the CSR hart's files
  int unsigned rescan_bursts;  // claims followed back to back by threshold and eie writes
  // The race file: hart, file, identity; the race's counts
  int unsigned race_hart;
  int unsigned race_file;
  int unsigned race_id;
  bit race_on;  // the race file exists in this round
  int unsigned race_ops;  // claim/set pairs per round
  int unsigned race_claims;
  int unsigned race_got;  // claims that answered the race identity
  int unsigned race_sets;

  function new(esk_env env_in);
    super.new(env_in, "random");
    claim(ChkAxiB);
    claim(ChkAxiR);
    claim(ChkCsr);
    claim(ChkLine);
    claim(ChkMsiOut);
    ap_writes = (cfg.NumHarts > 4) ? 400 : 200;
    aplic_ops = 120;
    wire_ops  = 120;
    csr_ops   = 150;
    race_ops  = 40;
    // +txns=<n>: about n stimulus transactions in all (rounds of the mix above, at least two, so
    // that a round with external MSIs comes); +rounds=<n> sets the number of rounds directly.
    txns      = (cfg.NumHarts > 4) ? DefaultTxnsTensor : DefaultTxnsBringUp;
    void'($value$plusargs("txns=%d", txns));
    rounds = (txns + txns_per_round() - 1) / txns_per_round();
    if (rounds < 2) rounds = 2;
    void'($value$plusargs("rounds=%d", rounds));
    watchdog_cycles = 6000000;
    free_at         = new[cfg.NumSources + 1];
    line_low        = new[cfg.NumGuests + 2];
    vector_busy     = 1'b0;
    overlap_pairs   = 0;
    mix_msis        = 0;
    rescan_bursts   = 0;
    race_claims     = 0;
    race_got        = 0;
    race_sets       = 0;
    strict_checks   = 0;
    strict_lines    = 1'b1;
    cool_ps         = 400 * env_in.fabric_ps;
    add_holes();
  endfunction

  function int unsigned txns_per_round();
    return ap_writes + aplic_ops + wire_ops + csr_ops + 2 * race_ops;
  endfunction

  function int unsigned pick_hart(int unsigned d);
    int unsigned h;
    for (int unsigned tries = 0; tries < 64; tries++) begin
      h = rnd(cfg.NumHarts - 1);
      if (cfg.DomainHarts[d][h]) return h;
    end
    for (h = 0; h < cfg.NumHarts; h++) begin
      if (cfg.DomainHarts[d][h]) return h;
    end
    return cfg.NumHarts;  // the domain has no hart: unreachable
  endfunction

  // The root's msiaddrcfg with random fields (LHXW, HHXW, HHXS, both LHXS) and both bases
  // above 0x8000_0000, so that every address the fields can form lies outside the aperture
  // (register specification, section "msiaddrcfg registers").
  // LHXW and HHXW are random but wide enough together for the CSR hart's index, so that the
  // round's first sources (aimed at the CSR hart) fit the address formula and leave as external
  // MSIs; the other sources' hart indices may not fit and are refused.
  task random_msiaddr();
    logic        [31:0] m_ppn;
    logic        [31:0] s_ppn;
    int unsigned        lhxw;
    int unsigned        hhxw;
    int unsigned        need;
    m_ppn = 32'h0008_0000 + 32'(rnd(32'hFFFF));
    s_ppn = 32'h0010_0000 + 32'(rnd(32'hFFFF));
    lhxw  = rnd(6);
    hhxw  = rnd(3);
    need  = (csr_hart == 0) ? 0 : $clog2(csr_hart + 1);
    if (lhxw + hhxw < need) hhxw = (need - lhxw > 3) ? 3 : need - lhxw;
    if (lhxw + hhxw < need) lhxw = need - hhxw;
    env.aplic_write(0, OffMmsiaddrcfg, m_ppn);
    env.aplic_write(0, OffSmsiaddrcfg, s_ppn);
    env.aplic_write(0, OffSmsiaddrcfgh, {9'd0, 3'(rnd(7)), 20'd0});
    env.aplic_write(0, OffMmsiaddrcfgh, {
                    3'd0, 5'(rnd(7)), 1'b0, 3'(rnd(7)), 1'b0, 3'(hhxw), 4'(lhxw), 12'd0});
  endtask

  // A hart outside domain d's hart set, or h when there is none.
  function int unsigned pick_other_hart(int unsigned d, int unsigned h);
    for (int unsigned k = 0; k < cfg.NumHarts; k++) begin
      if (!cfg.DomainHarts[d][k]) return k;
    end
    return h;
  endfunction

  // A random file of a hart other than the CSR hart, never the race file.
  function int unsigned pick_file_not_csr(output int unsigned hart);
    int unsigned f;
    do begin
      hart = rnd(cfg.NumHarts - 1);
      f    = rnd(files_per_hart() - 1);
    end while (hart == csr_hart || (race_on && hart == race_hart && f == race_file));
    return f;
  endfunction

  // Source s may take a new stimulus: its cool-down is over (ext_guard extends it while an
  // external MSI of the source is predicted or outstanding).
  function bit src_free(int unsigned s);
    return longint'($time) >= free_at[s];
  endfunction

  // A random one of the round's sources that is free, or 0.
  function int unsigned pick_free_src();
    int unsigned s;
    for (int unsigned tries = 0; tries < 8; tries++) begin
      s = srcs[rnd(srcs.size()-1)];
      if (src_free(s)) return s;
    end
    return 0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // 1. Configuration
  // ---------------------------------------------------------------------------------------------
  task configure(int unsigned r);
    int unsigned             sel;
    int unsigned             n;
    int unsigned             s;
    int unsigned             d;
    int unsigned             h;
    int unsigned             g;
    int unsigned             eiid;
    esk_pkg::esk_sm_e        sm;
    bit                      taken [];
    bit                      dom_dm[];
    string                   what;
    logic             [31:0] dcfg;
    taken    = new[cfg.NumSources + 1];
    dom_dm   = new[cfg.NumDomains];
    csr_hart = rnd(cfg.NumHarts - 1);
    // The scoreboard orders the CSR hart's sets against its CSR accesses by port times.
    env.sb.order_track(int'(csr_hart));
    // The race file: a guest file of another hart (no genmsi reaches a guest file).
    race_on = (cfg.NumHarts > 1) && (cfg.NumGuests > 0);
    if (race_on) begin
      do race_hart = rnd(cfg.NumHarts - 1); while (race_hart == csr_hart);
      race_file = esk_pkg::FileS + 1 + rnd(cfg.NumGuests - 1);
      race_id   = rand_id();
    end
    what = r[0] ? "machine-level MSIs external" : "MSIs internal";
    if (r % 4 == 3) what = {what, ", supervisor-level MSIs external"};
    if (r % 4 == 1) what = "every MSI external, random msiaddrcfg fields";
    $display("[%0t ps] round %0d of %0d: CSR hart %0d, %s", $time, r, rounds, csr_hart, what);
    if (race_on) begin
      $display("[%0t ps] round %0d: race hart %0d file %0d identity %0d", $time, r, race_hart,
               race_file, race_id);
    end
    // Every domain is disabled (IE 0, DM kept) before msiaddrcfg changes. A source of the last
    // round that is still pending and enabled (held by the route check, which every msiaddrcfg
    // write releases) would otherwise be sent between the four msiaddrcfg writes, from whichever
    // mix of old and new fields the block's issue stage meets; a write before the issue stage
    // cancels the message and the source is sent again from the next mix, while the reference
    // model commits at the write, so the two would name different addresses.
    // A source held after a failed external write is released by a domaincfg write of any
    // domain (register specification, "Interpretations", external MSI write errors), so the
    // disables below would release it while other domains are still enabled: the model sends
    // it at once, the block only after its scan, which a later disable cancels. So the external
    // target answers OKAY from here on in the round, an unchanged root domaincfg write releases
    // every such source while all domains are enabled, and their messages go out first.
    env.msi.drv.slverr_pct = 0;
    env.msi.drv.decerr_pct = 0;
    env.aplic_read(0, OffDomaincfg, dcfg);
    env.aplic_write(0, OffDomaincfg, dcfg);
    env.wait_quiet();
    for (int unsigned w = 0; w < 20000 && env.sb.ext_msis_pending() != 0; w++) env.wait_fabric(1);
    env.wait_quiet();
    for (int unsigned dd = 0; dd < cfg.NumDomains; dd++) begin
      env.aplic_read(dd, OffDomaincfg, dcfg);
      domaincfg(dd, 1'b0, dcfg[2]);
    end
    env.msiaddr_own();
    if (r[0]) env.aplic_write(0, OffMmsiaddrcfg, 32'h0008_0000);  // 0x8000_0000
    if (r % 4 == 3) env.aplic_write(0, OffSmsiaddrcfg, 32'h0009_0000);  // 0x9000_0000
    if (r % 4 == 1) random_msiaddr();
    // The delivery mode is set before any target is written, as an operating system does: a
    // target is stored in the format of the DM at the time of its write (register
    // specification, section "target[i]"). IE stays 0 until the sources are configured.
    for (int unsigned dd = 0; dd < cfg.NumDomains; dd++) begin
      dom_dm[dd] = (dd == 0) || (rnd(7) != 0);
      domaincfg(dd, 1'b0, dom_dm[dd]);
      if (!dom_dm[dd]) $display("[%0t ps] round %0d: domain %0d in direct mode", $time, r, dd);
    end
    n = (cfg.NumSources < 16) ? cfg.NumSources : 16;
    srcs.delete();
    while (srcs.size() < n) begin
      s = 1 + rnd(cfg.NumSources - 1);
      if (!taken[s]) begin
        taken[s] = 1'b1;
        srcs.push_back(s);
      end
    end
    foreach (srcs[k]) begin
      s = srcs[k];
      d = rnd(cfg.NumDomains - 1);
      // The first sources of the round message the CSR hart's files: their domain is one in MSI
      // mode that holds the CSR hart (the root always is), they are enabled and reachable.
      if (k < MsgSourcesToCsrHart) begin
        while (!cfg.DomainHarts[d][csr_hart] || !dom_dm[d]) d = rnd(cfg.NumDomains - 1);
      end
      sel = rnd(5);
      case (sel)
        0:       sm = esk_pkg::SmDetached;
        1:       sm = esk_pkg::SmEdge1;
        2:       sm = esk_pkg::SmEdge0;
        3:       sm = esk_pkg::SmLevel1;
        4:       sm = esk_pkg::SmLevel0;
        default: sm = esk_pkg::SmDetached;
      endcase
      if (d == 0) env.aplic_write(0, OffSourcecfg + 4 * (s - 1), 32'(sm));
      else begin
        delegate(s, d);
        env.aplic_write(d, OffSourcecfg + 4 * (s - 1), 32'(sm));
      end
      h = pick_hart(d);
      if (k < MsgSourcesToCsrHart) h = csr_hart;
      g = cfg.DomainIsMachine[d] ? 0 : rnd(cfg.NumGuests);
      // Never the race file (its guest index is race_file - FileS).
      if (race_on && h == race_hart && g == race_file - esk_pkg::FileS) g = 0;
      eiid = rand_id();
      if (k >= MsgSourcesToCsrHart && rnd(9) == 0) begin
        sel = rnd(2);
        case (sel)
          // A hart outside the domain's hart set where there is one.
          0: h = pick_other_hart(d, h);
          1: eiid = (rnd(1) != 0) ? 0 : cfg.NumIds + 1 + rnd(100);
          default: begin
            // A guest index naming a page of the hart's own guest field that is no file (none
            // at bring-up, where the field has no spare page: there an EIID out of range). A
            // guest index beyond the field is the route test's: it must not carry into the hart
            // bits, which could reach another hart's files.
            if ((1 << esk_pkg::guest_sel_w(
                    cfg
                )) - 1 > cfg.NumGuests && !cfg.DomainIsMachine[d]) begin
              g = cfg.NumGuests + 1 + rnd((1 << esk_pkg::guest_sel_w(cfg)) - 2 - cfg.NumGuests);
            end else begin
              eiid = cfg.NumIds + 1 + rnd(100);
            end
          end
        endcase
      end
      env.aplic_write(d, OffTarget + 4 * (s - 1), msi_target(h, g, eiid));
      if (k < MsgSourcesToCsrHart || rnd(9) != 0) env.aplic_write(d, OffSetienum, 32'(s));
      free_at[s] = 0;
    end
    for (int unsigned dd = 0; dd < cfg.NumDomains; dd++) begin
      domaincfg(dd, 1'b1, dom_dm[dd]);
    end
    env.wait_quiet();
    // The guard process makes wait fork wait for these processes only, not for the agents'
    // processes, which are children of the test's process too.
    fork
      begin : guard
        for (int unsigned hh = 0; hh < cfg.NumHarts; hh++) begin
          fork
            automatic int unsigned fh = hh;
            config_hart(fh);
          join_none
        end
        wait fork;
      end
    join
    if (race_on) race_file_setup();
    env.wait_quiet();
  endtask

  // The race file: eidelivery 1, eithreshold 0, only the race identity enabled, so that every
  // topei of the file answers the race identity or 0 (the claim oracle's condition).
  task race_file_setup();
    int unsigned regs;
    int unsigned step;
    step = (cfg.HartXlen == 64) ? 2 : 1;
    regs = (cfg.NumIds + 1) / 32;
    env.ireg_write(race_hart, race_file, esk_pkg::IselEidelivery, 64'd1);
    env.ireg_write(race_hart, race_file, esk_pkg::IselEithreshold, 64'd0);
    for (int unsigned k = 0; k < regs; k += step) begin
      env.ireg_write(race_hart, race_file, esk_pkg::IselEie0 + 12'(k), '0);
    end
    env.eie_set(race_hart, race_file, race_id);
  endtask

  task config_hart(int unsigned h);
    esk_pkg::csr_rsp_t rsp;
    int unsigned       regs;
    int unsigned       step;
    step = (cfg.HartXlen == 64) ? 2 : 1;
    regs = (cfg.NumIds + 1) / 32;
    for (int unsigned f = 0; f < files_per_hart(); f++) begin
      env.ireg_write(h, f, esk_pkg::IselEidelivery, 64'(rnd(9) != 0));
      env.ireg_write(h, f, esk_pkg::IselEithreshold, (rnd(3) == 0) ? 64'(rand_id()) : 0);
      for (int unsigned k = 0; k < regs; k += step) begin
        env.ireg_write(h, f, esk_pkg::IselEie0 + 12'(k), (rnd(3
                       ) != 0) ? '1 : {$urandom(), $urandom()});
      end
    end
    env.csr_access(h, esk_pkg::CsrOpWrite, esk_pkg::CsrRegHgeie, esk_pkg::PrivM, 0, '0, {
                   $urandom(), $urandom()}, rsp);
  endtask

  // ---------------------------------------------------------------------------------------------
  // 2. Traffic
  // ---------------------------------------------------------------------------------------------
  // A random aperture transaction; to_csr_hart: aimed at the CSR hart's file (returned in file).
  function esk_axi_item random_aperture_item(bit to_csr_hart, output int unsigned file);
    esk_axi_item               it;
    int unsigned               hart;
    int unsigned               kind;
    logic               [31:0] id0;
    logic               [31:0] id1;
    logic               [63:0] both;
    logic               [ 1:0] burst;
    logic               [ 7:0] len;
    esk_pkg::axi_addr_t        page;
    esk_pkg::axi_addr_t        hole;
    esk_pkg::axi_addr_t        a;
    if (to_csr_hart) begin
      hart = csr_hart;
      file = rnd(files_per_hart() - 1);
    end else begin
      file = pick_file_not_csr(hart);
    end
    page = env.file_addr(hart, file);
    hole = holes[rnd(holes.size()-1)];
    id0  = 32'(rand_id());
    if (rnd(19) == 0) id0 = (rnd(1) != 0) ? 0 : 32'(cfg.NumIds + 1);
    id1  = 32'(rand_id());
    both = {esk_model_pkg::bswap32(id1), id0};
    kind = rnd(99);
    if (kind < 30) begin  // seteipnum_le
      it = esk_axi_item::new_write1(env.rand_id(), page, 3'd2, {32'($urandom()), id0}, 8'h0F);
    end else if (kind < 45) begin  // seteipnum_be
      it = esk_axi_item::new_write1(env.rand_id(), page + 4, 3'd2,
                                    {esk_model_pkg::bswap32(id0), 32'($urandom())}, 8'hF0);
    end else if (kind < 55) begin  // both registers in one beat
      it = esk_axi_item::new_write1(env.rand_id(), page, 3'd3, both, 8'hFF);
    end else if (kind < 60) begin  // random strobes
      it = esk_axi_item::new_write1(env.rand_id(), page, 3'd3, both, 8'($urandom()));
    end else if (kind < 70) begin  // INCR burst from the page start or a random word
      a   = (rnd(1) != 0) ? page : page + 64'(8 * rnd(400));
      len = 8'(rnd(7));
      it  = esk_axi_item::new_write(env.rand_id(), a, len, 3'd3, esk_pkg::AxiBurstIncr);
      it.fill_random_data();
      it.data[0] = both;
    end else if (kind < 76) begin  // WRAP, FIXED or reserved burst to a page: SLVERR
      len = (rnd(1) != 0) ? 8'd1 : 8'd3;
      burst = (rnd(2) == 0) ?
          esk_pkg::AxiBurstFixed : ((rnd(1) != 0) ? esk_pkg::AxiBurstWrap : 2'b11);
      it = esk_axi_item::new_write(env.rand_id(), page, len, 3'd3, burst);
      it.fill_random_data();
      it.data[0] = both;
    end else if (kind < 82) begin  // a hole: DECERR
      burst = 2'(rnd(2));
      len   = (burst == esk_pkg::AxiBurstWrap) ? 8'd3 : 8'(rnd(3));
      it    = esk_axi_item::new_write(env.rand_id(), hole, len, 3'd3, burst);
      it.fill_random_data();
    end else begin  // a read of any shape, page or hole
      a     = (rnd(3) != 0) ? page + 64'(8 * rnd(500)) : hole;
      burst = 2'(rnd(2));
      len   = (burst == esk_pkg::AxiBurstWrap) ? 8'd3 : 8'(rnd(7));
      it    = esk_axi_item::new_read(env.rand_id(), a, len, 3'(rnd(3)), burst);
      if (burst == esk_pkg::AxiBurstWrap) it.addr = it.addr & ~64'((1 << it.size) - 1);
    end
    it.w_first    = 1'(rnd(1));
    it.chan_delay = rnd(2);
    return it;
  endfunction

  // Aperture writes to file f of the CSR hart that have not answered (done ones are dropped).
  function int unsigned mix_open(int unsigned f);
    int unsigned n;
    n = 0;
    for (int k = mix_items.size() - 1; k >= 0; k--) begin
      if (mix_items[k].done) begin
        mix_items.delete(k);
        mix_files.delete(k);
      end else if (mix_files[k] == f) begin
        n++;
      end
    end
    return n;
  endfunction

  task aperture_thread();
    esk_axi_item it;
    int unsigned file;
    bit          mix;
    for (int unsigned n = 0; n < ap_writes; n++) begin
      while (env.imsic.drv.wr_out.size() + env.imsic.drv.rd_out.size() >= 12) env.wait_fabric(1);
      mix = (rnd(3) == 0);
      it  = random_aperture_item(mix, file);
      if (mix) begin
        // At most MaxOpenSets writes open per file, and none to a guest file while an hgeip or
        // hgeie access, which reads or masks every guest line, is outstanding.
        while (mix_open(
            file
        ) >= MaxOpenSets || (file > esk_pkg::FileS && vector_busy)) begin
          env.wait_fabric(1);
        end
        // With the stimulus off (a reset of the block under traffic) nothing is sent and the
        // item never answers.
        if (!env.stim_off) begin
          mix_items.push_back(it);
          mix_files.push_back(file);
          mix_msis++;
        end
      end
      env.axi_send(PortImsic, it);
      env.wait_fabric(rnd(3));
    end
  endtask

  task aplic_thread();
    int unsigned               s;
    int unsigned               d;
    int unsigned               off;
    int unsigned               sel;
    logic               [31:0] v;
    logic               [ 1:0] burst;
    esk_pkg::axi_addr_t        a;
    esk_axi_item               it;
    for (int unsigned n = 0; n < aplic_ops; n++) begin
      if (rnd(4) == 0) begin  // a read: sources with events in flight masked by the scoreboard
        d   = rnd(cfg.NumDomains - 1);
        off = 4 * rnd(32'h1000 - 1);
        env.aplic_read(d, off, v);
      end else if (rnd(9) == 0) begin  // an error burst
        a = (rnd(1) != 0) ? env.aplic_addr(cfg.NumDomains, 8 * rnd(100)) :
            env.aplic_addr(0, OffSetie);
        burst = (rnd(1) != 0) ? esk_pkg::AxiBurstWrap : esk_pkg::AxiBurstFixed;
        it = esk_axi_item::new_write(env.rand_id(), a, 8'd1, 3'd3, burst);
        it.fill_random_data();
        env.axi(PortAplic, it);
      end else begin
        s = pick_free_src();
        if (s == 0) begin
          env.wait_fabric(20);
          continue;
        end
        free_at[s] = longint'($time) + cool_ps;
        d          = env.sb.model.aplic.owner[s];  // stimulus choice only: the domain that owns s
        sel        = rnd(9);
        case (sel)
          0:       env.aplic_write(d, OffSetipnum, 32'(s));
          1:       env.aplic_write(d, OffSetipnumLe, 32'(s));
          2:       env.aplic_write(d, OffSetipnumBe, esk_model_pkg::bswap32(32'(s)));
          3:       env.aplic_write(d, OffSetip + 4 * (s / 32), 32'd1 << (s % 32));
          4:       env.aplic_write(d, OffClripnum, 32'(s));
          5:       env.aplic_write(d, OffInClrip + 4 * (s / 32), 32'd1 << (s % 32));
          6:       env.aplic_write(d, OffSetienum, 32'(s));
          7:       env.aplic_write(d, OffClrienum, 32'(s));
          8:       env.aplic_write(d, OffSetie + 4 * (s / 32), 32'd1 << (s % 32));
          default: env.aplic_write(d, OffClrie + 4 * (s / 32), 32'd1 << (s % 32));
        endcase
        free_at[s] = longint'($time) + cool_ps;
      end
    end
  endtask

  task wire_thread();
    int unsigned s;
    for (int unsigned n = 0; n < wire_ops; n++) begin
      s = pick_free_src();
      if (s == 0) begin
        env.wait_fabric(20);
        continue;
      end
      free_at[s] = longint'($time) + cool_ps;
      if (env.stim_off) continue;
      if (rnd(3) == 0) env.wires.set(s, !env.wires.level(s), 1'b1);
      else env.wires.set(s, !env.wires.level(s), 1'b0);
      free_at[s] = longint'($time) + cool_ps;
      env.wait_fabric(rnd(30));
    end
  endtask

  // Lines of the CSR hart at its port (the strict rule): a watcher notes every low sample of
  // each file's line; csr_checked() judges each access of the CSR hart to a file whose line is
  // high in every order of the sets open around it, before the access and right after its
  // response (the scoreboard's line_floor and line_floor_after: the state without the sets
  // whose order is open, which only add pending bits): the port line must not have been low at
  // any hart clock edge from the access's start to its response (a line stays asserted while a
  // deliverable identity exists, also during a rescan). An access after which only an open set
  // keeps the line high is not judged by this rule.
  function bit port_line(int unsigned f);
    if (f == esk_pkg::FileM) return env.lines_vifs[csr_hart].meip;
    if (f == esk_pkg::FileS) return env.lines_vifs[csr_hart].seip;
    return env.lines_vifs[csr_hart].geip[f-esk_pkg::FileS-1];
  endfunction

  task line_watcher();
    forever begin
      @(posedge env.lines_vifs[csr_hart].clk_i);
      for (int unsigned f = 0; f < files_per_hart(); f++) begin
        if (port_line(f) !== 1'b1) line_low[f] = 1'b1;
      end
    end
  endtask

  // Waits until no aperture write to a guest file of the CSR hart is between its handshake and
  // its B, then marks the guest vector busy (the aperture thread holds guest-file writes back
  // until the access has answered).
  task vector_claim();
    bit wait_more;
    do begin
      wait_more = 1'b0;
      for (int unsigned k = esk_pkg::FileS + 1; k < files_per_hart(); k++) begin
        if (mix_open(k) != 0) wait_more = 1'b1;
      end
      if (wait_more) env.wait_fabric(1);
    end while (wait_more);
    vector_busy = 1'b1;
  endtask

  // One access of the CSR hart to a file; MSIs to the file may be open around it (the
  // scoreboard judges the order at the ports).
  task csr_checked(esk_pkg::esk_csr_op_e op, esk_pkg::esk_csr_reg_e r, int unsigned file,
                   logic [11:0] isel, logic [63:0] wdata);
    esk_pkg::csr_rsp_t rsp;
    bit                held_line;
    held_line      = env.sb.line_floor(csr_hart, file) && port_line(file) === 1'b1;
    line_low[file] = 1'b0;
    env.csr_access(csr_hart, op, r, env.file_priv(file), env.file_vgein(file), isel, wdata, rsp);
    if (strict_lines && held_line && env.sb.line_floor_after(csr_hart, file)) begin
      strict_checks++;
      if (line_low[file]) begin
        env.sb.mismatch($sformatf(
                        {
                          "hart %0d file %0d line fell during a CSR access (op %0d csr %0d ",
                          "isel 0x%03h) that left a deliverable identity"
                        },
                        csr_hart,
                        file,
                        op,
                        r,
                        isel
                        ));
      end
    end
  endtask

  // hgeip or hgeie of the CSR hart: every guest file's line is read or masked.
  task csr_guest_vector(esk_pkg::esk_csr_op_e op, esk_pkg::esk_csr_reg_e r, logic [63:0] wdata);
    esk_pkg::csr_rsp_t rsp;
    vector_claim();
    env.csr_access(csr_hart, op, r, esk_pkg::PrivM, 0, '0, wdata, rsp);
    vector_busy = 1'b0;
  endtask

  // A seteipnum write of identity id (and now and then id2 in the same beat) to page.
  function esk_axi_item set_item(logic [63:0] page, int unsigned id, int unsigned id2);
    esk_axi_item it;
    int unsigned sel;
    sel = rnd(3);
    if (sel < 2) begin
      it = esk_axi_item::new_write1(env.rand_id(), page, 3'd2, {32'($urandom()), 32'(id)}, 8'h0F);
    end else if (sel == 2) begin
      it = esk_axi_item::new_write1(env.rand_id(), page + 4, 3'd2,
                                    {esk_model_pkg::bswap32(32'(id)), 32'($urandom())}, 8'hF0);
    end else begin
      it = esk_axi_item::new_write1(env.rand_id(), page, 3'd3,
                                    {esk_model_pkg::bswap32(32'(id2)), 32'(id)}, 8'hFF);
    end
    it.w_first    = 1'(rnd(1));
    it.chan_delay = rnd(2);
    return it;
  endfunction

  // An MSI train to a file of the CSR hart and a CSR access of that file, launched at a random
  // offset of 0 to OverlapOffsetMax fabric cycles either way: one to three MSIs on consecutive
  // cycles (so that one of them meets the access in the file's pipeline more often), each
  // setting the first MSI's identity again or another of its XLEN word (now and then a second
  // one in the same beat); the access is an eip, eie, eithreshold or eidelivery
  // access in any of the port's forms (read, write, set, clear), of the identity's XLEN word,
  // often with the identity's bit in wdata, or a topei read or claim.
  task overlap_pair(int unsigned file);
    esk_axi_item                  train [$];
    int unsigned                  n;
    int unsigned                  id;
    int unsigned                  idj;
    int unsigned                  k;
    int unsigned                  pos;
    int unsigned                  sel;
    int unsigned                  d_set;
    int unsigned                  d_csr;
    esk_pkg::esk_csr_op_e         op;
    esk_pkg::esk_csr_reg_e        r;
    logic                  [11:0] isel;
    logic                  [63:0] wdata;
    logic                  [63:0] page;
    n = 1 + rnd(2);
    while (mix_open(
        file
    ) + n > MaxOpenSets || (file > esk_pkg::FileS && vector_busy)) begin
      env.wait_fabric(1);
    end
    id   = rand_id();
    k    = (cfg.HartXlen == 64) ? 2 * (id / 64) : id / 32;
    pos  = id - 32 * k;
    page = env.file_addr(csr_hart, file);
    for (int unsigned j = 0; j < n; j++) begin
      idj = (j == 0 || rnd(1) == 0) ? id : 32 * k + rnd(cfg.HartXlen - 1);
      if (idj == 0 || idj > cfg.NumIds) idj = id;
      train.push_back(set_item(page, idj, (idj < cfg.NumIds) ? idj + 1 : idj - 1));
      // Counted as open from now, so that no other write to the file takes its place.
      mix_items.push_back(train[j]);
      mix_files.push_back(file);
    end
    op    = esk_pkg::esk_csr_op_e'(rnd(3));
    r     = esk_pkg::CsrRegIreg;
    wdata = {$urandom(), $urandom()};
    if (rnd(2) != 0) wdata[pos] = 1'(rnd(1));
    sel = rnd(9);
    case (sel)
      0, 1, 2: isel = esk_pkg::IselEip0 + 12'(k);
      3, 4:    isel = esk_pkg::IselEie0 + 12'(k);
      5: begin
        isel  = esk_pkg::IselEithreshold;
        wdata = (rnd(1) != 0) ? 64'(rand_id()) : 64'd0;
      end
      6: begin
        isel  = esk_pkg::IselEidelivery;
        op    = esk_pkg::CsrOpWrite;
        wdata = 64'(rnd(3) != 0);
      end
      default: begin
        isel = '0;
        r    = esk_pkg::CsrRegTopei;
        op   = esk_pkg::esk_csr_op_e'(rnd(1));
      end
    endcase
    if (rnd(1) != 0) begin
      d_set = rnd(OverlapOffsetMax);
      d_csr = 0;
    end else begin
      d_set = 0;
      d_csr = rnd(OverlapOffsetMax);
    end
    overlap_pairs++;
    fork
      begin
        env.wait_fabric(d_set);
        foreach (train[j]) begin
          if (j != 0) env.wait_fabric(1);
          if (env.stim_off) begin
            // nothing is sent while the block is reset: the item will not answer
            train[j].aborted = 1'b1;
            train[j].done    = 1'b1;
          end else begin
            mix_msis++;
            env.axi_send(PortImsic, train[j]);
          end
        end
      end
      begin
        env.wait_fabric(d_csr);
        csr_checked(op, r, file, isel, wdata);
      end
    join
  endtask

  // A claim, then back to back an eithreshold write, an eie write of a random register and a
  // topei read of the same file: the writes land while the claim's rescan runs (and start
  // rescans of their own).
  task rescan_burst(int unsigned file);
    int unsigned        k;
    logic        [63:0] thr;
    k = (cfg.HartXlen == 64) ? 2 * rnd((cfg.NumIds + 1) / 64 - 1) : rnd((cfg.NumIds + 1) / 32 - 1);
    thr = (rnd(2) == 0) ? 64'd0 : 64'(rand_id());
    rescan_bursts++;
    csr_checked(esk_pkg::CsrOpWrite, esk_pkg::CsrRegTopei, file, '0, '0);
    csr_checked(esk_pkg::CsrOpWrite, esk_pkg::CsrRegIreg, file, esk_pkg::IselEithreshold, thr);
    csr_checked(esk_pkg::esk_csr_op_e'(1 + rnd(2)), esk_pkg::CsrRegIreg, file,
                esk_pkg::IselEie0 + 12'(k), {$urandom(), $urandom()});
    csr_checked(esk_pkg::CsrOpRead, esk_pkg::CsrRegTopei, file, '0, '0);
  endtask

  task csr_thread();
    int unsigned                 sel;
    int unsigned                 file;
    int unsigned                 k;
    logic                 [11:0] isel;
    esk_pkg::esk_csr_op_e        op;
    logic                 [63:0] wdata;
    for (int unsigned n = 0; n < csr_ops; n++) begin
      file = rnd(files_per_hart() - 1);
      op = esk_pkg::esk_csr_op_e'(rnd(3));
      wdata = {$urandom(), $urandom()};
      k = (cfg.HartXlen == 64) ? 2 * rnd((cfg.NumIds + 1) / 64 - 1) :
          rnd((cfg.NumIds + 1) / 32 - 1);
      if (rnd(6) == 0) begin
        rescan_burst(file);
        continue;
      end
      if (rnd(2) == 0) begin
        overlap_pair(file);
        continue;
      end
      sel = rnd(9);
      case (sel)
        0:       isel = esk_pkg::IselEidelivery;
        1:       isel = esk_pkg::IselEithreshold;
        2, 3:    isel = esk_pkg::IselEip0 + 12'(k);
        4:       isel = esk_pkg::IselEie0 + 12'(k);
        5:       isel = 12'(rnd(12'h1FF));  // any select, legal or not
        default: isel = 12'h0;  // topei, hgeip, hgeie below
      endcase
      sel = rnd(9);
      case (sel)
        0, 1, 2: csr_checked(esk_pkg::esk_csr_op_e'(rnd(1)), esk_pkg::CsrRegTopei, file, '0, '0);
        3:       csr_guest_vector(esk_pkg::CsrOpRead, esk_pkg::CsrRegHgeip, '0);
        4:       csr_guest_vector(op, esk_pkg::CsrRegHgeie, wdata);
        default: begin
          if (isel == 12'h0) isel = esk_pkg::IselEip0;
          if (rnd(1) != 0) wdata = 64'(rand_id());
          csr_checked(op, esk_pkg::CsrRegIreg, file, isel, wdata);
        end
      endcase
    end
  endtask

  // Claims and topei reads of the race file racing MSIs that set the race identity, each pair
  // launched with a random offset either way; judged by the scoreboard's claim oracle at the
  // ports. The oracle closes when every set has answered (a set in the last claim's window:
  // one more claim, then again).
  task race_thread();
    esk_axi_item it;
    esk_axi_item sets      [$];
    int unsigned id;
    int unsigned d_set;
    int unsigned d_claim;
    int unsigned st;
    bit          read_only;
    if (!race_on) return;
    env.sb.claim_oracle_begin(race_hart, race_file, race_id);
    for (int unsigned n = 0; n < race_ops; n++) begin
      if (rnd(1) != 0) begin
        d_set   = rnd(RaceOffsetMax);
        d_claim = 0;
      end else begin
        d_set   = 0;
        d_claim = rnd(RaceOffsetMax);
      end
      read_only = (rnd(7) == 0);
      if (rnd(1) != 0) begin
        it = esk_axi_item::new_write1(
            env.rand_id(),
            env.file_addr(
                race_hart, race_file
            ),
            3'd2,
            {
              32'($urandom()), 32'(race_id)
            },
            8'h0F
        );
      end else begin
        it = esk_axi_item::new_write1(
            env.rand_id(),
            env.file_addr(
                race_hart, race_file
            ) + 4,
            3'd2,
            {
              esk_model_pkg::bswap32(32'(race_id)), 32'($urandom())
            },
            8'hF0
        );
      end
      fork
        begin
          env.wait_fabric(d_set);
          if (!env.stim_off) begin
            sets.push_back(it);
            race_sets++;
          end
          env.axi_send(PortImsic, it);
        end
        begin
          env.wait_fabric(d_claim);
          env.topei(race_hart, race_file, !read_only, id);
          if (!read_only) race_claims++;
          if (!read_only && id == race_id) race_got++;
        end
      join
      env.wait_fabric(rnd(20));
    end
    foreach (sets[k]) while (!sets[k].done) env.wait_fabric(1);
    for (int unsigned n = 0; n < 8; n++) begin
      st = env.sb.claim_oracle_end();
      if (st != 2) break;
      env.topei(race_hart, race_file, 1'b1, id);
      race_claims++;
      if (id == race_id) race_got++;
    end
    if (env.sb.oracle_on) env.sb.mismatch("claim oracle: a set stayed in the last claim's window");
  endtask

  // Keeps every source with an external MSI predicted or outstanding free of new stimulus until
  // 64 fabric cycles after it has answered (an error B re-pends the source a few cycles after
  // the B at the port; a register write or wire change must not race that).
  task ext_guard();
    longint unsigned hold_to;
    int unsigned     s;
    forever begin
      env.wait_fabric(1);
      hold_to = longint'($time) + 64 * env.fabric_ps;
      foreach (env.sb.model.ext_msis[k]) begin
        s = env.sb.model.ext_msis[k].src;
        if (!env.sb.model.ext_msis[k].genmsi && free_at[s] < hold_to) free_at[s] = hold_to;
      end
      foreach (env.sb.ext_out[k]) begin
        s = env.sb.ext_out[k].msg.src;
        if (!env.sb.ext_out[k].msg.genmsi && free_at[s] < hold_to) free_at[s] = hold_to;
      end
    end
  endtask

  task traffic();
    env.msi.drv.slverr_pct   = 2;
    env.msi.drv.decerr_pct   = 2;
    env.sb.aplic_rdata_check = 1'b0;
    fork
      aperture_thread();
      aplic_thread();
      wire_thread();
      csr_thread();
      race_thread();
    join
    env.wait_quiet();
    env.sb.aplic_rdata_check = 1'b1;
  endtask

  // ---------------------------------------------------------------------------------------------
  // 3. Exact checks
  // ---------------------------------------------------------------------------------------------
  task drain_hart(int unsigned h);
    int unsigned        id;
    logic        [63:0] v;
    // The CSR hart's eip words first: each read is judged against every state an open order
    // left, and leaves one.
    if (h == csr_hart) begin
      for (int unsigned f = 0; f < files_per_hart(); f++) begin
        for (int unsigned k = 0; k < (cfg.NumIds + 1) / 32; k += cfg.HartXlen / 32) begin
          env.ireg_read(h, f, esk_pkg::IselEip0 + 12'(k), v);
        end
      end
    end
    for (int unsigned f = 0; f < files_per_hart(); f++) begin
      env.topei(h, f, 1'b0, id);
      env.claim_all(h, f, cfg.NumIds + 1);
    end
  endtask

  task genmsi(int unsigned d);
    logic        [31:0] v;
    int unsigned        polls;
    int unsigned        h;
    polls = 0;
    do begin
      env.aplic_read(d, OffGenmsi, v);
      polls++;
    end while (v[12] && polls < 200);
    if (v[12]) env.sb.mismatch($sformatf("domain %0d genmsi Busy did not clear", d));
    h = pick_hart(d);
    env.aplic_write(d, OffGenmsi, {14'(h), 7'd0, 11'(rand_id())});
    polls = 0;
    do begin
      env.aplic_read(d, OffGenmsi, v);
      polls++;
    end while (v[12] && polls < 200);
    if (v[12]) env.sb.mismatch($sformatf("domain %0d genmsi Busy did not clear", d));
  endtask

  task exact_checks();
    logic        [31:0] v;
    int unsigned        words;
    words = (cfg.NumSources + 32) / 32;
    for (int unsigned d = 0; d < cfg.NumDomains; d++) begin
      read_region(d, OffDomaincfg, OffDomaincfg);
      read_region(d, OffSetip, OffSetip + 4 * (words - 1));
      read_region(d, OffInClrip, OffInClrip + 4 * (words - 1));
      read_region(d, OffSetie, OffSetie + 4 * (words - 1));
      foreach (srcs[k]) begin
        env.aplic_read(d, OffSourcecfg + 4 * (srcs[k] - 1), v);
        env.aplic_read(d, OffTarget + 4 * (srcs[k] - 1), v);
      end
    end
    for (int unsigned d = 0; d < cfg.NumDomains; d++) begin
      if (env.sb.model.aplic.dm[d]) genmsi(d);  // stimulus choice only
    end
    env.wait_quiet();
    // The guard process makes wait fork wait for these processes only, not for the agents'
    // processes, which are children of the test's process too.
    fork
      begin : guard
        for (int unsigned hh = 0; hh < cfg.NumHarts; hh++) begin
          fork
            automatic int unsigned fh = hh;
            drain_hart(fh);
          join_none
        end
        wait fork;
      end
    join
    env.check_lines();
    // The round's open orders end here: every one was read back.
    env.sb.order_track(-1);
  endtask

  // Backpressure on every port
  function void set_backpressure();
    env.imsic.drv.gap_pct    = 30;
    env.imsic.drv.bready_pct = 60;
    env.imsic.drv.rready_pct = 60;
    env.aplic.drv.gap_pct    = 30;
    env.aplic.drv.bready_pct = 60;
    env.aplic.drv.rready_pct = 60;
    env.msi.drv.awready_pct  = 50;
    env.msi.drv.wready_pct   = 50;
    env.msi.drv.b_max_delay  = 20;
    // The external target answers out of order across IDs, with now and then a long stall.
    env.msi.drv.b_ooo        = 1'b1;
    env.msi.drv.stall_pct    = 3;
    env.msi.drv.stall_max    = 200;
    foreach (env.csr[h]) env.csr[h].drv.rsp_ready_pct = 50;
  endfunction

  virtual task body();
    int unsigned branched;
    int unsigned resolved;
    set_backpressure();
    // The scoreboard's stable-line mode under the strict line rule.
    if (strict_lines) env.sb.stable_lines = 1'b1;
    $display("TEST random: %0d rounds (%0d stimulus transactions asked, %0d a round)", rounds,
             txns, txns_per_round());
    fork
      line_watcher();
      ext_guard();
    join_none
    for (int unsigned r = 0; r < rounds; r++) begin
      configure(r);
      traffic();
      exact_checks();
    end
    $display("TEST random: %0d rounds, %0d CSR accesses judged by the strict line rule", rounds,
             strict_checks);
    $display("%s",
             $sformatf(
                 {"TEST random: %0d MSIs to the CSR hart's files, %0d claim bursts with threshold ",
                  "and eie writes; race file: %0d sets, %0d claims, %0d answered the race identity"
                   }, mix_msis, rescan_bursts, race_sets, race_claims, race_got));
    env.sb.order_counts(branched, resolved);
    $display(
        "%s",
        $sformatf(
            {"TEST random: %0d overlap pairs; the CSR hart's files took %0d aperture sets and ",
             "%0d APLIC messages; %0d CSR responses judged over open orders, %0d of them ",
             "left one state"}, overlap_pairs, env.sb.order_ap_sets, env.sb.order_msg_sets,
              branched, resolved));
    if (mix_msis == 0 || rescan_bursts == 0 || (race_on && (race_got == 0 || race_sets == 0))) begin
      env.sb.mismatch("random: the CSR/MSI mix, the claim bursts or the claim race did not happen");
    end
    $display("TEST random: %0d genmsi reads with Busy judged at the ports", env.sb.gm_busy_checks);
    if (env.sb.gm_busy_checks == 0) env.sb.mismatch("random: no genmsi Busy bit was judged");
    if (overlap_pairs == 0 || branched == 0 || env.sb.order_msg_sets == 0) begin
      env.sb.mismatch({
                      "random: no overlap pair, no access judged over open orders or no ",
                      "APLIC message to the CSR hart's files"
                      });
    end
  endtask

  function void add_holes();
    holes.push_back(cfg.ImsicMBase + esk_pkg::imsic_region_span(cfg, 1'b0));
    holes.push_back(cfg.ImsicSBase + esk_pkg::imsic_region_span(cfg, 1'b1) + 64'h40);
    holes.push_back(cfg.ImsicMBase - 64'h1000);
    if (cfg.GroupBits != 0) holes.push_back(cfg.ImsicMBase + 64'h8000);
  endfunction

endclass
