`default_nettype none
// tb_aia_perf: performance testbench of esk_aia_top; prints "PERF <name> <n> <unit> target <b>".
// Counts are edge to edge (F: fabric cycles of 2.0 ns, H: hart cycles); probes are in i_dut.
// aperture_util(_csr): 10,000 single-beat seteipnum_le writes, 8 AXI IDs, random files and
//   identities, B ready high: beats / F from the first edge with AW valid to the last W handshake
//   edge, both counted; _csr with eie reads and writes on every hart. Steady state (writes
//   64..N-65): AW and W each accept in at least 95% of the cycles. B, eip and eie are checked.
// msi_to_meip_fabric: AW/W handshake edge of one write (idle, eidelivery 1, eie set, threshold 0)
//   to the edge setting i_top_identity.meip_o/seip_o (the CSR channel's synchronizer input), F.
// msi_to_meip_hart: from that edge to the hart edge setting meip/seip at the port, H.
// wired_to_pending: Edge1 source of the root domain (IE 1, DM 1) to a hart's M file: the cycle of
//   the file bank's port-1 done, the first fabric edge after the input change starting cycle 1;
//   then meip at the port and an mtopei claim returning the identity.
// claim_response: request handshake edge of a topei write to the edge of response valid, H.
// next_top: claim notice cycle to the first cycle of top_busy low with top_id the next identity
//   (same row, or another row through a rescan), F. Every claimed identity is checked.
// +loaded: aperture_util_claim, claim_response_loaded, next_top_loaded: the aperture_util_csr
//   stream and CSR traffic on every hart but one, which claims a file preloaded with ascending
//   identities (kept out of the stream) back to back during the stream; figures as above.
// Latencies: worst case over +reps=<n> (8) repetitions at random hart/fabric phase, each printed.
// Bounds are enforced (FAIL) at tensor-array only; elsewhere printed, not enforced.
// +scenario=patterns|claim_all|ext_stall: instead of the above, the scenarios of
//   tb_aia_perf_traffic.svh and tb_aia_perf_ext_stall.svh, measured at the ports only.
// Watchdog: +watchdog_cycles=<n> fabric cycles (400,000). Result: PASS, or FAIL lines and $fatal.
`include "esk_cfg_default.svh"

module tb_aia_perf;

  localparam esk_pkg::esk_cfg_t Cfg = `ESK_DEFAULT_CFG;
  localparam bit Enforce = Cfg == esk_pkg::EskCfgTensorArray;
  localparam int unsigned NumHarts = Cfg.NumHarts;
  localparam int unsigned NumClusters = Cfg.NumClusters;
  localparam int unsigned HartsPerCluster = Cfg.HartsPerCluster;
  localparam int unsigned NumGuests = Cfg.NumGuests;
  localparam int unsigned NumIds = Cfg.NumIds;
  localparam int unsigned NumSources = Cfg.NumSources;
  localparam int unsigned FilesPerHart = NumGuests + 2;  // M, S, guests 1..NumGuests
  localparam int unsigned IdBits = NumIds + 1;  // identities 0..NumIds
  localparam int unsigned Xlen = Cfg.HartXlen;
  localparam int unsigned RegsPerArray = IdBits / Xlen;  // eip or eie registers per file
  localparam int unsigned GuestSelW = $clog2(NumGuests + 1);  // page bits of 0..NumGuests
  localparam int unsigned FabricPs = 2000;
  localparam longint unsigned FabricPsL = longint'(FabricPs);  // for time arithmetic
  localparam int unsigned AonPs = 10000;
  localparam int unsigned DefaultHartPs = 2220;
  localparam int unsigned Limit = 4000;  // cycles any single wait may take

  // Register specification values used here
  localparam logic [11:0] IselEidelivery = 12'h070;
  localparam logic [11:0] IselEip = 12'h080;
  localparam logic [11:0] IselEie = 12'h0C0;
  localparam logic [31:0] DomaincfgIeDm = 32'h0000_0104;  // IE (bit 8), DM (bit 2)
  localparam logic [31:0] SmEdge1 = 32'd4;
  localparam logic [14:0] OffDomaincfg = 15'h0000;
  localparam logic [14:0] OffSourcecfg1 = 15'h0004;
  localparam logic [14:0] OffMmsiaddrcfg = 15'h1BC0;
  localparam logic [14:0] OffMmsiaddrcfgh = 15'h1BC4;
  localparam logic [14:0] OffSmsiaddrcfg = 15'h1BC8;
  localparam logic [14:0] OffSmsiaddrcfgh = 15'h1BCC;
  localparam logic [14:0] OffSetienum = 15'h1EDC;
  localparam logic [14:0] OffTarget1 = 15'h3004;

  // Bounds (the requirements' targets at tensor-array)
  localparam int unsigned BoundUtil = 95;
  localparam int unsigned BoundMsiFabric = 6;
  localparam int unsigned BoundMsiHart = 3;
  localparam int unsigned BoundWired = 14;
  localparam int unsigned BoundClaim = 8;
  localparam int unsigned BoundNextTop = 12;

  // -----------------------------------------------------------------------------------------------
  // Clocks and resets (as the top-level testbench: fabric 2.0 ns from time 0, hart clocks with a
  // random phase per cluster, always-on 10 ns with a random phase)
  // -----------------------------------------------------------------------------------------------
  logic                          clk_fabric;
  logic                          clk_aon;
  logic        [NumClusters-1:0] clk_hart;
  logic                          rst_fabric_n;
  logic                          rst_aon_n;
  logic        [NumClusters-1:0] rst_hart_n;
  int unsigned                   hart_ps;

  int unsigned                   common_phase_ps;  // +same_hart_phase: every cluster's phase
  bit                            same_hart_phase;

  initial begin : p_hart_period
    if (!$value$plusargs("hart_period_ps=%d", hart_ps)) hart_ps = DefaultHartPs;
    if (hart_ps < 4) begin
      $display("FAIL: +hart_period_ps=%0d is too small", hart_ps);
      $fatal(1, "FAIL");
    end
    same_hart_phase = $test$plusargs("same_hart_phase");
    common_phase_ps = 1 + $urandom_range(hart_ps - 2);
  end

  initial begin : p_clk_fabric
    clk_fabric = 1'b0;
    forever begin
      #(FabricPs / 2);
      clk_fabric = ~clk_fabric;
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

  initial begin : p_rst_fabric
    rst_fabric_n = 1'b1;
    #1;
    rst_fabric_n = 1'b0;
    #(20000 + $urandom_range(40000));
    rst_fabric_n = 1'b1;
  end

  initial begin : p_rst_aon
    rst_aon_n = 1'b1;
    #1;
    rst_aon_n = 1'b0;
    #(30000 + $urandom_range(70000));
    rst_aon_n = 1'b1;
  end

  for (genvar c = 0; c < NumClusters; c++) begin : gen_cluster
    initial begin : p_clk_hart
      int unsigned hi;
      int unsigned lo;
      clk_hart[c] = 1'b0;
      #1;  // hart_ps is read at time 0
      hi = hart_ps / 2;
      lo = hart_ps - hi;
      if (same_hart_phase) #(common_phase_ps);
      else #(1 + $urandom_range(hart_ps - 2));
      forever begin
        #(lo);
        clk_hart[c] = 1'b1;
        #(hi);
        clk_hart[c] = 1'b0;
      end
    end

    initial begin : p_rst_hart
      rst_hart_n[c] = 1'b1;
      #1;
      rst_hart_n[c] = 1'b0;
      #(20000 + $urandom_range(60000));
      rst_hart_n[c] = 1'b1;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Ports
  // -----------------------------------------------------------------------------------------------
  esk_axi_if i_imsic_if (
      .clk_i (clk_fabric),
      .rst_ni(rst_fabric_n)
  );

  esk_axi_if i_aplic_if (
      .clk_i (clk_fabric),
      .rst_ni(rst_fabric_n)
  );

  esk_pkg::axi_req_t                    msi_req;
  esk_pkg::axi_rsp_t                    msi_rsp;
  logic                [NumSources-1:0] irq;

  esk_pkg::csr_req_t                    hart_csr_req       [NumHarts];
  logic                [  NumHarts-1:0] hart_csr_req_valid;
  logic                [  NumHarts-1:0] hart_csr_req_ready;
  esk_pkg::csr_rsp_t                    hart_csr_rsp       [NumHarts];
  logic                [  NumHarts-1:0] hart_csr_rsp_valid;
  logic                [  NumHarts-1:0] hart_csr_rsp_ready;
  logic                [  NumHarts-1:0] hart_meip;
  logic                [  NumHarts-1:0] hart_seip;
  logic                [ NumGuests-1:0] hart_geip          [NumHarts];
  logic                [  NumHarts-1:0] hart_sgeip;

  virtual esk_csr_if                    csr_vifs           [NumHarts];
  virtual esk_lines_if                  lines_vifs         [NumHarts];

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

  // -----------------------------------------------------------------------------------------------
  // The design
  // -----------------------------------------------------------------------------------------------
  logic                   qacceptn;
  logic                   qdeny;
  logic                   qactive;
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
      .msi_axi_req_o       (msi_req),
      .msi_axi_rsp_i       (msi_rsp),
      .irq_i               (irq),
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
      .qreqn_i             (1'b1),
      .qacceptn_o          (qacceptn),
      .qdeny_o             (qdeny),
      .qactive_o           (qactive),
      .wake_req_o          (wake_req),
      .wake_ack_i          ('0)
  );

  // The MSI master port's responder is in tb_aia_perf_ext_stall.svh: outside +scenario=ext_stall
  // it never answers, every message targets the block's own files and a write on the port is an
  // error (checked below).

  logic unused_outputs;
  assign unused_outputs = ^{qacceptn, qdeny, qactive, wake_req, hart_sgeip, msi_req};

  // -----------------------------------------------------------------------------------------------
  // Probes of internal signals (the measurement points of the header)
  // -----------------------------------------------------------------------------------------------
  // Hart and file numbers are int arguments; an index uses only the configuration's low bits.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic fab_line(int unsigned h, bit supervisor);
    return supervisor ? i_dut.i_top_identity.seip_o[h] : i_dut.i_top_identity.meip_o[h];
  endfunction

  function automatic logic [31:0] probe_top_id(int unsigned h, int unsigned f);
    return 32'(i_dut.top_id[h][f]);
  endfunction

  function automatic logic probe_top_busy(int unsigned h, int unsigned f);
    return i_dut.top_busy[h][f];
  endfunction

  function automatic logic probe_claim(int unsigned h, int unsigned f);
    return i_dut.claim_valid && (32'(i_dut.claim_hart) == h) && (32'(i_dut.claim_file) == f);
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic probe_direct_done();
    return i_dut.direct_set_done != '0;
  endfunction

  function automatic logic probe_init_done();
    return i_dut.bank_init_done && i_dut.aplic_init_done;
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Watchdog, failures, the MSI master check
  // -----------------------------------------------------------------------------------------------
  longint unsigned cycles;
  longint unsigned watchdog_limit;
  int unsigned     num_fail;
  bit              msi_master_used;

  initial begin : p_watchdog_init
    longint unsigned limit;
    cycles          = 0;
    num_fail        = 0;
    msi_master_used = 1'b0;
    watchdog_limit  = 400000;
    if ($value$plusargs("watchdog_cycles=%d", limit)) watchdog_limit = limit;
  end

  always @(posedge clk_fabric) begin : p_watchdog
    cycles <= cycles + 1;
    if (cycles >= watchdog_limit) begin
      $display("FAIL: watchdog: the test did not finish in %0d fabric cycles", watchdog_limit);
      $fatal(1, "FAIL: watchdog");
    end
    if (rst_fabric_n && msi_req.aw_valid === 1'b1) msi_master_used <= 1'b1;
  end

  function automatic void fail(string msg);
    $display("FAIL: %s", msg);
    num_fail++;
  endfunction

  // -----------------------------------------------------------------------------------------------
  // The block's address map and encodings, from the register specification
  // -----------------------------------------------------------------------------------------------
  // The page of file f (0 M, 1 S, 1 + g guest g) of hart h.
  function automatic esk_pkg::axi_addr_t file_addr(int unsigned h, int unsigned f);
    esk_pkg::axi_addr_t j;  // hart within its group
    esk_pkg::axi_addr_t g;  // group
    esk_pkg::axi_addr_t k;  // page within the hart's supervisor pages
    int unsigned        j32;
    int unsigned        g32;
    int unsigned        k32;
    j32 = h & ((32'd1 << Cfg.HartIdxBits) - 32'd1);
    g32 = h >> Cfg.HartIdxBits;
    k32 = (f == 0) ? 0 : f - 1;
    j   = esk_pkg::axi_addr_t'(j32);
    g   = esk_pkg::axi_addr_t'(g32);
    k   = esk_pkg::axi_addr_t'(k32);
    if (f == 0) return Cfg.ImsicMBase + (g << (Cfg.GroupShift + 24)) + (j << 12);
    return Cfg.ImsicSBase + (g << (Cfg.GroupShift + 24)) + (j << (GuestSelW + 12)) + (k << 12);
  endfunction

  function automatic esk_pkg::esk_priv_e priv_of(int unsigned f);
    if (f == 0) return esk_pkg::PrivM;
    if (f == 1) return esk_pkg::PrivS;
    return esk_pkg::PrivVs;
  endfunction

  // eip (eie 0) or eie register k of a file: XLEN 64 uses the even selects.
  function automatic logic [11:0] reg_isel(bit eie, int unsigned k);
    return (eie ? IselEie : IselEip) + 12'((Xlen == 64) ? 2 * k : k);
  endfunction

  function automatic string file_name(int unsigned f);
    if (f == 0) return "M";
    if (f == 1) return "S";
    return $sformatf("G%0d", f - 1);
  endfunction

  // "hart h file F" for messages.
  function automatic string where_of(int unsigned h, int unsigned f);
    return $sformatf("hart %0d file %s", h, file_name(f));
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Independent state: pending and enable bits of every file as this testbench wrote them
  // -----------------------------------------------------------------------------------------------
  logic [IdBits-1:0] eip_m[NumHarts][FilesPerHart];
  logic [IdBits-1:0] eie_m[NumHarts][FilesPerHart];

  // Hart and file numbers are int arguments; an index uses only the configuration's low bits.
  // At HartXlen 32 a register value is the low half of the 64-bit port data.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [63:0] model_reg(bit eie, int unsigned h, int unsigned f,
                                            int unsigned k);
    logic [IdBits-1:0] v;
    v = eie ? eie_m[h][f] : eip_m[h][f];
    return 64'(v[k*Xlen+:Xlen]);
  endfunction

  // Write register k of an array in the model; identity 0 is read-only zero.
  task automatic model_write(bit eie, int unsigned h, int unsigned f, int unsigned k,
                             logic [63:0] value);
    logic [IdBits-1:0] v;
    v               = eie ? eie_m[h][f] : eip_m[h][f];
    v[k*Xlen+:Xlen] = value[Xlen-1:0];
    v[0]            = 1'b0;
    if (eie) eie_m[h][f] = v;
    else eip_m[h][f] = v;
  endtask
  /* verilator lint_on UNUSEDSIGNAL */

  // -----------------------------------------------------------------------------------------------
  // Drivers
  // -----------------------------------------------------------------------------------------------
  esk_perf_pkg::esk_perf_hart_port ports [NumHarts];
  esk_perf_pkg::esk_perf_axi_port  imsic;
  esk_perf_pkg::esk_perf_axi_port  aplic;

  // One CSR access of hart h on file f; fails unless answered without error.
  task automatic csr(input int unsigned h, input int unsigned f, input esk_pkg::esk_csr_op_e op,
                     input esk_pkg::esk_csr_reg_e register, input logic [11:0] isel,
                     input logic [63:0] wdata, output logic [63:0] rdata);
    esk_pkg::csr_req_t q;
    q       = '0;
    q.op    = op;
    q.csr   = register;
    q.priv  = priv_of(f);
    q.vgein = esk_pkg::GuestIndexW'((f >= 2) ? f - 1 : 0);
    q.isel  = isel;
    q.wdata = wdata;
    ports[h].access(q, Limit);
    rdata = ports[h].rsp.rdata;
    if (!ports[h].ok) begin
      fail($sformatf(
           "%s: CSR access (csr %0d isel 0x%03h) not answered", where_of(h, f), register, isel));
    end else if (ports[h].rsp.error) begin
      fail($sformatf(
           "%s: CSR access (csr %0d isel 0x%03h) answered error", where_of(h, f), register, isel));
    end
  endtask

  // Register k of eip or eie: read, or write with value; the old value is checked.
  task automatic reg_access(bit eie, bit write, int unsigned h, int unsigned f, int unsigned k,
                            logic [63:0] value);
    logic                 [63:0] rdata;
    logic                 [63:0] expected;
    esk_pkg::esk_csr_op_e        op;
    string                       at;
    string                       array;
    expected = model_reg(eie, h, f, k);
    at       = where_of(h, f);
    array    = eie ? "eie" : "eip";
    op       = write ? esk_pkg::CsrOpWrite : esk_pkg::CsrOpRead;
    csr(h, f, op, esk_pkg::CsrRegIreg, reg_isel(eie, k), value, rdata);
    if (rdata !== expected) begin
      fail($sformatf(
           "%s %s register %0d reads 0x%016h, expected 0x%016h", at, array, k, rdata, expected));
    end
    if (write) model_write(eie, h, f, k, value);
  endtask

  // Sets the eie bit of identity id (a Set of its register) and checks the old value.
  task automatic eie_set(int unsigned h, int unsigned f, int unsigned id);
    logic        [63:0] rdata;
    logic        [63:0] expected;
    int unsigned        k;
    logic        [63:0] bit_mask;
    k        = id / Xlen;
    bit_mask = 64'd1 << (id % Xlen);
    expected = model_reg(1'b1, h, f, k);
    csr(h, f, esk_pkg::CsrOpSet, esk_pkg::CsrRegIreg, reg_isel(1'b1, k), bit_mask, rdata);
    if (rdata !== expected) begin
      fail($sformatf(
           "%s eie register %0d reads 0x%016h, expected 0x%016h", where_of(h, f), k, rdata, expected
           ));
    end
    model_write(1'b1, h, f, k, expected | bit_mask);
  endtask

  task automatic eidelivery_on(int unsigned h, int unsigned f);
    logic [63:0] rdata;
    csr(h, f, esk_pkg::CsrOpWrite, esk_pkg::CsrRegIreg, IselEidelivery, 64'd1, rdata);
    if (rdata[63:1] != '0) begin
      fail($sformatf("%s: eidelivery read 0x%0h", where_of(h, f), rdata));
    end
  endtask

  // One APLIC register write of domain d; fails unless answered OKAY.
  task automatic aplic_write(int unsigned d, logic [14:0] offset, logic [31:0] value);
    esk_pkg::axi_addr_t       addr;
    logic               [1:0] resp;
    // The handshake times of a programming write are not needed.
    /* verilator lint_off UNUSEDSIGNAL */
    longint unsigned          t_aw;
    longint unsigned          t_w;
    /* verilator lint_on UNUSEDSIGNAL */
    bit                       ok;
    addr = Cfg.AplicBase + esk_pkg::axi_addr_t'(d) * 64'h8000 + esk_pkg::axi_addr_t'(offset);
    aplic.write(addr, addr[2] ? {value, 32'h0} : {32'h0, value}, addr[2] ? 8'hF0 : 8'h0F, 3'd2,
                8'($urandom_range(7)), Limit, resp, t_aw, t_w, ok);
    if (!ok || resp != esk_pkg::AxiRespOkay) begin
      fail($sformatf("APLIC write 0x%0h = 0x%08h: ok %0b response %0d", addr, value, ok, resp));
    end
  endtask

  // One seteipnum_le write of identity id to file f of hart h; returns the handshake edge.
  task automatic msi_write(int unsigned h, int unsigned f, int unsigned id,
                           output longint unsigned t_hs);
    logic            [1:0] resp;
    longint unsigned       t_aw;
    longint unsigned       t_w;
    bit                    ok;
    imsic.write(file_addr(h, f), 64'(id), 8'h0F, 3'd2, 8'($urandom_range(7)), Limit, resp, t_aw,
                t_w, ok);
    t_hs = (t_aw > t_w) ? t_aw : t_w;
    if (!ok || resp != esk_pkg::AxiRespOkay) begin
      fail($sformatf(
           "aperture write %s identity %0d: ok %0b response %0d", where_of(h, f), id, ok, resp));
    end
    eip_m[h][f][id] = 1'b1;
  endtask

  task automatic fabric_cycles(int unsigned n);
    repeat (n) @(posedge clk_fabric);
  endtask

  // Hart clock rising edges in (ta, tb], tb being one.
  function automatic longint unsigned hart_edges(longint unsigned ta, longint unsigned tb);
    if (tb <= ta) return 0;
    return (tb - ta - 1) / longint'(hart_ps) + 1;
  endfunction

  // Waits for the fabric-side line of file f (M or S) of hart h to reach level; t is the edge
  // that set it.
  task automatic wait_fab_line(int unsigned h, bit supervisor, logic level,
                               output longint unsigned t, output bit found);
    found = 1'b0;
    t     = 0;
    for (int unsigned n = 0; n < Limit; n++) begin
      @(posedge clk_fabric);
      #1;
      if (fab_line(h, supervisor) === level) begin
        t     = $time - 1;
        found = 1'b1;
        return;
      end
    end
  endtask

  // -----------------------------------------------------------------------------------------------
  // Results
  // -----------------------------------------------------------------------------------------------
  int unsigned worst_msi_fabric;
  int unsigned worst_msi_hart;
  int unsigned worst_wired;
  int unsigned worst_claim;
  int unsigned worst_next_top;
  int unsigned n_msi;
  int unsigned n_wired;
  int unsigned n_claim;
  int unsigned n_next_top;
  bit          loaded_phase;  // claims count into the loaded figures
  int unsigned worst_claim_loaded;
  int unsigned worst_next_top_loaded;
  int unsigned n_claim_loaded;
  int unsigned n_next_top_loaded;
  real         util_claim;
  bit          util_claim_done;
  real         util;
  real         util_csr;
  bit          util_done;
  bit          util_csr_done;

  function automatic int unsigned max_u(int unsigned a, int unsigned b);
    return (a > b) ? a : b;
  endfunction

  // -----------------------------------------------------------------------------------------------
  // MSI to meip/seip, claim response, next top identity
  // -----------------------------------------------------------------------------------------------
  // A claim (topei write) of file f of hart h expecting identity id; measures the response in
  // hart cycles and, when next_id is not 0, the next top identity in fabric cycles.
  task automatic claim(int unsigned h, int unsigned f, int unsigned id, int unsigned next_id,
                       string label);
    logic            [63:0] rdata;
    longint unsigned        t_notice;
    longint unsigned        t_next;
    bit                     notice_seen;
    bit                     next_seen;
    int unsigned            resp_h;
    logic            [63:0] expected;
    expected    = (64'(id) << 16) | 64'(id);
    notice_seen = 1'b0;
    next_seen   = 1'b0;
    t_notice    = 0;
    t_next      = 0;
    fork
      csr(h, f, esk_pkg::CsrOpWrite, esk_pkg::CsrRegTopei, 12'h0, 64'h0, rdata);
      begin : p_notice
        for (int unsigned n = 0; n < Limit && !notice_seen; n++) begin
          @(posedge clk_fabric);
          #1;
          if (probe_claim(h, f)) begin
            notice_seen = 1'b1;
            t_notice    = $time - 1;
          end
        end
        for (int unsigned n = 0; n < Limit && notice_seen && !next_seen && next_id != 0; n++) begin
          @(posedge clk_fabric);
          #1;
          if (!probe_top_busy(h, f) && probe_top_id(h, f) == next_id) begin
            next_seen = 1'b1;
            t_next    = $time - 1;
          end
        end
      end
    join
    if (!ports[h].ok) return;
    if (rdata !== expected) begin
      fail($sformatf(
           "%s: claim of %s returned 0x%0h, expected 0x%0h", label, where_of(h, f), rdata, expected
           ));
    end
    eip_m[h][f][id] = 1'b0;
    resp_h          = int'((ports[h].t_rsp - ports[h].t_req) / longint'(hart_ps));
    if (loaded_phase) begin
      worst_claim_loaded = max_u(worst_claim_loaded, resp_h);
      n_claim_loaded++;
    end else begin
      worst_claim = max_u(worst_claim, resp_h);
      n_claim++;
    end
    $display("perf: %s: claim_response %0d hart cycles (hart %0d file %s identity %0d)", label,
             resp_h, h, file_name(f), id);
    if (!notice_seen) begin
      fail($sformatf("%s: no claim notice for %s", label, where_of(h, f)));
    end else if (next_id != 0) begin
      if (!next_seen) begin
        fail($sformatf("%s: next top identity %0d of %s never valid", label, next_id, where_of(h, f)
             ));
      end else begin
        int unsigned nt;
        string       where;
        nt = int'((t_next - t_notice) / FabricPsL);
        if (loaded_phase) begin
          worst_next_top_loaded = max_u(worst_next_top_loaded, nt);
          n_next_top_loaded++;
        end else begin
          worst_next_top = max_u(worst_next_top, nt);
          n_next_top++;
        end
        where = (next_id / 64 == id / 64) ? "same row" : "other row";
        $display("perf: %s: next_top %0d fabric cycles (identity %0d after %0d, %s)", label, nt,
                 next_id, id, where);
      end
    end
  endtask

  task automatic run_msi_rep(int unsigned rep);
    int unsigned     h;
    int unsigned     f;
    bit              supervisor;
    int unsigned     a;
    int unsigned     b;
    longint unsigned t_hs;
    longint unsigned t_line;
    longint unsigned t_port;
    // The handshake time of the second write is not needed.
    /* verilator lint_off UNUSEDSIGNAL */
    longint unsigned t_dummy;
    /* verilator lint_on UNUSEDSIGNAL */
    bit              line_seen;
    bit              port_seen;
    string           label;
    string           where;
    h          = $urandom_range(NumHarts - 1);
    f          = rep % 2;  // M and S files alternately
    supervisor = f == 1;
    // Two identities a < b: in one row (the claim leaves the row nonempty) or, where the file
    // has more than one row, b in a higher row (the claim empties the row: a rescan).
    if (rep % 4 < 2 || NumIds < 128) begin
      int unsigned row;
      row = $urandom_range(NumIds / 64);
      a   = row * 64 + $urandom_range(62);
      if (a == 0) a = 1;
      b = a + 1 + $urandom_range(62 - (a % 64));
    end else begin
      a = 1 + $urandom_range(NumIds - 65);
      b = ((a / 64) + 1) * 64 + $urandom_range(63);
      if (b > NumIds) b = NumIds;
    end
    label = $sformatf("msi rep %0d", rep);
    where = where_of(h, f);
    eidelivery_on(h, f);
    eie_set(h, f, a);
    eie_set(h, f, b);
    if (eip_m[h][f] != '0 || fab_line(h, supervisor) !== 1'b0) begin
      fail($sformatf("%s: %s not empty before the write", label, where_of(h, f)));
      return;
    end
    fabric_cycles(20 + $urandom_range(110));  // idle block, random hart phase
    fork
      msi_write(h, f, a, t_hs);
      wait_fab_line(h, supervisor, 1'b1, t_line, line_seen);
      ports[h].wait_line(supervisor, 1'b1, Limit, t_port, port_seen);
    join
    if (!line_seen || !port_seen) begin
      fail($sformatf(
           "%s: %s identity %0d: line not raised (fabric %0b, port %0b)",
           label,
           where,
           a,
           line_seen,
           port_seen
           ));
      return;
    end else begin
      int unsigned mf;
      int unsigned mh;
      mf               = int'((t_line - t_hs) / FabricPsL);
      mh               = int'(hart_edges(t_line, t_port));
      worst_msi_fabric = max_u(worst_msi_fabric, mf);
      worst_msi_hart   = max_u(worst_msi_hart, mh);
      n_msi++;
      $display("perf: %s: msi_to_meip_fabric %0d, msi_to_meip_hart %0d (hart %0d file %s %s)",
               label, mf, mh, h, file_name(f), supervisor ? "seip" : "meip");
    end
    msi_write(h, f, b, t_dummy);
    fabric_cycles(40);
    if (probe_top_id(h, f) != a || probe_top_busy(h, f)) begin
      fail($sformatf(
           "%s: top identity of %s is %0d, expected %0d", label, where, probe_top_id(h, f), a));
    end
    // Random hart phase for the claim
    repeat ($urandom_range(1, 60)) @(posedge clk_hart[h/HartsPerCluster]);
    claim(h, f, a, b, label);
    fabric_cycles($urandom_range(10, 70));
    fork
      claim(h, f, b, 0, label);
      ports[h].wait_line(supervisor, 1'b0, Limit, t_port, port_seen);
    join
    if (!port_seen) begin
      fail($sformatf("%s: %s: line still high after both claims", label, where_of(h, f)));
    end
  endtask

  // -----------------------------------------------------------------------------------------------
  // Wired edge to IMSIC pending
  // -----------------------------------------------------------------------------------------------
  task automatic aplic_setup();
    logic [43:0] mbase;  // page numbers of the two regions
    logic [43:0] sbase;
    mbase = 44'(Cfg.ImsicMBase >> 12);
    sbase = 44'(Cfg.ImsicSBase >> 12);
    aplic_write(0, OffDomaincfg, DomaincfgIeDm);
    aplic_write(0, OffMmsiaddrcfg, mbase[31:0]);
    aplic_write(0, OffMmsiaddrcfgh,
                (32'(Cfg.GroupShift) << 24) | (32'(Cfg.GroupBits) << 16) |
                (32'(Cfg.HartIdxBits) << 12) | 32'(mbase[43:32]));
    aplic_write(0, OffSmsiaddrcfg, sbase[31:0]);
    aplic_write(0, OffSmsiaddrcfgh, (32'(GuestSelW) << 20) | 32'(sbase[43:32]));
  endtask

  task automatic run_wired_rep(int unsigned rep);
    int unsigned     s;
    int unsigned     h;
    int unsigned     e;
    longint unsigned t_in;
    longint unsigned t_first;
    longint unsigned t_done;
    longint unsigned t_port;
    bit              done_seen;
    bit              port_seen;
    string           label;
    label = $sformatf("wired rep %0d", rep);
    s     = 1 + $urandom_range(NumSources - 1);
    h     = $urandom_range(NumHarts - 1);
    e     = 1 + $urandom_range(NumIds - 1);
    aplic_write(0, OffSourcecfg1 + 15'(4 * (s - 1)), SmEdge1);
    aplic_write(0, OffTarget1 + 15'(4 * (s - 1)), (32'(h) << 18) | 32'(e));
    aplic_write(0, OffSetienum, 32'(s));
    eidelivery_on(h, 0);
    eie_set(h, 0, e);
    if (eip_m[h][0] != '0 || fab_line(h, 1'b0) !== 1'b0) begin
      fail($sformatf("%s: hart %0d M file not empty before the edge", label, h));
      return;
    end
    fabric_cycles(40 + $urandom_range(100));  // idle block, random hart phase
    done_seen = 1'b0;
    t_done    = 0;
    fork
      begin : p_edge
        @(posedge clk_fabric);
        #(1 + $urandom_range(FabricPs - 2));
        irq[s-1] = 1'b1;
        t_in     = $time;
        @(posedge clk_fabric);
        t_first = $time;
      end
      begin : p_done
        for (int unsigned n = 0; n < Limit && !done_seen; n++) begin
          @(posedge clk_fabric);
          #1;
          if (probe_direct_done()) begin
            done_seen = 1'b1;
            t_done    = $time - 1;
          end
        end
      end
      ports[h].wait_line(1'b0, 1'b1, Limit, t_port, port_seen);
    join
    if (!done_seen) begin
      fail($sformatf(
           "%s: source %0d to hart %0d identity %0d: no direct-channel done", label, s, h, e));
    end else begin
      int unsigned m;
      m           = int'((t_done - t_first) / FabricPsL) + 1;
      worst_wired = max_u(worst_wired, m);
      n_wired++;
      $display("perf: %s: wired_to_pending %0d fabric cycles (source %0d hart %0d identity %0d)",
               label, m, s, h, e);
      $display(
          "perf: %s: input at %0d ps, first fabric edge %0d ps, done at %0d ps, meip at %0d ps",
          label, t_in, t_first, t_done, t_port);
    end
    eip_m[h][0][e] = 1'b1;
    if (!port_seen) begin
      fail($sformatf("%s: meip of hart %0d not raised", label, h));
    end
    claim(h, 0, e, 0, label);
    irq[s-1] = 1'b0;
    fabric_cycles(20);
    if (fab_line(h, 1'b0) !== 1'b0) fail($sformatf("%s: meip of hart %0d still high", label, h));
  endtask

  // -----------------------------------------------------------------------------------------------
  // Aperture utilization
  // -----------------------------------------------------------------------------------------------
  bit          csr_traffic_stop;
  int unsigned csr_traffic_count[NumHarts];

  // eie reads and writes of random files and registers of hart h until csr_traffic_stop.
  task automatic csr_traffic(int unsigned h);
    csr_traffic_count[h] = 0;
    while (!csr_traffic_stop) begin
      int unsigned f;
      int unsigned k;
      f = $urandom_range(FilesPerHart - 1);
      k = $urandom_range(RegsPerArray - 1);
      if ($urandom_range(1) == 1) reg_access(1'b1, 1'b1, h, f, k, {$urandom, $urandom});
      else reg_access(1'b1, 1'b0, h, f, k, 64'h0);
      csr_traffic_count[h]++;
    end
  endtask

  // Reads back every eip and eie register of every file against the model.
  task automatic readback();
    for (int unsigned h = 0; h < NumHarts; h++) begin
      automatic int unsigned hh = h;
      fork
        begin
          for (int unsigned f = 0; f < FilesPerHart; f++) begin
            for (int unsigned k = 0; k < RegsPerArray; k++) begin
              reg_access(1'b0, 1'b0, hh, f, k, 64'h0);
              reg_access(1'b1, 1'b0, hh, f, k, 64'h0);
            end
          end
        end
      join_none
    end
    wait fork;
  endtask

  // The claiming hart of the loaded run: claims its M file, preloaded with ascending identities,
  // back to back with a short random gap, checking each answer and the next top.
  localparam int unsigned LoadedClaims = 24;
  int unsigned claim_ids[LoadedClaims];

  task automatic claim_load(int unsigned h);
    fabric_cycles(200);  // the stream running
    for (int unsigned j = 0; j < LoadedClaims && !csr_traffic_stop; j++) begin
      claim(h, 0, claim_ids[j], (j + 1 < LoadedClaims) ? claim_ids[j+1] : 0, "loaded");
      repeat ($urandom_range(0, 8)) @(posedge clk_hart[h/HartsPerCluster]);
    end
  endtask

  task automatic run_util(bit with_csr, bit with_claims, string name, output real result,
                          output bit done);
    int unsigned        num;
    int unsigned        claimer;
    esk_pkg::axi_addr_t addr    [];
    esk_pkg::axi_data_t data    [];
    esk_pkg::axi_id_t   id      [];
    longint unsigned    span;
    int unsigned        lo;
    int unsigned        hi;
    done   = 1'b0;
    result = 0.0;
    if (!$value$plusargs("writes=%d", num)) num = 10000;
    if (num < 256) num = 256;
    addr    = new[num];
    data    = new[num];
    id      = new[num];
    claimer = with_claims ? $urandom_range(NumHarts - 1) : NumHarts;
    if (with_claims) begin
      // Ascending identities in the claimer's M file, which the stream does not write.
      logic        [NumIds:0] pick;
      int unsigned            n_pick;
      pick   = '0;
      n_pick = 0;
      while (n_pick < LoadedClaims) begin
        // An identity 1..NumIds; the upper bits of the 32-bit draw are always zero.
        /* verilator lint_off UNUSEDSIGNAL */
        int unsigned r;
        /* verilator lint_on UNUSEDSIGNAL */
        r = 1 + $urandom_range(NumIds - 1);
        if (!pick[r]) begin
          pick[r] = 1'b1;
          n_pick++;
        end
      end
      n_pick = 0;
      for (int unsigned i = 1; i <= NumIds; i++) begin
        if (pick[i]) begin
          claim_ids[n_pick] = i;
          n_pick++;
        end
      end
      // The earlier streams and CSR traffic left pending and enabled bits in the file: clear it.
      for (int unsigned k = 0; k < RegsPerArray; k++) begin
        reg_access(1'b0, 1'b1, claimer, 0, k, 64'h0);
        reg_access(1'b1, 1'b1, claimer, 0, k, 64'h0);
      end
      eidelivery_on(claimer, 0);
      for (int unsigned j = 0; j < LoadedClaims; j++) begin
        // The handshake time of these writes is not needed.
        /* verilator lint_off UNUSEDSIGNAL */
        longint unsigned t_dummy;
        /* verilator lint_on UNUSEDSIGNAL */
        eie_set(claimer, 0, claim_ids[j]);
        msi_write(claimer, 0, claim_ids[j], t_dummy);
      end
      fabric_cycles(40);
      if (probe_top_id(claimer, 0) != claim_ids[0]) begin
        fail($sformatf(
             "%s: top identity %0d of the claimer, expected %0d",
             name,
             probe_top_id(
                 claimer, 0
             ),
             claim_ids[0]
             ));
      end
    end
    for (int unsigned i = 0; i < num; i++) begin
      int unsigned h;
      int unsigned f;
      int unsigned ident;
      h = $urandom_range(NumHarts - 1);
      f = $urandom_range(FilesPerHart - 1);
      if (h == claimer && f == 0) f = 1;
      ident              = 1 + $urandom_range(NumIds - 1);
      addr[i]            = file_addr(h, f);
      data[i]            = 64'(ident);
      id[i]              = 8'($urandom_range(7));
      eip_m[h][f][ident] = 1'b1;
    end
    fabric_cycles(50);
    csr_traffic_stop = 1'b0;
    if (with_csr) begin
      for (int unsigned h = 0; h < NumHarts; h++) begin
        automatic int unsigned hh = h;
        if (h != claimer) begin
          fork
            csr_traffic(hh);
          join_none
        end
      end
      fabric_cycles(100);  // CSR traffic running on every hart before the first write
    end
    if (with_claims) begin
      automatic int unsigned hc = claimer;
      loaded_phase = 1'b1;
      fork
        claim_load(hc);
      join_none
    end
    imsic.stream(addr, data, id, 8'h0F, 3'd2, Limit);
    csr_traffic_stop = 1'b1;
    wait fork;
    if (imsic.abort) begin
      fail($sformatf("%s: the write stream stalled (%0d B responses of %0d)", name, imsic.n_b, num
           ));
      return;
    end
    if (imsic.n_b != num || imsic.n_b_bad != 0) begin
      fail($sformatf(
           "%s: %0d B responses, %0d not OKAY or on an ID with no write outstanding",
           name,
           imsic.n_b,
           imsic.n_b_bad
           ));
    end
    span   = (imsic.t_w[num-1] - imsic.t_first_valid) / FabricPsL + 1;
    result = 100.0 * real'(num) / real'(span);
    done   = 1'b1;
    $display("perf: %s: %0d writes in %0d fabric cycles", name, num, span);
    loaded_phase = 1'b0;
    if (with_claims && n_claim_loaded < LoadedClaims) begin
      fail($sformatf(
           "%s: %0d claims during the stream, expected %0d", name, n_claim_loaded, LoadedClaims));
    end
    if (with_csr) begin
      for (int unsigned h = 0; h < NumHarts; h++) begin
        if (h != claimer && csr_traffic_count[h] == 0)
          fail($sformatf("%s: no CSR access on hart %0d", name, h));
      end
      begin
        int unsigned total;
        int unsigned least;
        total = 0;
        least = csr_traffic_count[0];
        for (int unsigned h = 0; h < NumHarts; h++) begin
          total += csr_traffic_count[h];
          if (csr_traffic_count[h] < least) least = csr_traffic_count[h];
        end
        $display("perf: %s: %0d eie accesses during the stream, at least %0d on each hart", name,
                 total, least);
      end
    end
    // Steady state: writes 64..num-65 on each channel.
    lo = 64;
    hi = num - 65;
    for (int unsigned chan = 0; chan < 2; chan++) begin
      longint unsigned cyc;
      longint unsigned stall;
      longint unsigned gap;
      real             rate;
      string           chan_name;
      chan_name = (chan == 0) ? "AW" : "W";
      stall = 0;
      cyc = ((chan == 0) ? imsic.t_aw[hi] - imsic.t_aw[lo] : imsic.t_w[hi] - imsic.t_w[lo]) /
          FabricPsL + 1;
      for (int unsigned i = lo; i < hi; i++) begin
        gap = ((chan == 0) ? imsic.t_aw[i+1] - imsic.t_aw[i] : imsic.t_w[i+1] - imsic.t_w[i]) /
            FabricPsL;
        if (gap - 1 > stall) stall = gap - 1;
      end
      rate = 100.0 * real'(hi - lo + 1) / real'(cyc);
      $display("perf: %s: steady state %s: %0d writes in %0d cycles (%.2f%%), longest stall %0d",
               name, chan_name, hi - lo + 1, cyc, rate, stall);
      if (rate < real'(BoundUtil)) begin
        if (Enforce) begin
          fail($sformatf(
               "%s: steady-state %s acceptance %.2f%% is below one write per cycle",
               name,
               chan_name,
               rate
               ));
        end else begin
          $display("note: %s steady state below the bound; not enforced at this configuration",
                   name);
        end
      end
    end
    fabric_cycles(100);
    readback();
  endtask

  // -----------------------------------------------------------------------------------------------
  // Report
  // -----------------------------------------------------------------------------------------------
  task automatic report_latency(string name, int unsigned n, int unsigned worst,
                                int unsigned bound);
    if (n == 0) begin
      fail($sformatf("%s: no measurement", name));
      return;
    end
    $display("PERF %s %0d cycles target %0d", name, worst, bound);
    if (worst > bound) begin
      if (Enforce) fail($sformatf("%s: %0d cycles, target %0d", name, worst, bound));
      else $display("note: %s misses its bound; not enforced at this configuration", name);
    end
  endtask

  task automatic report_util(string name, bit done, real value);
    if (!done) begin
      fail($sformatf("%s: no measurement", name));
      return;
    end
    $display("PERF %s %.2f %% target %0d", name, value, BoundUtil);
    if (value < real'(BoundUtil)) begin
      if (Enforce) fail($sformatf("%s: %.2f%%, target %0d%%", name, value, BoundUtil));
      else $display("note: %s misses its bound; not enforced at this configuration", name);
    end
  endtask

  // A latency in ps against a bound in ps (bound_text names its cycles).
  task automatic report_ps(string name, int unsigned n, longint unsigned worst,
                           longint unsigned bound, string bound_text);
    if (n == 0) begin
      fail($sformatf("%s: no measurement", name));
      return;
    end
    $display("PERF %s %0d ps target %0d (%s, hart %0d ps)", name, worst, bound, bound_text,
             hart_ps);
    if (worst > bound) begin
      if (Enforce)
        fail($sformatf("%s: %0d ps, target %0d ps (%s)", name, worst, bound, bound_text));
      else $display("note: %s misses its bound; not enforced at this configuration", name);
    end
  endtask

  // -----------------------------------------------------------------------------------------------
  // Scenarios of +scenario=<name>
  // -----------------------------------------------------------------------------------------------
  // In a build of their own (+define+ESK_PERF_SCENARIOS), so that the tensor-array build of
  // the figures above stays small.
`ifdef ESK_PERF_SCENARIOS
  `include "tb_aia_perf_traffic.svh"
  `include "tb_aia_perf_ext_stall.svh"
`else
  // No external target in the figures above: the MSI manager port is answered by nothing
  // (the scenario ext_stall has a responder of its own).
  assign msi_rsp = '0;
`endif

  // -----------------------------------------------------------------------------------------------
  // Test
  // -----------------------------------------------------------------------------------------------
  initial begin : p_main
    int unsigned seed;
    int unsigned reps;
    int unsigned n;
    bit          with_loaded;
    string       bounds;
    string       scenario;
    irq                   = '0;
    worst_msi_fabric      = 0;
    worst_msi_hart        = 0;
    worst_wired           = 0;
    worst_claim           = 0;
    worst_next_top        = 0;
    n_msi                 = 0;
    n_wired               = 0;
    n_claim               = 0;
    n_next_top            = 0;
    util                  = 0.0;
    util_csr              = 0.0;
    util_done             = 1'b0;
    util_csr_done         = 1'b0;
    util_claim            = 0.0;
    util_claim_done       = 1'b0;
    loaded_phase          = 1'b0;
    worst_claim_loaded    = 0;
    worst_next_top_loaded = 0;
    n_claim_loaded        = 0;
    n_next_top_loaded     = 0;
    csr_traffic_stop      = 1'b0;
    for (int unsigned h = 0; h < NumHarts; h++) begin
      csr_traffic_count[h] = 0;
      for (int unsigned f = 0; f < FilesPerHart; f++) begin
        eip_m[h][f] = '0;
        eie_m[h][f] = '0;
      end
    end
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("reps=%d", reps)) reps = 8;
    with_loaded = $test$plusargs("loaded");
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "";
    #2;  // the interfaces' handles and hart_ps are set at time 0
    bounds = Enforce ? "enforced" : "printed, not enforced";
    $display("tb_aia_perf: seed %0d, fabric %0d ps, hart %0d ps, always-on %0d ps, bounds %s",
             seed, FabricPs, hart_ps, AonPs, bounds);
    imsic = new(i_imsic_if, FabricPsL / 2);
    aplic = new(i_aplic_if, FabricPsL / 2);
    imsic.start();
    aplic.start();
    for (int unsigned h = 0; h < NumHarts; h++) begin
      ports[h] = new(csr_vifs[h], lines_vifs[h], h);
      ports[h].start();
    end
    // Reset release and the RAM clear sweeps
    wait (rst_fabric_n === 1'b1 && rst_aon_n === 1'b1 && &rst_hart_n);
    n = 0;
    while (probe_init_done() !== 1'b1) begin
      @(posedge clk_fabric);
      n++;
      if (n > 20000) begin
        $display("FAIL: the file bank and APLIC did not finish their reset sweeps");
        $fatal(1, "FAIL");
      end
    end
    fabric_cycles(50);

    if (scenario != "") begin
      $display("tb_aia_perf: scenario %s", scenario);
`ifdef ESK_PERF_SCENARIOS
      if (scenario == "patterns") run_patterns();
      else if (scenario == "claim_all") run_claim_all();
      else if (scenario == "ext_stall") run_ext_stall(reps);
      else fail($sformatf("unknown +scenario=%s", scenario));
`else
      fail($sformatf("+scenario=%s needs the build with +define+ESK_PERF_SCENARIOS", scenario));
`endif
      if (scenario != "ext_stall" && msi_master_used)
        fail("a message went out of the MSI master port");
      if (num_fail != 0) begin
        $display("FAIL: %0d checks failed", num_fail);
        $fatal(1, "FAIL");
      end
      $display("PASS");
      $finish;
    end
    for (int unsigned r = 0; r < reps; r++) run_msi_rep(r);
    aplic_setup();
    for (int unsigned r = 0; r < reps; r++) run_wired_rep(r);
    run_util(1'b0, 1'b0, "aperture_util", util, util_done);
    run_util(1'b1, 1'b0, "aperture_util_csr", util_csr, util_csr_done);
    if (with_loaded) run_util(1'b1, 1'b1, "aperture_util_claim", util_claim, util_claim_done);
    if (msi_master_used) fail("a message went out of the MSI master port");

    report_util("aperture_util", util_done, util);
    report_util("aperture_util_csr", util_csr_done, util_csr);
    if (with_loaded) report_util("aperture_util_claim", util_claim_done, util_claim);
    report_latency("msi_to_meip_fabric", n_msi, worst_msi_fabric, BoundMsiFabric);
    report_latency("msi_to_meip_hart", n_msi, worst_msi_hart, BoundMsiHart);
    report_latency("wired_to_pending", n_wired, worst_wired, BoundWired);
    report_latency("claim_response", n_claim, worst_claim, BoundClaim);
    report_latency("next_top", n_next_top, worst_next_top, BoundNextTop);
    if (with_loaded) begin
      report_latency("claim_response_loaded", n_claim_loaded, worst_claim_loaded, BoundClaim);
      report_latency("next_top_loaded", n_next_top_loaded, worst_next_top_loaded, BoundNextTop);
    end
    if (num_fail != 0) begin
      $display("FAIL: %0d checks failed", num_fail);
      $fatal(1, "FAIL");
    end
    $display("PASS");
    $finish;
  end

endmodule

`default_nettype wire
