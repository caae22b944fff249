// esk_test_direct_random: random direct-mode domains alongside MSI-mode ones.
//
// Stimulus (fixed seed): the root's msiaddrcfg aimed at the block's own files; every domain that
// can run in direct mode is put in direct or MSI mode at random (at least one direct), the
// others in MSI mode, all with IE 1. Sources are spread over the domains (delegated from the
// root) with random modes (Detached, Edge1, Edge0, Level1, Level0); a direct-mode source aims
// at a random IDC hart of its domain with a random 8-bit IPRIO field, an MSI-mode source at a
// random file of a random hart of its domain's hart set with its own identity. Each IDC delivers
// with a random ithreshold; the M or S file of an IDC hart takes eidelivery 0x40000000 when the
// domain of its level is in direct mode, and 1 (with its identities enabled) otherwise.
// Rounds: a burst of random wire changes at random spacing; then random register operations
// (setipnum, clripnum, setienum/clrienum, ithreshold, iforce, idelivery, domaincfg.IE); then a
// service phase: each direct-mode IDC runs its claimi loop (or reads topi), each used file its
// topei claim loop. Stimulus, register operations and service are kept apart (each ends with
// every transaction answered and the lines settled), since the untimed model cannot judge a read
// racing a wire change. Each register operation is followed by the scoreboard's APLIC bound: an
// operation that makes sources sendable (domaincfg IE = 1, setipnum, setienum) has them sent at
// once in the model, while the block's notifier sends them one at a time within that bound, so
// a following clripnum, clrienum or IE = 0 write of a source still waiting there would cancel
// in the block (the commit-point rule) a message the model has already delivered.
// Checks: every response, claim value and line level against the reference model (scoreboard);
// and, from the specification, a claimi loop that ended with 0 leaves topi 0 (nothing changed
// in between) and a claimi never returns a source of another domain or an IPRIO outside
// 1..2^IprioBits-1.
class esk_test_direct_random extends esk_test_idc_base;

  int unsigned rounds;
  bit          dom_direct            [];
  int unsigned srcs                  [$ ];
  int unsigned src_dom[int unsigned];
  int unsigned used_file             [$ ];  // hart * 64 + file of the MSI-mode files in use
  int unsigned next_id[int unsigned];

  function new(esk_env env_in);
    super.new(env_in, "direct_random");
    claim(ChkAxiB);
    claim(ChkAxiR);
    claim(ChkCsr);
    claim(ChkLine);
    rounds = (cfg.NumSources >= 256) ? 6 : 30;
    void'($value$plusargs("rounds=%d", rounds));
  endfunction

  function int unsigned rand_idc_hart(int unsigned d);
    int unsigned h;
    do h = rnd(cfg.NumIdcHarts - 1); while (!is_idc_hart(d, h));
    return h;
  endfunction

  function int unsigned rand_hart(int unsigned d);
    int unsigned h;
    do h = rnd(cfg.NumHarts - 1); while (!cfg.DomainHarts[d][h]);
    return h;
  endfunction

  virtual task body();
    int unsigned any_direct;
    int unsigned nsrc;
    dom_direct = new[cfg.NumDomains];
    any_direct = 0;
    do begin
      foreach (dom_direct[d]) begin
        dom_direct[d] = has_idc(d) && rnd(1) == 1;
        if (dom_direct[d]) any_direct++;
      end
    end while (any_direct == 0);
    foreach (dom_direct[d])
      $display("direct_random: domain %0d %s mode", d, dom_direct[d] ? "direct" : "MSI");
    env.msiaddr_own();
    foreach (dom_direct[d]) domaincfg(d, 1'b1, !dom_direct[d]);
    configure_lines();
    nsrc = (cfg.NumSources >= 256) ? 48 : cfg.NumSources;
    configure_sources(nsrc);
    for (int unsigned r = 0; r < rounds; r++) begin
      wire_burst();
      settle();
      register_ops();
      settle();
      service();
      settle();
    end
    // Drain: every input to its inactive level, then a last service
    foreach (srcs[k]) env.wire_set(srcs[k], 1'b0);
    settle();
    service();
    if (checks_done == 0) env.sb.mismatch("direct_random: no check of the test's own oracle ran");
  endtask

  task configure_lines();
    bit lvl_direct;
    for (int unsigned h = 0; h < cfg.NumIdcHarts; h++) begin
      for (int unsigned m = 0; m < 2; m++) begin
        lvl_direct = 1'b0;
        foreach (dom_direct[d]) begin
          if (dom_direct[d] && is_machine(d) == m[0] && is_idc_hart(d, h)) lvl_direct = 1'b1;
        end
        if (lvl_direct) eidelivery(h, m[0], EidelivAplic);
      end
    end
    foreach (dom_direct[d]) begin
      if (!dom_direct[d]) continue;
      for (int unsigned h = 0; h < cfg.NumIdcHarts; h++) begin
        if (!is_idc_hart(d, h)) continue;
        idc_write(d, h, IdcIdelivery, 32'd1);
        idc_write(d, h, IdcIthreshold, (rnd(2) == 0) ? rnd(iprio_max()) : 0);
      end
    end
  endtask

  function esk_pkg::esk_sm_e rand_sm();
    case (rnd(
        4
    ))
      0:       return esk_pkg::SmDetached;
      1:       return esk_pkg::SmEdge1;
      2:       return esk_pkg::SmEdge0;
      3:       return esk_pkg::SmLevel1;
      default: return esk_pkg::SmLevel0;
    endcase
  endfunction

  task configure_sources(int unsigned nsrc);
    int unsigned      pool[$];
    int unsigned      s;
    int unsigned      d;
    int unsigned      h;
    int unsigned      f;
    int unsigned      fk;
    esk_pkg::esk_sm_e sm;
    for (int unsigned i = 1; i <= cfg.NumSources; i++) pool.push_back(i);
    pool.shuffle();
    for (int unsigned i = 0; i < nsrc; i++) begin
      s  = pool[i];
      d  = rnd(cfg.NumDomains - 1);
      sm = rand_sm();
      srcs.push_back(s);
      src_dom[s] = d;
      if (d != 0) delegate(s, d);
      env.aplic_write(d, OffSourcecfg + 4 * (s - 1), 32'(sm));
      if (dom_direct[d]) begin
        h = rand_idc_hart(d);
        env.aplic_write(d, OffTarget + 4 * (s - 1), direct_target(h, rnd(255)));
      end else begin
        h = rand_hart(d);
        if (is_machine(d)) f = esk_pkg::FileM;
        else if (h < cfg.NumIdcHarts && direct_level(h, 1'b0))
          f = esk_pkg::FileS + 1 + rnd(cfg.NumGuests - 1);
        else f = esk_pkg::FileS + rnd(cfg.NumGuests);
        if (is_machine(d) && h < cfg.NumIdcHarts && direct_level(h, 1'b1)) begin
          // the M file of this hart takes its line from the IDCs: aim at another hart
          do h = rand_hart(d); while (h < cfg.NumIdcHarts);
        end
        fk = h * 64 + f;
        if (!next_id.exists(fk)) begin
          next_id[fk] = 1;
          used_file.push_back(fk);
          env.ireg_write(h, f, esk_pkg::IselEidelivery, 64'd1);
          enable_all_ids(h, f);
          if (f > esk_pkg::FileS) begin
            env.ireg_write(h, f, esk_pkg::IselEidelivery, 64'd1);
            hgeie_set(h, f);
          end
        end
        env.aplic_write(d, OffTarget + 4 * (s - 1), msi_target(
                        h, f - esk_pkg::FileS * (f > 0), next_id[fk]));
        next_id[fk] = (next_id[fk] % (cfg.NumIds - 1)) + 1;
      end
      if (rnd(7) != 0) env.aplic_write(d, OffSetienum, 32'(s));
    end
    settle();
  endtask

  // A direct-mode domain of that level holds hart h
  function bit direct_level(int unsigned h, bit m);
    foreach (dom_direct[d]) if (dom_direct[d] && is_machine(d) == m && is_idc_hart(d, h)) return 1;
    return 1'b0;
  endfunction

  task hgeie_set(int unsigned h, int unsigned f);
    esk_pkg::csr_rsp_t rsp;
    env.csr_access(h, esk_pkg::CsrOpSet, esk_pkg::CsrRegHgeie, esk_pkg::PrivM, 0, '0,
                   64'd1 << (f - esk_pkg::FileS), rsp);
  endtask

  // Changes on distinct sources: a level must stay longer than the APLIC bound (scoreboard).
  task wire_burst();
    int unsigned n;
    int unsigned s;
    int unsigned pick[$];
    pick = srcs;
    pick.shuffle();
    n = 1 + rnd(12);
    for (int unsigned k = 0; k < n && k < pick.size(); k++) begin
      s = pick[k];
      env.wire_set(s, !env.wires.level(s));
      env.wait_fabric(rnd(20));
    end
  endtask

  task register_ops();
    int unsigned n;
    int unsigned s;
    int unsigned d;
    int unsigned h;
    n = rnd(4);
    for (int unsigned k = 0; k < n; k++) begin
      s = srcs[rnd(srcs.size()-1)];
      d = src_dom[s];
      case (rnd(
          7
      ))
        0, 1:    env.aplic_write(d, OffSetipnum, 32'(s));
        2:       env.aplic_write(d, OffClripnum, 32'(s));
        3:       env.aplic_write(d, (rnd(3) == 0) ? OffClrienum : OffSetienum, 32'(s));
        4, 5: begin
          if (dom_direct[d]) begin
            h = rand_idc_hart(d);
            case (rnd(
                3
            ))
              0:       idc_write(d, h, IdcIthreshold, rnd(iprio_max()));
              1:       idc_write(d, h, IdcIforce, 32'(rnd(1)));
              2:       idc_write(d, h, IdcIdelivery, (rnd(3) == 0) ? 32'd0 : 32'd1);
              default: idc_write(d, h, IdcIthreshold, 32'd0);
            endcase
          end
        end
        default: domaincfg(d, rnd(5) != 0, !dom_direct[d]);
      endcase
      wait_aplic_bound();
    end
  endtask

  // Waits out the scoreboard's APLIC bound from now: by then the block has sent every source
  // that the last operation made sendable, as the model did at the operation.
  task wait_aplic_bound();
    env.wait_fabric(int'(env.sb.aplic_bound() / env.fabric_ps) + 1);
  endtask

  task service();
    int unsigned        got[$];
    int unsigned        id;
    logic        [31:0] v;
    foreach (dom_direct[d]) begin
      if (!dom_direct[d]) continue;
      for (int unsigned h = 0; h < cfg.NumIdcHarts; h++) begin
        if (!is_idc_hart(d, h)) continue;
        if (rnd(3) == 0) begin
          idc_read(d, h, IdcTopi, v);
          check_topi(d, v);
          continue;
        end
        claim_loop(d, h, got, 16);
        foreach (got[k]) begin
          checks_done++;
          if (!src_dom.exists(got[k]) || src_dom[got[k]] != d) begin
            env.sb.mismatch($sformatf(
                            "direct_random: domain %0d IDC %0d claimed source %0d", d, h, got[k]));
          end
        end
        if (got.size() < 16) begin
          idc_read(d, h, IdcTopi, v);
          expect_eq(v, 32'd0, $sformatf("domain %0d IDC %0d topi after claimi returned 0", d, h));
        end
      end
    end
    foreach (used_file[k]) begin
      for (int unsigned n = 0; n < 16; n++) begin
        env.topei(used_file[k] / 64, used_file[k] % 64, 1'b1, id);
        if (id == 0) break;
      end
    end
  endtask

  function void check_topi(int unsigned d, logic [31:0] v);
    checks_done++;
    if (v == 0) return;
    if (v[7:0] == 0 || 32'(v[7:0]) > iprio_max() || !src_dom.exists(
            32'(v[25:16])
        ) || src_dom[32'(v[25:16])] != d || v[31:26] != 0 || v[15:8] != 0) begin
      env.sb.mismatch($sformatf("direct_random: domain %0d topi 0x%08h", d, v));
    end
  endfunction

endclass
