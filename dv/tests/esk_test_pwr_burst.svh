// esk_test_pwr_burst: QREQn falling in each beat of a multi-beat APLIC burst and of a stream of
// MSIs, on both configurations.
//
// Stimulus: for beat n = 0..Beats-1 of each of: an 8-beat INCR write burst to the root's target
// array (64-bit beats, two targets each), an 8-beat INCR read burst of the same registers, and
// a stream of 8 single-beat MSIs (seteipnum_le, random identities) to hart 0's supervisor file,
// all queued at once: QREQn falls 100 ps after the fabric edge at which beat n (W beat, R beat,
// or the n-th MSI's AW) was handshaken at the port. Each answer is left again, the fabric clock
// stopped for a while after an accept.
// Checks: each request is answered legally (monitor, bound checker: no AW or AR handshake in
// Q_STOPPED); nothing is cut: when the request is accepted, the whole burst or stream has been
// answered (its last B or R handshake) before QACCEPTn fell (architecture specification, "Power
// states": a request in progress completes before the accept or ends in a deny); every B and R
// and every MSI's effect against the reference model (the lines, and the claims at the end).
class esk_test_pwr_burst extends esk_test_pwr_base;

  localparam int unsigned Beats = 8;

  typedef enum int unsigned {
    KindWrite  = 0,
    KindRead   = 1,
    KindStream = 2
  } kind_e;

  function new(esk_env env_in);
    super.new(env_in, "pwr_burst");
    claim(ChkAxiB);
    claim(ChkAxiR);
    claim(ChkCsr);
    claim(ChkLine);
  endfunction

  static function string kind_name(kind_e k);
    case (k)
      KindWrite: return "APLIC write burst";
      KindRead:  return "APLIC read burst";
      default:   return "MSI stream";
    endcase
  endfunction

  // Waits until beat n of the kind has been handshaken at its port.
  task wait_beat(kind_e k, int unsigned n);
    int unsigned seen;
    seen = 0;
    forever begin
      @(posedge env.aplic_vif.clk_i);
      case (k)
        KindWrite: if (env.aplic_vif.req.w_valid && env.aplic_vif.rsp.w_ready) seen++;
        KindRead:  if (env.aplic_vif.rsp.r_valid && env.aplic_vif.req.r_ready) seen++;
        default:   if (env.imsic_vif.req.aw_valid && env.imsic_vif.rsp.aw_ready) seen++;
      endcase
      if (seen > n) return;
    end
  endtask

  task one(kind_e k, int unsigned n, output bit denied);
    esk_axi_item        items    [$];
    esk_axi_item        it;
    bit                 accepted;
    bit                 all_done;
    logic        [63:0] data;
    case (k)
      KindWrite: begin
        it = esk_axi_item::new_write(env.rand_id(), env.aplic_addr(0, OffTarget), 8'(Beats - 1),
                                     3'd3, esk_pkg::AxiBurstIncr);
        for (int unsigned b = 0; b < Beats; b++) begin
          data = {msi_target(0, 0, rand_id()), msi_target(0, 0, rand_id())};
          it.data.push_back(data);
          it.strb.push_back(8'hFF);
        end
        items.push_back(it);
      end
      KindRead: begin
        items.push_back(
            esk_axi_item::new_read(
            env.rand_id(), env.aplic_addr(0, OffTarget), 8'(Beats - 1), 3'd3, esk_pkg::AxiBurstIncr
            ));
      end
      default: begin
        for (int unsigned b = 0; b < Beats; b++) begin
          items.push_back(
              esk_axi_item::new_write1(
              env.rand_id(), env.file_addr(0, esk_pkg::FileS), 3'd2, {32'd0, 32'(rand_id())}, 8'h0F
              ));
        end
      end
    endcase
    foreach (items[i]) env.axi_send((k == KindStream) ? PortImsic : PortAplic, items[i]);
    wait_beat(k, n);
    #100;
    env.qch.drv.request_at(1 + rnd(int'(env.aon_ps) - 2), accepted);
    denied = !accepted;
    if (accepted) begin
      all_done = 1'b1;
      foreach (items[i]) if (!items[i].done) all_done = 1'b0;
      check(all_done, $sformatf(
            "accepted with the %s still in progress (QREQn in beat %0d)", kind_name(k), n));
      stop_fabric();
      wait_aon(1 + rnd(10));
    end
    leave();
    foreach (items[i]) while (!items[i].done) env.wait_fabric(1);
    env.wait_quiet();
    env.check_lines();
  endtask

  virtual task body();
    bit          denied;
    int unsigned n_deny;
    // Sources 1..16 active so that their targets are stored; the root in MSI mode, IE off.
    env.msiaddr_own();
    domaincfg(0, 1'b0, 1'b1);
    for (int unsigned s = 1; s <= 16 && s <= cfg.NumSources; s++) begin
      env.aplic_write(0, OffSourcecfg + 4 * (s - 1), 32'(esk_pkg::SmDetached));
    end
    open_file(0, esk_pkg::FileS, 1);
    enable_all_ids(0, esk_pkg::FileS);
    env.wait_quiet();
    wait_qactive_low();
    for (int unsigned k = 0; k < 3; k++) begin
      n_deny = 0;
      for (int unsigned n = 0; n < Beats; n++) begin
        one(kind_e'(k), n, denied);
        if (denied) n_deny++;
        wait_qactive_low();
      end
      $display("[%0t ps] %s: %0d of %0d requests denied", $time, kind_name(kind_e'(k)), n_deny,
               Beats);
    end
    env.claim_all(0, esk_pkg::FileS);
    env.wait_quiet();
  endtask

endclass
