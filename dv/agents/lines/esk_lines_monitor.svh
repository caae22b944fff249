// esk_lines_monitor: monitor of the interrupt outputs of every hart.
//
// Function: one process per hart samples meip, seip, geip and sgeip at each rising edge of the
// hart's cluster clock while the cluster is out of reset and reports them to the subscribers
// (line_sample), which check them against the reference model's lines with a latency bound. A
// value that is unknown out of reset is a protocol error. The assertion of the cluster's reset
// and its release (at the first rising edge with the reset high) are reported (lines_reset).
// Timing: the sample is the value of the cycle that ends at the edge.
class esk_lines_monitor;

  virtual esk_lines_if vifs      [];
  int unsigned         num_harts;
  esk_dv_subscriber    subs      [$ ];

  function new(int unsigned num_harts_in);
    num_harts = num_harts_in;
    vifs      = new[num_harts_in];
  endfunction

  function void set_vif(int unsigned hart, virtual esk_lines_if vif);
    vifs[hart] = vif;
  endfunction

  function void add_subscriber(esk_dv_subscriber s);
    subs.push_back(s);
  endfunction

  task start();
    for (int unsigned h = 0; h < num_harts; h++) begin
      fork
        automatic int unsigned hh = h;
        run(hh);
      join_none
    end
  endtask

  task run(int unsigned hart);
    virtual esk_lines_if vif;
    bit                  in_reset;
    vif      = vifs[hart];
    in_reset = 1'b0;
    forever begin
      @(posedge vif.clk_i or negedge vif.rst_ni);
      if (vif.rst_ni !== 1'b1) begin
        if (!in_reset) foreach (subs[k]) subs[k].lines_reset(hart, 1'b1);
        in_reset = 1'b1;
        continue;
      end
      if (vif.clk_i !== 1'b1) continue;
      if (in_reset) foreach (subs[k]) subs[k].lines_reset(hart, 1'b0);
      in_reset = 1'b0;
      begin
        if ($isunknown({vif.meip, vif.seip, vif.sgeip, vif.geip})) begin
          foreach (subs[k]) begin
            subs[k].protocol_error($sformatf("lines%0d", hart), $sformatf(
                                   "unknown line: meip %b seip %b geip %b sgeip %b",
                                   vif.meip,
                                   vif.seip,
                                   vif.geip,
                                   vif.sgeip
                                   ));
          end
        end else begin
          foreach (subs[k]) subs[k].line_sample(hart, vif.meip, vif.seip, vif.geip, vif.sgeip);
        end
      end
    end
  endtask

endclass
