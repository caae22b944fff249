// esk_pwr_coverage: functional coverage of the power states (power and quiesce controller).
//
// Function: covergroups of
//   cg_qstate     every Q-channel state entered (esk_qch_monitor);
//   cg_qtrans     every transition of the Q-channel state diagram;
//   cg_answer     each answer (accept, deny) with the denial cause the always-on half recorded
//                 (QDenyNone for an accept);
//   cg_qactive    each rise of QACTIVE by the Q-channel state it rose in;
//   cg_gate       each closing of a light-idle clock gate by unit (file bank, notifier, cluster)
//                 and whether the Q-channel was in Q_RUN;
//   cg_deep       each entry into Q_STOPPED by whether the fabric clock was then stopped and by
//                 the state of each unit's clock gate (open or closed) at the entry;
//   cg_cluster    each cluster sleep (ASLEEP rising), wake (wake request rising) and power-down
//                 crossed with a claim of a hart of the cluster in flight at the CSR port;
//   cg_status     each pwrstatus read over the APLIC port that the model judged: the state
//                 field (Q_RUN or Q_DENIED: the other states hold the port or pass too fast to
//                 be read), "denied", the denial cause (every cause of the register
//                 specification) of a denied request, and each cause kept after a later accept;
//   cg_clstatus   each clstatus read with ASLEEP and WAKE judged: ASLEEP, WAKE and PENDING;
//   cg_qreq       each Q-channel request (QREQn falling in Q_RUN), sampled when the channel is
//                 back in Q_RUN: the beat of the burst at the IMSIC and APLIC ports when QREQn
//                 fell (no transaction; single-beat writes only; a write burst after its first
//                 beat, after a middle beat, with every beat taken and B outstanding; a read
//                 burst after its first R beat, after a middle one) by the wake that raced in
//                 between QREQn falling and the return to Q_RUN (none, a wired input change, an
//                 aperture write to a hart of a sleeping cluster) and by the answer (accept,
//                 deny).
// The cause, the gate enables and ASLEEP are read through esk_pwr_if (coverage only); the
// outstanding transactions of the two subordinate ports from their monitors; the aperture
// decode from the reference model's map. This class subscribes to the two ports' monitors and
// the wire monitor.
// Coverage is read from the Verilator coverage database (verilator_coverage), not from
// get_coverage().
// Timing: cg_gate and the ASLEEP rises are sampled at the block's fabric clock; the others at
// the monitors' events.
class esk_pwr_coverage extends esk_dv_subscriber;

  typedef enum int unsigned {
    ClSleep     = 0,
    ClWake      = 1,
    ClPowerDown = 2
  } cl_event_e;

  virtual esk_pwr_if           probe;
  esk_csr_agent                csr                                                        [];
  int unsigned                 num_clusters;
  int unsigned                 harts_per_cluster;
  int unsigned                 qstate;  // the Q-channel state, from the monitor
  bit                          fabric_stopped;  // set by the tests' clock controller view
  // The Q-channel request under way (cg_qreq)
  esk_axi_monitor              imsic_mon;
  esk_axi_monitor              aplic_mon;
  esk_model_pkg::esk_aia_model model;  // read only: the aperture decode
  bit                          qreq_open;
  int unsigned                 qreq_burst;
  bit                          qreq_edge;
  bit                          qreq_msi;
  bit                          qreq_accept;

  typedef enum int unsigned {
    BurstNone       = 0,
    BurstSingle     = 1,
    BurstWriteFirst = 2,
    BurstWriteMid   = 3,
    BurstWriteLast  = 4,
    BurstReadFirst  = 5,
    BurstReadMid    = 6,
    BurstAddrOnly   = 7   // AW or AR taken, no data beat yet: no bin
  } burst_e;

  // The simulator also declares each covergroup's sample arguments in the enclosing class.
  /* verilator lint_off VARHIDDEN */
  covergroup cg_qstate with function sample (int unsigned qs_state);
    cp_state: coverpoint qs_state {
      bins run = {esk_pkg::QRun};
      bins request = {esk_pkg::QRequest};
      bins stopped = {esk_pkg::QStopped};
      bins exit_ = {esk_pkg::QExit};
      bins denied = {esk_pkg::QDenied};
      bins continue_ = {esk_pkg::QContinue};
    }
  endgroup

  covergroup cg_qtrans with function sample (int unsigned qt_code);
    cp_trans: coverpoint qt_code {
      bins run_request = {esk_pkg::QRun * 8 + esk_pkg::QRequest};
      bins request_stopped = {esk_pkg::QRequest * 8 + esk_pkg::QStopped};
      bins request_denied = {esk_pkg::QRequest * 8 + esk_pkg::QDenied};
      bins stopped_exit = {esk_pkg::QStopped * 8 + esk_pkg::QExit};
      bins exit_run = {esk_pkg::QExit * 8 + esk_pkg::QRun};
      bins denied_continue = {esk_pkg::QDenied * 8 + esk_pkg::QContinue};
      bins continue_run = {esk_pkg::QContinue * 8 + esk_pkg::QRun};
    }
  endgroup

  covergroup cg_answer with function sample (bit an_accept, int unsigned an_cause);
    cp_answer: coverpoint an_accept {bins deny = {0}; bins accept = {1};}
    cp_cause: coverpoint an_cause {
      bins none = {esk_pkg::QDenyNone};
      bins edge_ = {esk_pkg::QDenyEdge};
      bins axi_imsic = {esk_pkg::QDenyAxiImsic};
      bins axi_aplic = {esk_pkg::QDenyAxiAplic};
      bins csr = {esk_pkg::QDenyCsr};
      bins wake = {esk_pkg::QDenyWake};
      bins busy = {esk_pkg::QDenyBusy};
      bins late = {esk_pkg::QDenyLate};
    }
    x_answer_cause: cross cp_answer, cp_cause;
  endgroup

  covergroup cg_qactive with function sample (int unsigned qa_state);
    cp_state: coverpoint qa_state {
      bins run = {esk_pkg::QRun};
      bins request = {esk_pkg::QRequest};
      bins stopped = {esk_pkg::QStopped};
      bins other = {esk_pkg::QExit, esk_pkg::QDenied, esk_pkg::QContinue};
    }
  endgroup

  covergroup cg_gate with function sample (int unsigned g_unit, bit g_run);
    cp_unit: coverpoint g_unit {bins bank = {0}; bins notifier = {1}; bins cluster = {2};}
    cp_run: coverpoint g_run;
    x_unit_run: cross cp_unit, cp_run;
  endgroup

  covergroup cg_deep with function sample (
      bit dp_stopped, bit dp_bank, bit dp_notifier, bit dp_cluster
  );
    cp_stopped: coverpoint dp_stopped;
    cp_bank_closed: coverpoint dp_bank;
    cp_notifier_closed: coverpoint dp_notifier;
    cp_cluster_closed: coverpoint dp_cluster;
    x_stopped_bank: cross cp_stopped, cp_bank_closed;
    x_stopped_notifier: cross cp_stopped, cp_notifier_closed;
    x_stopped_cluster: cross cp_stopped, cp_cluster_closed;
  endgroup

  covergroup cg_cluster with function sample (int unsigned cl_event, bit cl_claim);
    cp_event: coverpoint cl_event {bins sleep = {0}; bins wake = {1}; bins power_down = {2};}
    cp_claim: coverpoint cl_claim;
    x_event_claim: cross cp_event, cp_claim;
  endgroup

  // st_cause is the cause read with "denied" set, st_kept the cause read with it clear (after an
  // accept), each NoCause otherwise.
  covergroup cg_status with function sample (
      int unsigned st_state, bit st_denied, int unsigned st_cause, int unsigned st_kept
  );
    cp_state: coverpoint st_state {bins run = {esk_pkg::QRun}; bins denied = {esk_pkg::QDenied};}
    cp_denied: coverpoint st_denied;
    cp_cause: coverpoint st_cause {
      bins edge_ = {esk_pkg::QDenyEdge};
      bins axi_imsic = {esk_pkg::QDenyAxiImsic};
      bins axi_aplic = {esk_pkg::QDenyAxiAplic};
      bins csr = {esk_pkg::QDenyCsr};
      bins wake = {esk_pkg::QDenyWake};
      bins busy = {esk_pkg::QDenyBusy};
      bins late = {esk_pkg::QDenyLate};
    }
    cp_kept: coverpoint st_kept {
      bins none = {esk_pkg::QDenyNone};
      bins edge_ = {esk_pkg::QDenyEdge};
      bins axi_imsic = {esk_pkg::QDenyAxiImsic};
      bins axi_aplic = {esk_pkg::QDenyAxiAplic};
      bins csr = {esk_pkg::QDenyCsr};
      bins wake = {esk_pkg::QDenyWake};
      bins busy = {esk_pkg::QDenyBusy};
      bins late = {esk_pkg::QDenyLate};
    }
  endgroup

  covergroup cg_qreq with function sample (
      int unsigned qr_burst, int unsigned qr_wake, bit qr_accept
  );
    cp_burst: coverpoint qr_burst {
      bins none = {BurstNone};
      bins single = {BurstSingle};
      bins write_first = {BurstWriteFirst};
      bins write_mid = {BurstWriteMid};
      bins write_last = {BurstWriteLast};
      bins read_first = {BurstReadFirst};
      bins read_mid = {BurstReadMid};
    }
    cp_wake: coverpoint qr_wake {bins none = {0}; bins edge_ = {1}; bins msi = {2};}
    cp_answer: coverpoint qr_accept {bins deny = {0}; bins accept = {1};}
    x_burst_wake: cross cp_burst, cp_wake;
    x_wake_answer: cross cp_wake, cp_answer;
  endgroup

  covergroup cg_clstatus with function sample (bit cs_asleep, bit cs_wake, bit cs_pending);
    cp_asleep: coverpoint cs_asleep;
    cp_wake: coverpoint cs_wake;
    cp_pending: coverpoint cs_pending;
    x_asleep_pending: cross cp_asleep, cp_pending;
  endgroup
  /* verilator lint_on VARHIDDEN */

  function new(virtual esk_pwr_if probe_in, int unsigned num_clusters_in,
               int unsigned harts_per_cluster_in);
    probe             = probe_in;
    num_clusters      = num_clusters_in;
    harts_per_cluster = harts_per_cluster_in;
    qstate            = esk_pkg::QRun;
    fabric_stopped    = 1'b0;
    cg_qstate         = new();
    cg_qtrans         = new();
    cg_answer         = new();
    cg_qactive        = new();
    cg_gate           = new();
    cg_deep           = new();
    cg_cluster        = new();
    cg_status         = new();
    cg_clstatus       = new();
    cg_qreq           = new();
    qreq_open         = 1'b0;
    qreq_burst        = BurstNone;
    qreq_edge         = 1'b0;
    qreq_msi          = 1'b0;
    qreq_accept       = 1'b0;
  endfunction

  function void set_ports(esk_axi_monitor imsic_in, esk_axi_monitor aplic_in,
                          esk_model_pkg::esk_aia_model model_in);
    imsic_mon = imsic_in;
    aplic_mon = aplic_in;
    model     = model_in;
  endfunction

  // The class of one outstanding transaction: len is its AxLEN, k the data beats seen so far.
  static function int unsigned beat_class(bit write, int unsigned len, int unsigned k);
    if (len == 0) return write ? BurstSingle : BurstNone;
    if (k == 0) return BurstAddrOnly;
    if (k == 1) return write ? BurstWriteFirst : BurstReadFirst;
    if (k <= len) return write ? BurstWriteMid : BurstReadMid;
    return BurstWriteLast;
  endfunction

  // Which class wins when several transactions are outstanding: a burst over single beats,
  // a burst with data beats over one without.
  static function int unsigned beat_rank(int unsigned c);
    case (c)
      BurstNone:     return 0;
      BurstSingle:   return 1;
      BurstAddrOnly: return 2;
      default:       return 3;
    endcase
  endfunction

  // The beat of the burst outstanding at the two subordinate ports (the first one found of the
  // highest rank).
  function int unsigned burst_class();
    int unsigned    c;
    int unsigned    t;
    esk_axi_monitor mons[2];
    c       = BurstNone;
    mons[0] = imsic_mon;
    mons[1] = aplic_mon;
    foreach (mons[m]) begin
      if (mons[m] == null) continue;
      foreach (mons[m].wr_aw[i]) begin
        t = beat_class(1'b1, 32'(mons[m].wr_aw[i].len), mons[m].wr_beats[i]);
        if (beat_rank(t) > beat_rank(c)) c = t;
      end
      foreach (mons[m].rd_ar[i]) begin
        t = beat_class(1'b0, 32'(mons[m].rd_ar[i].len), mons[m].rd_beats[i]);
        if (beat_rank(t) > beat_rank(c)) c = t;
      end
    end
    return c;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  virtual function void wire_change(int unsigned src, bit level);
    if (qreq_open) qreq_edge = 1'b1;
  endfunction

  virtual function void axi_write_beat(esk_axi_port_e port, esk_pkg::axi_ax_chan_t aw,
                                       int unsigned n, esk_pkg::axi_w_chan_t w);
    int unsigned hart;
    int unsigned file;
    if (!qreq_open || port != PortImsic || model == null) return;
    if (model.map.decode(
            esk_model_pkg::beat_addr(aw.addr, aw.burst, 32'(aw.len), 32'(aw.size), n), hart, file
        ) != esk_model_pkg::ApFile) begin
      return;
    end
    if (probe.asleep[hart/harts_per_cluster] === 1'b1) qreq_msi = 1'b1;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int unsigned NoCause = 16;

  function void sample_status(int unsigned state, bit denied, int unsigned cause);
    cg_status.sample(state, denied, denied ? cause : NoCause, denied ? NoCause : cause);
  endfunction

  function void sample_clstatus(bit asleep, bit wake, bit pending);
    cg_clstatus.sample(asleep, wake, pending);
  endfunction

  function void set_csr(esk_csr_agent agents[]);
    csr = agents;
  endfunction

  function bit cluster_gate_closed();
    for (int unsigned c = 0; c < num_clusters; c++) begin
      if (probe.cluster_en[c] !== 1'b1) return 1'b1;
    end
    return 1'b0;
  endfunction

  function void sample_transition(int unsigned from, int unsigned to);
    qstate = to;
    if (from == esk_pkg::QRun && to == esk_pkg::QRequest) begin
      qreq_open   = 1'b1;
      qreq_burst  = burst_class();
      qreq_edge   = 1'b0;
      qreq_msi    = 1'b0;
      qreq_accept = 1'b0;
    end
    if (to == esk_pkg::QStopped) qreq_accept = 1'b1;
    if (to == esk_pkg::QRun && qreq_open) begin
      cg_qreq.sample(qreq_burst, qreq_edge ? 1 : qreq_msi ? 2 : 0, qreq_accept);
      qreq_open = 1'b0;
    end
    cg_qstate.sample(to);
    cg_qtrans.sample(from * 8 + to);
    if (to == esk_pkg::QStopped) begin
      cg_answer.sample(1'b1, esk_pkg::QDenyNone);
      cg_deep.sample(fabric_stopped, probe.bank_en !== 1'b1, probe.notifier_en !== 1'b1,
                     cluster_gate_closed());
    end
    if (to == esk_pkg::QDenied) cg_answer.sample(1'b0, 32'(probe.cause));
  endfunction

  function void sample_qactive(int unsigned state);
    cg_qactive.sample(state);
  endfunction

  function void sample_cluster(cl_event_e ev, bit claim);
    cg_cluster.sample(ev, claim);
  endfunction

  // A claim (topei write) of a hart of cluster c is between its request and its response.
  function bit claim_in_flight(int unsigned c);
    for (int unsigned h = c * harts_per_cluster; h < (c + 1) * harts_per_cluster; h++) begin
      if (h < csr.size() && csr[h].mon.outstanding &&
          csr[h].mon.req_q.csr == esk_pkg::CsrRegTopei &&
          csr[h].mon.req_q.op != esk_pkg::CsrOpRead) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task start();
    fork
      run();
    join_none
  endtask

  // Gate closings and ASLEEP rises, at the block's fabric clock.
  task run();
    logic                         bank_q;
    logic                         notifier_q;
    logic [esk_pkg::MaxHarts-1:0] cluster_q;
    logic [esk_pkg::MaxHarts-1:0] asleep_q;
    bank_q     = 1'b1;
    notifier_q = 1'b1;
    cluster_q  = '1;
    asleep_q   = '0;
    forever begin
      @(posedge probe.clk_i);
      if (bank_q === 1'b1 && probe.bank_en === 1'b0) cg_gate.sample(0, qstate == esk_pkg::QRun);
      if (notifier_q === 1'b1 && probe.notifier_en === 1'b0) begin
        cg_gate.sample(1, qstate == esk_pkg::QRun);
      end
      for (int unsigned c = 0; c < num_clusters; c++) begin
        if (cluster_q[c] === 1'b1 && probe.cluster_en[c] === 1'b0) begin
          cg_gate.sample(2, qstate == esk_pkg::QRun);
        end
        if (asleep_q[c] === 1'b0 && probe.asleep[c] === 1'b1) begin
          cg_cluster.sample(ClSleep, claim_in_flight(c));
        end
      end
      bank_q     = probe.bank_en;
      notifier_q = probe.notifier_en;
      cluster_q  = probe.cluster_en;
      asleep_q   = probe.asleep;
    end
  endtask

endclass
