`default_nettype none
// esk_csr_quiesce: quiesce sequence of one cluster's CSR crossings and engines.
//
// Function: on req_i the engines are held (hold_o: no new access is taken from the crossings);
// when every engine of the cluster is idle (every access in the fabric has finished), the
// crossing reset is asserted (xing_rst_o, both halves at once, asynchronously; a request waiting
// in a crossing is discarded without effect); when the reset has been seen in the fabric clock
// (xing_down_i) and every engine is idle again (each owed claim has been rolled back by a Set
// of its bit in the file bank), ack_o rises. On req_i low the reset is released; ack_o falls
// when the fabric halves (xing_up_i) and the hart halves (port_up_i, which needs the hart clock)
// have left reset.
// Latency: from req_i to ack_o: the drain, then two or three cycles for the reset to be seen,
// then the rollbacks (each one bank operation through the bank's CSR port). ack_o is registered.
// Handshakes: four-phase req_i / ack_o; req_i may fall only after ack_o has risen.
module esk_csr_quiesce #(
    parameter int unsigned NumEngines = 8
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
    output logic                  xing_rst_o
);

  typedef enum logic [2:0] {
    QsRun,     // accesses flow
    QsDrain,   // engines held, accesses in the fabric finishing
    QsReset,   // crossing reset asserted, waiting for it to be seen and for the rollbacks
    QsAck,     // acknowledged: drained, rolled back, held in reset
    QsRelease  // reset released, waiting for both halves to leave it
  } qs_state_e;

  qs_state_e state_d;
  qs_state_e state_q;
  logic      all_idle;
  logic      none_owed;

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

  // The crossing reset drives asynchronous resets: it comes from a flop of its own, never from
  // a decode of the state bits, which could glitch while the state changes.
  logic xing_rst_d;
  logic xing_rst_q;
  assign xing_rst_d = (state_d == QsReset) || (state_d == QsAck);

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_state_reg
    if (!rst_ni) begin
      state_q    <= QsRun;
      xing_rst_q <= 1'b0;
    end else begin
      state_q    <= state_d;
      xing_rst_q <= xing_rst_d;
    end
  end

  assign hold_o     = state_q != QsRun;
  assign xing_rst_o = xing_rst_q;
  assign ack_o      = (state_q == QsAck) || (state_q == QsRelease);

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
  a_known_after_reset :
  assert property (!$isunknown({hold_o, xing_rst_o, ack_o, state_q}));
`endif

endmodule
`default_nettype wire
