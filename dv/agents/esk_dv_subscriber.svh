// esk_dv_subscriber: the receiving end of every monitor of the environment.
//
// Function: the monitors of the AXI ports, the CSR ports, the wired inputs and the interrupt
// lines call these methods for every observed event; the scoreboard and the coverage collector
// extend this class and override the methods they need. The defaults do nothing.
// Timing: each method is called in the clock edge at which the event happened (the handshake
// edge, or the edge at which a sampled value changed), before any later edge.
// Events:
//   axi_write_beat  a write data beat n of the burst whose AW is aw, once both the AW and that W
//                   beat have been handshaken (at the later of the two handshakes);
//   axi_write_resp  the B handshake of the write aw;
//   axi_read_addr   the AR handshake;
//   axi_read_beat   the R handshake of beat n of the read ar;
//   csr_req/csr_rsp the request and response handshakes of a hart's CSR port;
//   wire_change     the wired input of source src (1..NumSources) has the new level at this
//                   fabric clock edge, where the block's first synchronizer flop samples it;
//   line_sample     the interrupt lines of a hart at a rising edge of its cluster clock;
//   lines_reset     the cluster reset of a hart asserted (in_reset 1), or released at this
//                   rising edge of its cluster clock, before that edge's line_sample (0);
//   wake_level      the wake request of a cluster at a rising edge of the always-on clock;
//   protocol_error  a monitor saw a handshake rule broken.
// The default bodies use none of their arguments.
/* verilator lint_off UNUSEDSIGNAL */
virtual class esk_dv_subscriber;

  virtual function void axi_write_beat(esk_axi_port_e port, esk_pkg::axi_ax_chan_t aw,
                                       int unsigned n, esk_pkg::axi_w_chan_t w);
  endfunction

  virtual function void axi_write_resp(esk_axi_port_e port, esk_pkg::axi_ax_chan_t aw,
                                       esk_pkg::axi_b_chan_t b);
  endfunction

  virtual function void axi_read_addr(esk_axi_port_e port, esk_pkg::axi_ax_chan_t ar);
  endfunction

  virtual function void axi_read_beat(esk_axi_port_e port, esk_pkg::axi_ax_chan_t ar,
                                      int unsigned n, esk_pkg::axi_r_chan_t r);
  endfunction

  virtual function void csr_req(int unsigned hart, esk_pkg::csr_req_t req);
  endfunction

  virtual function void csr_rsp(int unsigned hart, esk_pkg::csr_rsp_t rsp);
  endfunction

  virtual function void wire_change(int unsigned src, bit level);
  endfunction

  virtual function void line_sample(int unsigned hart, bit meip, bit seip,
                                    logic [esk_pkg::MaxGuests-1:0] geip, bit sgeip);
  endfunction

  virtual function void lines_reset(int unsigned hart, bit in_reset);
  endfunction

  virtual function void wake_level(int unsigned cluster, bit wake_req);
  endfunction

  virtual function void protocol_error(string where, string what);
  endfunction

endclass
/* verilator lint_on UNUSEDSIGNAL */
