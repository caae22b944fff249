// esk_qch_monitor: monitor of the block's Q-channel (esk_qch_if).
//
// Function: decodes the interface state from QREQn, QACCEPTn and QDENY ("AMBA Low Power
// Interface Specification", chapter "Q-Channel": Q_RUN 1/1/0, Q_REQUEST 0/1/0, Q_STOPPED 0/0/0,
// Q_EXIT 1/0/0, Q_DENIED 0/1/1, Q_CONTINUE 1/1/1), checks every change against the legal
// transitions of that chapter (and that QACCEPTn low with QDENY high never occurs), and reports
// a broken rule to the subscribers as protocol_error. It counts the transitions, accepts and
// denies, keeps the time of entry of the present state and the always-on cycle count, and
// passes each transition and each rise of QACTIVE to the power coverage collector.
// Timing: a change of any of the three signals is decoded 1 ps later, so that changes made in
// one time step form one transition; the always-on cycle count increments at every rising edge
// of clk_aon_i after the always-on reset.
class esk_qch_monitor;

  localparam int unsigned NumStates = 6;
  localparam int unsigned StIllegal = 7;

  virtual esk_qch_if vif;
  esk_dv_subscriber subs[$];
  esk_pwr_coverage cov;
  int unsigned state;
  longint unsigned state_time;  // entry time of state (ps)
  longint unsigned aon_cycles;
  int unsigned trans[NumStates][NumStates];
  int unsigned accepts;
  int unsigned denies;
  int unsigned errors;
  longint unsigned qactive_rise_cycle;  // always-on cycle of the last QACTIVE rise

  function new(virtual esk_qch_if vif_in);
    vif   = vif_in;
    state = esk_pkg::QRun;
    foreach (trans[i, j]) trans[i][j] = 0;
    accepts            = 0;
    denies             = 0;
    errors             = 0;
    aon_cycles         = 0;
    state_time         = 0;
    qactive_rise_cycle = 0;
  endfunction

  function void add_subscriber(esk_dv_subscriber s);
    subs.push_back(s);
  endfunction

  function void set_coverage(esk_pwr_coverage c);
    cov = c;
  endfunction

  static function int unsigned decode(logic qreqn, logic qacceptn, logic qdeny);
    case ({
      qreqn, qacceptn, qdeny
    })
      3'b110:  return esk_pkg::QRun;
      3'b010:  return esk_pkg::QRequest;
      3'b000:  return esk_pkg::QStopped;
      3'b100:  return esk_pkg::QExit;
      3'b011:  return esk_pkg::QDenied;
      3'b111:  return esk_pkg::QContinue;
      default: return StIllegal;
    endcase
  endfunction

  static function string state_name(int unsigned s);
    case (s)
      esk_pkg::QRun:      return "Q_RUN";
      esk_pkg::QRequest:  return "Q_REQUEST";
      esk_pkg::QStopped:  return "Q_STOPPED";
      esk_pkg::QExit:     return "Q_EXIT";
      esk_pkg::QDenied:   return "Q_DENIED";
      esk_pkg::QContinue: return "Q_CONTINUE";
      default:            return "illegal";
    endcase
  endfunction

  // The transitions of the Q-channel state diagram.
  static function bit legal(int unsigned from, int unsigned to);
    case (from)
      esk_pkg::QRun:      return to == esk_pkg::QRequest;
      esk_pkg::QRequest:  return to == esk_pkg::QStopped || to == esk_pkg::QDenied;
      esk_pkg::QStopped:  return to == esk_pkg::QExit;
      esk_pkg::QExit:     return to == esk_pkg::QRun;
      esk_pkg::QDenied:   return to == esk_pkg::QContinue;
      esk_pkg::QContinue: return to == esk_pkg::QRun;
      default:            return 1'b0;
    endcase
  endfunction

  function void error(string what);
    errors++;
    foreach (subs[s]) subs[s].protocol_error("Q-channel", what);
  endfunction

  task start();
    fork
      run_state();
      run_cycles();
    join_none
  endtask

  task run_cycles();
    logic qactive_last;
    qactive_last = 1'b0;
    forever begin
      @(posedge vif.clk_aon_i);
      if (vif.rst_aon_ni !== 1'b1) continue;
      aon_cycles++;
      if ($isunknown({vif.qacceptn, vif.qdeny, vif.qactive})) begin
        error("an output of the device is unknown after reset");
      end
      if (vif.qactive === 1'b1 && !qactive_last) begin
        qactive_rise_cycle = aon_cycles;
        if (cov != null) cov.sample_qactive(state);
      end
      qactive_last = (vif.qactive === 1'b1);
    end
  endtask

  task run_state();
    int unsigned next;
    forever begin
      @(vif.qreqn or vif.qacceptn or vif.qdeny);
      #1;
      if (vif.rst_aon_ni !== 1'b1) begin
        state      = esk_pkg::QRun;
        state_time = longint'($time);
        continue;
      end
      next = decode(vif.qreqn, vif.qacceptn, vif.qdeny);
      if (next == state) continue;
      if (next == StIllegal) begin
        error($sformatf(
              "QREQn %0b QACCEPTn %0b QDENY %0b is no state (from %s)",
              vif.qreqn,
              vif.qacceptn,
              vif.qdeny,
              state_name(
                  state
              )
              ));
        continue;
      end
      if (!legal(state, next)) begin
        error($sformatf("%s to %s is no transition", state_name(state), state_name(next)));
      end else begin
        trans[state][next]++;
        if (next == esk_pkg::QStopped) accepts++;
        if (next == esk_pkg::QDenied) denies++;
        if (cov != null) cov.sample_transition(state, next);
      end
      state      = next;
      state_time = longint'($time);
    end
  endtask

endclass
