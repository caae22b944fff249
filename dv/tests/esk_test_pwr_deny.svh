// esk_test_pwr_deny: accept and deny under the conditions of the quiesce rule, on both
// configurations.
//
// Stimulus: source 1 in Edge1, MSI delivery mode, aimed at hart 0's machine file; then sweeps,
// each request lowered at a random point of an always-on period and the racing event started
// k = 0..Sweep-1 always-on cycles after it: a wired edge of source 1 (held four always-on
// periods, timed against the always-on clock), an MSI at the aperture, an APLIC register read,
// and a stream of CSR reads of hart 0 running through the request. Each answer is left again
// (the fabric clock stopped for a while after an accept); between requests the interrupt is
// claimed and the input returned low. Last, a request with the block idle.
// Checks: every answer is legal (Q-channel monitor and bound checker); each sweep of a racing
// event ended in a deny at least once (the quiesce rule's deny conditions, architecture
// specification, "Power states"); an edge that did not deny was delivered before the accept
// (hart 0's meip at the hart port) or held: QACTIVE rose in Q_STOPPED; the idle request is
// accepted; nothing is lost: every B, R, CSR response and line against the reference model. The
// denial cause is not read here (it is in the page, not reachable yet); the power coverage
// samples it.
class esk_test_pwr_deny extends esk_test_pwr_base;

  localparam int unsigned Sweep = 7;

  typedef enum int unsigned {
    RaceEdge  = 0,
    RaceImsic = 1,
    RaceAplic = 2,
    RaceCsr   = 3
  } race_e;

  int unsigned id;
  bit          csr_run;

  function new(esk_env env_in);
    super.new(env_in, "pwr_deny");
    claim(ChkAxiB);
    claim(ChkAxiR);
    claim(ChkCsr);
    claim(ChkLine);
  endfunction

  static function string race_name(race_e r);
    case (r)
      RaceEdge:  return "wired edge";
      RaceImsic: return "MSI";
      RaceAplic: return "APLIC read";
      default:   return "CSR stream";
    endcase
  endfunction

  task csr_stream();
    logic [63:0] v;
    while (csr_run) env.ireg_read(0, esk_pkg::FileM, esk_pkg::IselEidelivery, v);
  endtask

  task race(race_e r, int unsigned k);
    logic [31:0] v;
    wait_aon(k);
    case (r)
      RaceEdge:  env.wire_set(1, 1'b1, 1'b1);
      RaceImsic: env.imsic_msi(0, esk_pkg::FileM, 1 + rnd(cfg.NumIds - 1));
      RaceAplic: env.aplic_read(0, OffDomaincfg, v);
      default:   ;
    endcase
  endtask

  // One request raced by r at k; returns whether it was denied.
  task one(race_e r, int unsigned k, output bit denied);
    bit              accepted;
    longint unsigned t_edge;
    int unsigned     got;
    if (r == RaceCsr) begin
      csr_run = 1'b1;
      fork
        csr_stream();
      join_none
      wait_aon(2);
    end
    t_edge = 0;
    hold_lines();
    fork
      env.qch.drv.request(accepted);
      begin
        race(r, k);
        t_edge = aon_now();
      end
    join
    denied = !accepted;
    if (accepted) begin
      if (r == RaceEdge) begin
        // Either the edge was delivered before the accept (hart 0's meip rises at the hart port
        // behind its synchronizer), or the always-on slice holds it and raises QACTIVE.
        for (int unsigned n = 0; n < 8; n++) begin
          if (env.qch_vif.qactive === 1'b1 || env.lines_vifs[0].meip === 1'b1) break;
          wait_aon(1);
        end
        check(env.qch_vif.qactive === 1'b1 || env.lines_vifs[0].meip === 1'b1, $sformatf(
              {
                "a wired edge %0d always-on cycles after QREQn was neither delivered before the ",
                "accept nor denied, and raised no QACTIVE"
              },
              k
              ));
      end
      stop_fabric();
      wait_aon(1 + rnd(20));
    end
    csr_run = 1'b0;
    leave();
    release_lines();
    env.wait_quiet();
    env.check_lines();
    if (r == RaceEdge) begin
      env.topei(0, esk_pkg::FileM, 1'b1, got);
      env.wire_set(1, 1'b0, 1'b1);
      wait_aon(6);
    end
    env.claim_all(0, esk_pkg::FileM);
    env.wait_quiet();
    wait_qactive_low();
  endtask

  virtual task body();
    bit          denied;
    bit          accepted;
    int unsigned n_deny;
    id = rand_id();
    env.msiaddr_own();
    domaincfg(0, 1'b1, 1'b1);
    setup_source(0, 1, esk_pkg::SmEdge1, 0, 0, id);
    open_file(0, esk_pkg::FileM, id);
    enable_all_ids(0, esk_pkg::FileM);
    env.wait_quiet();
    wait_qactive_low();
    for (int unsigned r = 0; r < 4; r++) begin
      n_deny = 0;
      for (int unsigned k = 0; k < Sweep; k++) begin
        one(race_e'(r), k, denied);
        if (denied) n_deny++;
      end
      $display("[%0t ps] %s racing the request: %0d of %0d denied", $time, race_name(race_e'(r)),
               n_deny, Sweep);
      check(n_deny != 0, $sformatf("no request raced by a %s was denied", race_name(race_e'(r))));
    end
    request(accepted, 1'b1);
    stop_fabric();
    wait_aon(10);
    leave();
    msi_and_claim(0, esk_pkg::FileM);
    env.wait_quiet();
  endtask

endclass
