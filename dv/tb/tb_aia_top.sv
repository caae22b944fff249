`default_nettype none
// tb_aia_top: the top-level testbench of esk_aia_top.
//
// Function: clocks, resets, the design with every port connected by name, the agents'
// interfaces, a cycle watchdog, and the test named by +TEST=<name> (esk_dv_test_pkg) run on the
// environment of esk_dv_pkg, which checks the design against the reference model.
// Clocks: fabric 2.0 ns; each cluster's hart clock picked by the seed among 1.53, 1.79, 2.22,
// 2.73, 3.31 and 4.47 ns (+hart_period_ps=<n> sets it) with a random phase per cluster;
// always-on 10 ns with a random phase.
// Resets: asserted (falling) at 1 ps, each released asynchronously at a random time: fabric
// 20..60 ns, each cluster 20..80 ns, always-on 30..100 ns; the environment can assert them again
// under traffic (esk_rst_if, esk_rst_driver).
// Seed: +seed=<n> seeds the random choices (the runner also passes +verilator+seed+<n>).
// Watchdog: the test's limit in fabric cycles (+watchdog_cycles=<n> overrides it); reaching it
// fails the test.
// Result: the last line is PASS, or FAIL: reason with a non-zero exit ($fatal).
// Power: the Q-channel agent drives qreqn_i and the wake responder wake_ack_i; the clock
// controller (esk_clk_if) stops the block's fabric clock (in Q_STOPPED) and each cluster's hart
// clock (a cluster powered down). The AXI ports, the wires and the watchdog run on the
// free-running fabric clock, the block on the gated one (the same edges while it runs). The
// power checkers of dv/assertions are bound to the block and to every clock gate. Scan test
// mode is off.
`include "esk_cfg_default.svh"

module tb_aia_top;

  localparam esk_pkg::esk_cfg_t Cfg = `ESK_DEFAULT_CFG;
  localparam int unsigned NumHarts = Cfg.NumHarts;
  localparam int unsigned NumClusters = Cfg.NumClusters;
  localparam int unsigned HartsPerCluster = Cfg.HartsPerCluster;
  localparam int unsigned NumGuests = Cfg.NumGuests;
  localparam int unsigned NumSources = Cfg.NumSources;
  localparam int unsigned FabricPs = 2000;
  localparam int unsigned AonPs = 10000;
  // Hart periods picked by the seed: none is a ratio of small integers to the fabric period.
  localparam int unsigned NumHartPsChoices = 6;
  localparam int unsigned HartPsChoices[NumHartPsChoices] = '{2220, 1790, 2730, 3310, 4470, 1530};

  // -----------------------------------------------------------------------------------------------
  // Clocks and resets
  // -----------------------------------------------------------------------------------------------
  logic                   clk_fabric_free;  // free-running: ports, wires, watchdog
  logic                   clk_fabric;  // the block's fabric clock (esk_clk_if.fabric_en)
  logic                   clk_aon;
  logic [NumClusters-1:0] clk_hart;
  logic                   rst_fabric_n;
  logic                   rst_aon_n;
  logic [NumClusters-1:0] rst_hart_n;
  // Power-on resets; the block's resets add the environment's requests (esk_rst_if).
  logic                   por_fabric_n;
  logic                   por_aon_n;
  logic [NumClusters-1:0] por_hart_n;

  esk_rst_if i_rst_if ();
  esk_clk_if i_clk_if ();

  initial begin : p_clk_if_init
    i_clk_if.fabric_en = 1'b1;
    i_clk_if.hart_en   = '1;
  end

  initial begin : p_rst_if_init
    i_rst_if.fabric_n = 1'b1;
    i_rst_if.aon_n    = 1'b1;
    i_rst_if.hart_n   = '1;
  end

  assign rst_fabric_n = por_fabric_n & i_rst_if.fabric_n;
  assign rst_aon_n    = por_aon_n & i_rst_if.aon_n;
  assign rst_hart_n   = por_hart_n & i_rst_if.hart_n[NumClusters-1:0];
  int unsigned hart_ps;

  initial begin : p_hart_period
    int unsigned seed0;
    // Without +hart_period_ps the seed picks one of several periods unrelated to the fabric's.
    if (!$value$plusargs("hart_period_ps=%d", hart_ps)) begin
      if (!$value$plusargs("seed=%d", seed0)) seed0 = 1;
      hart_ps = HartPsChoices[seed0%NumHartPsChoices];
    end
    if (hart_ps < 2) begin
      $display("FAIL: +hart_period_ps=%0d is too small", hart_ps);
      $fatal(1, "FAIL");
    end
  end

  // The block's clock follows the free-running one while its enable, taken while both are low,
  // is high: it stops and starts with whole pulses.
  initial begin : p_clk_fabric
    clk_fabric_free = 1'b0;
    clk_fabric      = 1'b0;
    forever begin
      #(FabricPs / 2);
      clk_fabric_free = ~clk_fabric_free;
      clk_fabric      = clk_fabric_free & (i_clk_if.fabric_en !== 1'b0);
    end
  end

  initial begin : p_clk_aon
    clk_aon = 1'b0;
    #(1 + $urandom_range(AonPs - 2));
    forever begin
      #(AonPs / 2);
      clk_aon = ~clk_aon;
    end
  end

  // Each reset falls at 1 ps (an edge, so that asynchronous resets take effect before the first
  // clock edge whatever the flops' random initial state) and rises at a random time.
  initial begin : p_rst_fabric
    por_fabric_n = 1'b1;
    #1;
    por_fabric_n = 1'b0;
    #(20000 + $urandom_range(40000));
    por_fabric_n = 1'b1;
  end

  initial begin : p_rst_aon
    por_aon_n = 1'b1;
    #1;
    por_aon_n = 1'b0;
    #(30000 + $urandom_range(70000));
    por_aon_n = 1'b1;
  end

  for (genvar c = 0; c < NumClusters; c++) begin : gen_cluster
    initial begin : p_clk_hart
      int unsigned hi;
      int unsigned lo;
      clk_hart[c] = 1'b0;
      #1;  // hart_ps is read at time 0
      hi = hart_ps / 2;
      lo = hart_ps - hi;
      #($urandom_range(hart_ps - 1));
      forever begin
        #(lo);
        clk_hart[c] = (i_clk_if.hart_en[c] !== 1'b0);
        #(hi);
        clk_hart[c] = 1'b0;
      end
    end

    initial begin : p_rst_hart
      por_hart_n[c] = 1'b1;
      #1;
      por_hart_n[c] = 1'b0;
      #(20000 + $urandom_range(60000));
      por_hart_n[c] = 1'b1;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Interfaces
  // -----------------------------------------------------------------------------------------------
  esk_axi_if i_imsic_if (
      .clk_i (clk_fabric_free),
      .rst_ni(rst_fabric_n)
  );

  esk_axi_if i_aplic_if (
      .clk_i (clk_fabric_free),
      .rst_ni(rst_fabric_n)
  );

  esk_axi_if i_msi_if (
      .clk_i (clk_fabric_free),
      .rst_ni(rst_fabric_n)
  );

  esk_wires_if i_wires_if (
      .clk_fabric_i(clk_fabric_free),
      .clk_aon_i   (clk_aon)
  );

  esk_pkg::csr_req_t                   hart_csr_req       [NumHarts];
  logic                [ NumHarts-1:0] hart_csr_req_valid;
  logic                [ NumHarts-1:0] hart_csr_req_ready;
  esk_pkg::csr_rsp_t                   hart_csr_rsp       [NumHarts];
  logic                [ NumHarts-1:0] hart_csr_rsp_valid;
  logic                [ NumHarts-1:0] hart_csr_rsp_ready;
  logic                [ NumHarts-1:0] hart_meip;
  logic                [ NumHarts-1:0] hart_seip;
  logic                [NumGuests-1:0] hart_geip          [NumHarts];
  logic                [ NumHarts-1:0] hart_sgeip;

  virtual esk_csr_if                   csr_vifs           [NumHarts];
  virtual esk_lines_if                 lines_vifs         [NumHarts];

  for (genvar h = 0; h < NumHarts; h++) begin : gen_hart
    esk_csr_if i_csr_if (
        .clk_i (clk_hart[h/HartsPerCluster]),
        .rst_ni(rst_hart_n[h/HartsPerCluster])
    );

    esk_lines_if i_lines_if (
        .clk_i (clk_hart[h/HartsPerCluster]),
        .rst_ni(rst_hart_n[h/HartsPerCluster])
    );

    assign hart_csr_req[h]       = i_csr_if.req;
    assign hart_csr_req_valid[h] = i_csr_if.req_valid;
    assign i_csr_if.req_ready    = hart_csr_req_ready[h];
    assign i_csr_if.rsp          = hart_csr_rsp[h];
    assign i_csr_if.rsp_valid    = hart_csr_rsp_valid[h];
    assign hart_csr_rsp_ready[h] = i_csr_if.rsp_ready;
    assign i_lines_if.meip       = hart_meip[h];
    assign i_lines_if.seip       = hart_seip[h];
    assign i_lines_if.geip       = esk_pkg::MaxGuests'(hart_geip[h]);
    assign i_lines_if.sgeip      = hart_sgeip[h];

    initial begin : p_vifs
      csr_vifs[h]   = i_csr_if;
      lines_vifs[h] = i_lines_if;
    end
  end

  // Handshakes inside the design, read by hierarchical reference (esk_probe_if).
  esk_probe_if i_probe_if (
      .clk_i (clk_fabric),
      .rst_ni(rst_fabric_n)
  );

  assign i_probe_if.msg_valid     = i_dut.msg_valid;
  assign i_probe_if.msg_ready     = i_dut.msg.internal ? i_dut.msg_int_ready : i_dut.msg_ext_ready;
  assign i_probe_if.msg_internal  = i_dut.msg.internal;
  assign i_probe_if.msg_hart      = 8'(i_dut.msg.hart);
  assign i_probe_if.msg_file      = 8'(i_dut.msg.file);
  assign i_probe_if.msg_id        = 12'(i_dut.msg.id);
  assign i_probe_if.sent_valid    = i_dut.i_msi_notifier.i_issue.commit;
  assign i_probe_if.sent_src      = 11'(i_dut.msi_offer_src);
  assign i_probe_if.aplic_pending = (esk_pkg::MaxSources + 1)'(i_dut.i_aplic.pending_o);
  always_comb begin : p_probe_msi_pend
    i_probe_if.msi_pend_any = '0;
    for (int unsigned d = 0; d < Cfg.NumDomains; d++) begin
      i_probe_if.msi_pend_any = i_probe_if.msi_pend_any |
          (esk_pkg::MaxSources + 1)'(i_dut.msi_pend[d]);
    end
  end
  assign i_probe_if.tgt_rd_valid     = i_dut.tgt_rd_valid;
  assign i_probe_if.tgt_rd_ready     = i_dut.tgt_rd_ready;
  assign i_probe_if.tgt_rd_src       = 11'(i_dut.tgt_rd_req.src);
  assign i_probe_if.src_cfg_wr_valid = i_dut.src_cfg_wr_valid;
  assign i_probe_if.src_cfg_wr_src   = 11'(i_dut.src_cfg_wr_src);
  assign i_probe_if.dom_cfg_wr       = esk_pkg::MaxDomains'(i_dut.dom_cfg_wr);
  assign i_probe_if.rect_level       = (esk_pkg::MaxSources + 1)'(i_dut.rect_level);
  assign i_probe_if.set0_valid       = i_dut.i_msi_ingress.set_valid;
  assign i_probe_if.set0_ready       = i_dut.i_msi_ingress.set_ready;
  assign i_probe_if.set0_hart        = 8'(i_dut.i_msi_ingress.set_req.hart);
  assign i_probe_if.set0_file        = 8'(i_dut.i_msi_ingress.set_req.file);
  assign i_probe_if.set0_id          = 12'(i_dut.i_msi_ingress.set_req.id);
  assign i_probe_if.set1_valid       = i_dut.direct_set_valid;
  assign i_probe_if.set1_hart        = 8'(i_dut.direct_set_req.hart);
  assign i_probe_if.set1_file        = 8'(i_dut.direct_set_req.file);
  assign i_probe_if.set1_id          = 12'(i_dut.direct_set_req.id);
  // The CSR row port as the probe sees it. The design has one CSR row port per bank and a claim
  // port; a claim is one bank operation whose place among the sets of its row is fixed when the
  // bank captures it. The probe shows a claim's capture as the Clear of its bit, with the claim
  // notice in the same cycle (the design's notice follows one cycle later), and otherwise the
  // handshake of the lowest-numbered bank's CSR row port.
  always_comb begin : p_probe_csr
    i_probe_if.bank_csr_valid = 1'b0;
    i_probe_if.bank_csr_ready = 1'b0;
    i_probe_if.bank_csr_hart  = '0;
    i_probe_if.bank_csr_file  = '0;
    i_probe_if.bank_csr_row   = '0;
    i_probe_if.bank_csr_func  = '0;
    for (int b = Cfg.NumBanks - 1; b >= 0; b--) begin
      if (i_dut.bank_csr_valid[b]) begin
        i_probe_if.bank_csr_valid = 1'b1;
        i_probe_if.bank_csr_ready = i_dut.bank_csr_ready[b];
        i_probe_if.bank_csr_hart  = 8'(i_dut.bank_csr_req[b].hart);
        i_probe_if.bank_csr_file  = 8'(i_dut.bank_csr_req[b].file);
        i_probe_if.bank_csr_row   = 8'(i_dut.bank_csr_req[b].row);
        i_probe_if.bank_csr_func  = 2'(i_dut.bank_csr_req[b].func);
      end
    end
    if (i_dut.bank_claim_valid) begin
      i_probe_if.bank_csr_valid = 1'b1;
      i_probe_if.bank_csr_ready = 1'b1;
      i_probe_if.bank_csr_hart  = 8'(i_dut.bank_claim_req.hart);
      i_probe_if.bank_csr_file  = 8'(i_dut.bank_claim_req.file);
      i_probe_if.bank_csr_row   = 8'(32'(i_dut.bank_claim_req.id) / 64);
      i_probe_if.bank_csr_func  = 2'(esk_pkg::BankFuncClear);
    end
  end
  assign i_probe_if.claim_valid = i_dut.bank_claim_valid;
  assign i_probe_if.claim_hart  = 8'(i_dut.bank_claim_req.hart);
  assign i_probe_if.claim_file  = 8'(i_dut.bank_claim_req.file);

  for (genvar b = 0; b < i_probe_if.MaxBanks; b++) begin : gen_probe_bank
    if (b < Cfg.NumBanks) begin : gen_bank
      assign i_probe_if.evt_valid[b]  = i_dut.row_evt_valid_packed[b];
      assign i_probe_if.evt_hart[b]   = 8'(i_dut.row_evt_packed[b].hart);
      assign i_probe_if.evt_file[b]   = 8'(i_dut.row_evt_packed[b].file);
      assign i_probe_if.evt_row[b]    = 8'(i_dut.row_evt_packed[b].row);
      assign i_probe_if.evt_csr[b]    = i_dut.row_evt_packed[b].csr;
      assign i_probe_if.evt_rescan[b] = i_dut.row_evt_packed[b].rescan;
    end else begin : gen_none
      assign i_probe_if.evt_valid[b]  = 1'b0;
      assign i_probe_if.evt_hart[b]   = '0;
      assign i_probe_if.evt_file[b]   = '0;
      assign i_probe_if.evt_row[b]    = '0;
      assign i_probe_if.evt_csr[b]    = 1'b0;
      assign i_probe_if.evt_rescan[b] = 1'b0;
    end
  end

  // Q-channel, wake pairs and the power probe (coverage only)
  esk_qch_if i_qch_if (
      .clk_aon_i (clk_aon),
      .rst_aon_ni(rst_aon_n)
  );

  esk_wake_if i_wake_if (
      .clk_aon_i (clk_aon),
      .rst_aon_ni(rst_aon_n)
  );

  esk_pwr_if i_pwr_probe_if (.clk_i(clk_fabric));

  assign i_pwr_probe_if.cause         = i_dut.i_power.aon_cause;
  assign i_pwr_probe_if.light_idle_en = i_dut.light_idle_en;
  assign i_pwr_probe_if.bank_en       = i_dut.i_power.bank_en;
  assign i_pwr_probe_if.notifier_en   = i_dut.i_power.notifier_en;
  assign i_pwr_probe_if.cluster_en    = esk_pkg::MaxHarts'(i_dut.i_power.cluster_en);
  assign i_pwr_probe_if.asleep        = esk_pkg::MaxHarts'(i_dut.cluster_asleep);
  assign i_pwr_probe_if.quiesce_req   = esk_pkg::MaxHarts'(i_dut.cluster_quiesce_req);
  assign i_pwr_probe_if.port_en       = esk_pkg::MaxHarts'(i_dut.i_csr_channel.port_en_q);

  // -----------------------------------------------------------------------------------------------
  // The design
  // -----------------------------------------------------------------------------------------------
  logic [NumClusters-1:0] wake_req;

  esk_aia_top #(
      .Cfg(Cfg)
  ) i_dut (
      .clk_fabric_i        (clk_fabric),
      .rst_fabric_ni       (rst_fabric_n),
      .clk_hart_i          (clk_hart),
      .rst_hart_ni         (rst_hart_n),
      .clk_aon_i           (clk_aon),
      .rst_aon_ni          (rst_aon_n),
      .test_en_i           (1'b0),
      .imsic_axi_req_i     (i_imsic_if.req),
      .imsic_axi_rsp_o     (i_imsic_if.rsp),
      .aplic_axi_req_i     (i_aplic_if.req),
      .aplic_axi_rsp_o     (i_aplic_if.rsp),
      .msi_axi_req_o       (i_msi_if.req),
      .msi_axi_rsp_i       (i_msi_if.rsp),
      .irq_i               (i_wires_if.irq[NumSources-1:0]),
      .hart_csr_req_i      (hart_csr_req),
      .hart_csr_req_valid_i(hart_csr_req_valid),
      .hart_csr_req_ready_o(hart_csr_req_ready),
      .hart_csr_rsp_o      (hart_csr_rsp),
      .hart_csr_rsp_valid_o(hart_csr_rsp_valid),
      .hart_csr_rsp_ready_i(hart_csr_rsp_ready),
      .hart_meip_o         (hart_meip),
      .hart_seip_o         (hart_seip),
      .hart_geip_o         (hart_geip),
      .hart_sgeip_o        (hart_sgeip),
      .qreqn_i             (i_qch_if.qreqn),
      .qacceptn_o          (i_qch_if.qacceptn),
      .qdeny_o             (i_qch_if.qdeny),
      .qactive_o           (i_qch_if.qactive),
      .wake_req_o          (wake_req),
      .wake_ack_i          (i_wake_if.wake_ack[NumClusters-1:0])
  );

  assign i_wake_if.wake_req = esk_pkg::MaxHarts'(wake_req);

  // Power checkers of dv/assertions, beside the design's own assertions.
  bind esk_aia_top esk_pwr_checker #(
      .NumClusters(Cfg.NumClusters)
  ) i_pwr_checker (
      .clk_aon_i(clk_aon_i),
      .rst_aon_ni(rst_aon_n),
      .clk_fabric_i(clk_fabric_i),
      .rst_fabric_ni(rst_fabric_n),
      .qreqn_i(qreqn_i),
      .qacceptn_i(qacceptn_o),
      .qdeny_i(qdeny_o),
      .qactive_i(qactive_o),
      .wake_req_i(wake_req_o),
      .wake_ack_i(wake_ack_i),
      .imsic_req_hs_i((imsic_axi_req_i.aw_valid && imsic_axi_rsp_o.aw_ready) ||
                      (imsic_axi_req_i.ar_valid && imsic_axi_rsp_o.ar_ready)),
      .aplic_req_hs_i((aplic_axi_req_i.aw_valid && aplic_axi_rsp_o.aw_ready) ||
                      (aplic_axi_req_i.ar_valid && aplic_axi_rsp_o.ar_ready))
  );

  bind esk_clk_gate esk_clk_gate_checker i_clk_gate_checker (
      .clk_i       (clk_i),
      .clk_o       (clk_o),
      .en_latched_i(en_latched)
  );

  // -----------------------------------------------------------------------------------------------
  // Watchdog
  // -----------------------------------------------------------------------------------------------
  int unsigned cycles;
  int unsigned watchdog_limit;

  initial begin : p_watchdog_init
    cycles         = 0;
    watchdog_limit = 400000;
  end

  esk_dv_pkg::esk_env env_h;  // the environment, for the watchdog's report

  always @(posedge clk_fabric_free) begin : p_watchdog
    cycles <= cycles + 1;
    if (cycles >= watchdog_limit) begin
      if (env_h != null) env_h.report_hang();
      $display("FAIL: watchdog: the test did not finish in %0d fabric cycles", watchdog_limit);
      $fatal(1, "FAIL: watchdog");
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Test
  // -----------------------------------------------------------------------------------------------
  initial begin : p_main
    string                         test_name;
    int unsigned                   seed;
    int unsigned                   limit;
    esk_dv_pkg::esk_env            env;
    esk_dv_test_pkg::esk_test_base test;
    if (!$value$plusargs("TEST=%s", test_name)) begin
      $display("FAIL: no test named: run with +TEST=<name>");
      $fatal(1, "FAIL");
    end
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    #2;  // the interfaces' handles and hart_ps are set at time 0
    $display("tb_aia_top: test %s, seed %0d, fabric %0d ps, hart %0d ps, always-on %0d ps",
             test_name, seed, FabricPs, hart_ps, AonPs);
    env = new(Cfg, longint'(FabricPs), longint'(hart_ps));
    env.set_axi_vifs(i_imsic_if, i_aplic_if, i_msi_if);
    env.set_wires_vif(i_wires_if);
    env.set_probe_vif(i_probe_if);
    env.set_rst_vif(i_rst_if);
    env.set_pwr_vifs(i_clk_if, i_qch_if, i_wake_if, i_pwr_probe_if, longint'(AonPs));
    for (int unsigned h = 0; h < NumHarts; h++) env.set_hart_vifs(h, csr_vifs[h], lines_vifs[h]);
    env.build();
    env_h = env;
    test  = esk_dv_test_pkg::make_test(test_name, env);
    if (test == null) begin
      $display("FAIL: no test named %s", test_name);
      $fatal(1, "FAIL");
    end
    watchdog_limit = test.watchdog_cycles;
    if ($value$plusargs("watchdog_cycles=%d", limit)) watchdog_limit = limit;
    env.start();
    test.run();
    $finish;
  end

endmodule

`default_nettype wire
