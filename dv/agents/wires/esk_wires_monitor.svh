// esk_wires_monitor: monitor of the wired interrupt sources.
//
// Function: samples every source at each rising edge of the fabric clock, where the block's
// first synchronizer flop samples it, and reports each change of level to the subscribers as
// wire_change(source, level), lowest source first. The first sample is compared with all-low,
// the inputs' level in the reference model after its construction.
// Timing: the sample is the value of the cycle that ends at the edge (changes made at the same
// edge with nonblocking assignments appear one edge later, as in the synchronizer).
class esk_wires_monitor;

  virtual esk_wires_if                           vif;
  int unsigned                                   num_src;
  esk_dv_subscriber                              subs    [$];
  logic                [esk_pkg::MaxSources-1:0] last;

  function new(virtual esk_wires_if vif_in, int unsigned num_src_in);
    vif     = vif_in;
    num_src = num_src_in;
    last    = '0;
  endfunction

  function void add_subscriber(esk_dv_subscriber s);
    subs.push_back(s);
  endfunction

  task start();
    fork
      run();
    join_none
  endtask

  task run();
    logic [esk_pkg::MaxSources-1:0] now;
    forever begin
      @(posedge vif.clk_fabric_i);
      now = vif.irq;
      if (now !== last) begin
        for (int unsigned k = 0; k < num_src; k++) begin
          if (now[k] !== last[k]) begin
            if ($isunknown(now[k])) begin
              foreach (subs[s])
              subs[s].protocol_error("wires", $sformatf("source %0d unknown", k + 1));
            end else begin
              foreach (subs[s]) subs[s].wire_change(k + 1, now[k]);
            end
          end
        end
        last = now;
      end
    end
  endtask

endclass
