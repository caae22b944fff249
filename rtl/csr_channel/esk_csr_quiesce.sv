`default_nettype none
// esk_csr_quiesce: quiesce sequence of one cluster's CSR crossings and engines.
//
// Function: on req_i the engines are held (hold_o: no new access is taken from the crossings);
// when every engine of the cluster is idle (every access in the fabric has finished), stop_o
// closes the hart ports (no answer can be taken from the hart edge that sees it); once the port
// enable is seen low (port_up_i) or after StopTimeout cycles, and SettleCycles more for the last
// take to be confirmed, the owed state is final and the crossing reset is asserted (xing_rst_o,
// both halves at once, asynchronously; a request waiting in a crossing is discarded without
// effect); when the reset has been seen (xing_down_i) and every engine is idle again (each owed
// claim rolled back by a Set of its bit in the file bank), ack_o rises. On req_i low the reset
// and the stop are released; ack_o falls when the fabric halves (xing_up_i) and the hart halves
// (port_up_i, which needs the hart clock) have left reset.
// Latency: from req_i to ack_o: the drain, the stop (about 4 hart and 3 fabric cycles), the
// settle, two or three cycles for the reset to be seen, the rollbacks. ack_o is a flop of its
// own (it crosses into the always-on clock), set in the cycle the state enters QsAck.
// Handshakes: four-phase req_i / ack_o; req_i may fall only after ack_o has risen.
module esk_csr_quiesce #(
    parameter int unsigned NumEngines   = 8,
    // Fabric cycles the stop waits for the port to close (a stopped hart clock never closes it)
    parameter int unsigned StopTimeout  = 128,
    // Fabric cycles from the port's closing to the crossing reset
    parameter int unsigned SettleCycles = 4
) (
    input  logic                  clk_i,
    // Also read by the assertions' disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Quiesce request and acknowledge (power controller, fabric clock)
    input  logic                  req_i,
    output logic                  ack_o,
    // State of the cluster's engines and crossings
    input  logic [NumEngines-1:0] eng_idle_i,
    input  logic [NumEngines-1:0] eng_owed_i,
    input  logic                  xing_down_i,
    input  logic                  xing_up_i,
    input  logic                  port_up_i,
    // Controls
    output logic                  hold_o,
    output logic                  stop_o,
    output logic                  xing_rst_o
);

  localparam int unsigned CntW = $clog2(StopTimeout);

  typedef enum logic [2:0] {
    QsRun,     // accesses flow
    QsDrain,   // engines held, accesses in the fabric finishing
    QsStop,    // hart ports closing: waiting for the port enable to be seen low
    QsSettle,  // the last take being confirmed, the owed state becoming final
    QsReset,   // crossing reset asserted, waiting for it to be seen and for the rollbacks
    QsAck,     // acknowledged: drained, rolled back, held in reset
    QsRelease  // reset released, waiting for both halves to leave it
  } qs_state_e;

  qs_state_e            state_d;
  qs_state_e            state_q;
  logic                 all_idle;
  logic                 none_owed;
  logic      [CntW-1:0] cnt_d;
  logic      [CntW-1:0] cnt_q;
  logic                 stop_done;
  logic                 settle_done;

  assign all_idle  = &eng_idle_i;
  // An owed answer becomes a due rollback in the cycle after the reset is seen: until then the
  // engine still reads idle, so the acknowledge also waits for no answer to be owed.
  assign none_owed = ~|eng_owed_i;

  always_comb begin : p_state_next
    state_d = state_q;
    unique case (state_q)
      QsRun: begin
        if (req_i) begin
          state_d = QsDrain;
        end
      end
      QsDrain: begin
        if (all_idle) begin
          state_d = QsStop;
        end
      end
      QsStop: begin
        if (stop_done) begin
          state_d = QsSettle;
        end
      end
      QsSettle: begin
        if (settle_done) begin
          state_d = QsReset;
        end
      end
      QsReset: begin
        if (xing_down_i && all_idle && none_owed) begin
          state_d = QsAck;
        end
      end
      QsAck: begin
        if (!req_i) begin
          state_d = QsRelease;
        end
      end
      QsRelease: begin
        if (xing_up_i && port_up_i && !xing_down_i) begin
          state_d = QsRun;
        end
      end
      default: begin
        state_d = QsRun;
      end
    endcase
  end

  // Cycles in QsStop and in QsSettle, from zero at each state's entry.
  always_comb begin : p_cnt_next
    stop_done   = !port_up_i || (cnt_q == CntW'(StopTimeout - 1));
    settle_done = cnt_q == CntW'(SettleCycles - 1);
    cnt_d       = '0;
    if ((state_q == QsStop && !stop_done) || (state_q == QsSettle && !settle_done)) begin
      cnt_d = cnt_q + CntW'(1);
    end
  end

  // The crossing reset drives asynchronous resets, the stop crosses into the hart clock and the
  // acknowledge into the always-on clock: each comes from a flop of its own, never from a decode
  // of the state bits, which could glitch while the state changes (QsSettle to QsReset changes
  // all three bits, and a decode of QsAck or QsRelease could pulse on the way). The stop stays
  // high until the reset is released.
  logic xing_rst_d;
  logic xing_rst_q;
  logic stop_d;
  logic stop_q;
  logic ack_d;
  logic ack_q;
  assign xing_rst_d = (state_d == QsReset) || (state_d == QsAck);
  assign stop_d     = (state_d == QsStop) || (state_d == QsSettle) || xing_rst_d;
  assign ack_d      = (state_d == QsAck) || (state_d == QsRelease);

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_state_reg
    if (!rst_ni) begin
      state_q    <= QsRun;
      xing_rst_q <= 1'b0;
      stop_q     <= 1'b0;
      ack_q      <= 1'b0;
      cnt_q      <= '0;
    end else begin
      state_q    <= state_d;
      xing_rst_q <= xing_rst_d;
      stop_q     <= stop_d;
      ack_q      <= ack_d;
      cnt_q      <= cnt_d;
    end
  end

  assign hold_o     = state_q != QsRun;
  assign stop_o     = stop_q;
  assign xing_rst_o = xing_rst_q;
  assign ack_o      = ack_q;

  initial begin : p_param_check
    if (SettleCycles < 4) begin
      $fatal(1, "esk_csr_quiesce %m: SettleCycles must be at least 4 (take confirmation)");
    end
    if (StopTimeout <= SettleCycles || (StopTimeout & (StopTimeout - 1)) != 0) begin
      $fatal(1, "esk_csr_quiesce %m: StopTimeout must be a power of two above SettleCycles");
    end
  end

`ifndef SYNTHESIS
  default clocking cb_assert @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Four-phase order on the power controller's side.
  a_req_falls_after_ack :
  assert property (!req_i && $past(req_i) |-> $past(ack_o));
  a_ack_after_req :
  assert property ($rose(ack_o) |-> $past(req_i));
  // Acknowledged only with the crossings in reset and every engine idle.
  a_ack_quiet :
  assert property (state_q == QsAck |-> xing_rst_o && xing_down_i && all_idle && none_owed);
  // The crossing reset only after the stop, and SettleCycles after the port closed or the
  // timeout: the owed state is final when the reset clears the toggles.
  a_reset_after_stop :
  assert property ($rose(xing_rst_o) |-> $past(stop_o && state_q == QsSettle && settle_done));
  a_stop_with_reset :
  assert property (xing_rst_o |-> stop_o);
  // Bounded stop: QsStop is left at the latest when its counter reaches StopTimeout - 1.
  a_stop_bounded :
  assert property (state_q == QsStop && cnt_q == CntW'(StopTimeout - 1) |=> state_q == QsSettle);
  // The acknowledge flop follows the state one for one (same cycle as a decode of state_q).
  a_ack_is_state :
  assert property (ack_o == (state_q == QsAck || state_q == QsRelease));
  a_known_after_reset :
  assert property (!$isunknown({hold_o, stop_o, xing_rst_o, ack_o, state_q}));
`endif

endmodule
`default_nettype wire
