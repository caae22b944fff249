`default_nettype none
`timescale 1ps / 1ps
// tb_gate_top: gate-level bench of the bring-up configuration's synthesized netlist (Icarus, the
// ASAP7 cell models), self-checking and directed; expected values are typed from the register
// specification. Two tests, smoke by default and xreset with +xreset:
//   xreset: from an all-X start (every flop, latch and input X), the resets assert with the
//     port payloads and valids still X; the inputs go idle before release (payloads stay X);
//     then 400 fabric cycles of idle.
//   smoke: MSIs through the aperture (hart 0 machine file little-endian, hart 1 supervisor file
//     big-endian, hart 0 guest file 1), each line, topei and claim at the hart port; a wired
//     edge of source 1 through the root APLIC domain in MSI delivery mode (set up over the
//     APLIC AXI port) to hart 0's machine file and its claim; a Q-channel quiesce accepted and
//     left; an MSI after it.
// Both check, at every falling edge of the fabric and the hart clock from the release of the
// resets on, that every control output is 0 or 1: the AXI valids and readies, the hart port's
// readies, valids and lines, QACCEPTn, QDENY, QACTIVE and the wake requests.
// Clocks: fabric 2.0 ns, hart 2.222 ns, always-on 10 ns. Inputs change at falling edges.
// Watchdog: 200,000 fabric cycles. Result: the last line "GATE <test> PASS" or "GATE <test>
// FAIL <n> errors".

module tb_gate_top;

  localparam int unsigned NumHarts = 2;  // the bring-up configuration
  localparam int unsigned NumSources = 32;
  localparam int unsigned FabricPs = 2000;
  localparam int unsigned HartPs = 2222;
  localparam int unsigned AonPs = 10000;
  localparam int unsigned WatchdogCycles = 200_000;
  localparam int unsigned WaitCycles = 400;  // longest wait for one response or line

  // The port structs of esk_pkg (Icarus does not read the package): the AXI channels, the CSR
  // request and response with the port encodings. Their widths are checked against the
  // netlist's ports at elaboration.
  typedef struct packed {
    logic [7:0]  id;
    logic [63:0] addr;
    logic [7:0]  len;
    logic [2:0]  size;
    logic [1:0]  burst;
    logic        lock;
    logic [3:0]  cache;
    logic [2:0]  prot;
    logic [3:0]  qos;
  } axi_ax_t;
  typedef struct packed {
    logic [63:0] data;
    logic [7:0]  strb;
    logic        last;
  } axi_w_t;
  typedef struct packed {
    logic [7:0] id;
    logic [1:0] resp;
  } axi_b_t;
  typedef struct packed {
    logic [7:0]  id;
    logic [63:0] data;
    logic [1:0]  resp;
    logic        last;
  } axi_r_t;
  typedef struct packed {
    axi_ax_t aw;
    logic    aw_valid;
    axi_w_t  w;
    logic    w_valid;
    logic    b_ready;
    axi_ax_t ar;
    logic    ar_valid;
    logic    r_ready;
  } axi_req_t;
  typedef struct packed {
    logic   aw_ready;
    logic   w_ready;
    axi_b_t b;
    logic   b_valid;
    logic   ar_ready;
    axi_r_t r;
    logic   r_valid;
  } axi_rsp_t;
  typedef struct packed {
    logic [1:0]  op;
    logic [1:0]  csr;
    logic [1:0]  priv;
    logic [5:0]  vgein;
    logic [11:0] isel;
    logic [63:0] wdata;
  } csr_req_t;
  typedef struct packed {
    logic [63:0] rdata;
    logic        error;
  } csr_rsp_t;
  localparam logic [1:0] OpRead = 2'd0;
  localparam logic [1:0] OpWrite = 2'd1;
  localparam logic [1:0] RegIreg = 2'd0;
  localparam logic [1:0] RegTopei = 2'd1;
  localparam logic [1:0] RegHgeip = 2'd2;
  localparam logic [1:0] RegHgeie = 2'd3;
  localparam logic [1:0] PrivM = 2'd0;
  localparam logic [1:0] PrivS = 2'd1;
  localparam logic [1:0] PrivVs = 2'd2;

  // Register specification: IMSIC pages, APLIC root domain registers, CSR-port registers.
  localparam logic [63:0] ImsicM = 64'h2000_0000;  // hart h machine file: + h * 0x1000
  localparam logic [63:0] ImsicS = 64'h2400_0000;  // hart h file k: + h * 0x2000 + k * 0x1000
  localparam logic [63:0] AplicRoot = 64'h0C00_0000;
  localparam logic [15:0] OffDomaincfg = 16'h0000;
  localparam logic [15:0] OffSourcecfg1 = 16'h0004;
  localparam logic [15:0] OffMmsiaddrcfg = 16'h1BC0;
  localparam logic [15:0] OffMmsiaddrcfgh = 16'h1BC4;
  localparam logic [15:0] OffSetip0 = 16'h1C00;
  localparam logic [15:0] OffInClrip0 = 16'h1D00;
  localparam logic [15:0] OffSetienum = 16'h1EDC;
  localparam logic [15:0] OffTarget1 = 16'h3004;
  localparam logic [11:0] IselEidelivery = 12'h070;
  localparam logic [11:0] IselEie0 = 12'h0C0;

  // -----------------------------------------------------------------------------------------------
  // Clocks, resets and ports
  // -----------------------------------------------------------------------------------------------
  logic clk_fabric = 1'b0;
  logic clk_hart = 1'b0;
  logic clk_aon = 1'b0;
  always #(FabricPs / 2) clk_fabric = !clk_fabric;
  always #(HartPs / 2) clk_hart = !clk_hart;
  always #(AonPs / 2) clk_aon = !clk_aon;

  logic                              rst_fabric_n;
  logic                              rst_hart_n;
  logic                              rst_aon_n;
  logic                              test_en;
  axi_req_t                          imsic_req;
  axi_rsp_t                          imsic_rsp;
  axi_req_t                          aplic_req;
  axi_rsp_t                          aplic_rsp;
  axi_req_t                          msi_req;
  axi_rsp_t                          msi_rsp;
  logic     [        NumSources-1:0] irq;
  csr_req_t [          NumHarts-1:0] csr_req;
  logic     [          NumHarts-1:0] csr_req_valid;
  logic     [          NumHarts-1:0] csr_req_ready;
  csr_rsp_t [          NumHarts-1:0] csr_rsp;
  logic     [          NumHarts-1:0] csr_rsp_valid;
  logic     [          NumHarts-1:0] csr_rsp_ready;
  logic     [          NumHarts-1:0] meip;
  logic     [          NumHarts-1:0] seip;
  logic     [          NumHarts-1:0] geip;  // one guest file per hart
  logic     [          NumHarts-1:0] sgeip;
  logic                              qreqn;
  logic                              qacceptn;
  logic                              qdeny;
  logic                              qactive;
  logic                              wake_req;
  logic                              wake_ack;

  // The netlist's ports are the flattened structs; unpacked per-hart arrays have hart 0 in the
  // most significant slice.
  logic     [2*$bits(csr_rsp_t)-1:0] csr_rsp_flat;
  logic     [          NumHarts-1:0] geip_flat;
  assign csr_rsp[0] = csr_rsp_flat[2*$bits(csr_rsp_t)-1-:$bits(csr_rsp_t)];
  assign csr_rsp[1] = csr_rsp_flat[$bits(csr_rsp_t)-1:0];
  assign geip       = {geip_flat[0], geip_flat[1]};

  esk_aia_top i_dut (
      .clk_fabric_i        (clk_fabric),
      .rst_fabric_ni       (rst_fabric_n),
      .clk_hart_i          (clk_hart),
      .rst_hart_ni         (rst_hart_n),
      .clk_aon_i           (clk_aon),
      .rst_aon_ni          (rst_aon_n),
      .test_en_i           (test_en),
      .imsic_axi_req_i     (imsic_req),
      .imsic_axi_rsp_o     (imsic_rsp),
      .aplic_axi_req_i     (aplic_req),
      .aplic_axi_rsp_o     (aplic_rsp),
      .msi_axi_req_o       (msi_req),
      .msi_axi_rsp_i       (msi_rsp),
      .irq_i               (irq),
      .hart_csr_req_i      ({csr_req[0], csr_req[1]}),
      .hart_csr_req_valid_i(csr_req_valid),
      .hart_csr_req_ready_o(csr_req_ready),
      .hart_csr_rsp_o      (csr_rsp_flat),
      .hart_csr_rsp_valid_o(csr_rsp_valid),
      .hart_csr_rsp_ready_i(csr_rsp_ready),
      .hart_meip_o         (meip),
      .hart_seip_o         (seip),
      .hart_geip_o         (geip_flat),
      .hart_sgeip_o        (sgeip),
      .qreqn_i             (qreqn),
      .qacceptn_o          (qacceptn),
      .qdeny_o             (qdeny),
      .qactive_o           (qactive),
      .wake_req_o          (wake_req),
      .wake_ack_i          (wake_ack)
  );

  // -----------------------------------------------------------------------------------------------
  // Checks
  // -----------------------------------------------------------------------------------------------
  // Port widths of the netlist, against the bench's port structs.
  localparam int unsigned NetAxiReqW = $bits(i_dut.imsic_axi_req_i);
  localparam int unsigned NetAxiRspW = $bits(i_dut.imsic_axi_rsp_o);
  localparam int unsigned NetCsrReqW = $bits(i_dut.hart_csr_req_i);
  localparam int unsigned NetCsrRspW = $bits(i_dut.hart_csr_rsp_o);
  localparam int unsigned NetIrqW = $bits(i_dut.irq_i);
  localparam int unsigned AxiReqW = $bits(axi_req_t);
  localparam int unsigned AxiRspW = $bits(axi_rsp_t);
  localparam int unsigned CsrReqW = $bits(csr_req_t);
  localparam int unsigned CsrRspW = $bits(csr_rsp_t);
  initial begin : p_widths
    if (NetAxiReqW != AxiReqW || NetAxiRspW != AxiRspW || NetCsrReqW != NumHarts * CsrReqW
        || NetCsrRspW != NumHarts * CsrRspW || NetIrqW != NumSources) begin
      $display("GATE FAIL: the netlist's port widths differ from the bench's port structs");
      $finish;
    end
  end

  int unsigned errors = 0;
  string       test_name;
  logic        checking = 1'b0;

  task automatic error(input string msg);
    errors++;
    if (errors <= 20) $display("ERROR %0t ps: %s", $time, msg);
  endtask

  // Every control output: valids, readies, lines, the Q-channel and the wake request.
  function automatic logic [31:0] controls();
    return {
      imsic_rsp.aw_ready,
      imsic_rsp.w_ready,
      imsic_rsp.b_valid,
      imsic_rsp.ar_ready,
      imsic_rsp.r_valid,
      aplic_rsp.aw_ready,
      aplic_rsp.w_ready,
      aplic_rsp.b_valid,
      aplic_rsp.ar_ready,
      aplic_rsp.r_valid,
      msi_req.aw_valid,
      msi_req.w_valid,
      msi_req.b_ready,
      msi_req.ar_valid,
      msi_req.r_ready,
      csr_req_ready,
      csr_rsp_valid,
      meip,
      seip,
      geip,
      sgeip,
      qacceptn,
      qdeny,
      qactive,
      wake_req
    };
  endfunction

  always @(negedge clk_fabric or negedge clk_hart) begin
    if (checking && $isunknown(controls()))
      error($sformatf("control output unknown: %b", controls()));
  end

  int unsigned fabric_cycles = 0;
  always @(posedge clk_fabric) begin
    fabric_cycles <= fabric_cycles + 1;
    if (fabric_cycles == WatchdogCycles) begin
      error("watchdog: test did not finish");
      finish();
    end
  end

  task automatic finish();
    if (errors == 0) $display("GATE %s PASS", test_name);
    else $display("GATE %s FAIL %0d errors", test_name, errors);
    $finish;
  endtask

  // -----------------------------------------------------------------------------------------------
  // Port tasks
  // -----------------------------------------------------------------------------------------------
  // One single-beat AXI write: AW and W together, then the B response.
  task automatic axi_write(input bit aplic, input logic [63:0] addr, input logic [63:0] data,
                           input logic [7:0] strb, input logic [2:0] size, output logic [1:0] resp);
    axi_req_t    req;
    axi_rsp_t    rsp;
    bit          aw_done = 0;
    bit          w_done = 0;
    int unsigned n = 0;
    @(negedge clk_fabric);
    req          = aplic ? aplic_req : imsic_req;
    req.aw       = '0;
    req.aw.addr  = addr;
    req.aw.size  = size;
    req.aw.burst = 2'b01;  // INCR
    req.aw_valid = 1'b1;
    req.w.data   = data;
    req.w.strb   = strb;
    req.w.last   = 1'b1;
    req.w_valid  = 1'b1;
    req.b_ready  = 1'b1;
    if (aplic) aplic_req = req;
    else imsic_req = req;
    while (!(aw_done && w_done)) begin
      #1;
      rsp = aplic ? aplic_rsp : imsic_rsp;
      @(posedge clk_fabric);
      aw_done |= rsp.aw_ready;
      w_done |= rsp.w_ready;
      @(negedge clk_fabric);
      req = aplic ? aplic_req : imsic_req;
      if (aw_done) req.aw_valid = 1'b0;
      if (w_done) req.w_valid = 1'b0;
      if (aplic) aplic_req = req;
      else imsic_req = req;
      if (++n == WaitCycles) begin
        error($sformatf("AXI write %h: no AW/W handshake", addr));
        return;
      end
    end
    n = 0;
    forever begin
      #1;
      rsp = aplic ? aplic_rsp : imsic_rsp;
      @(posedge clk_fabric);
      if (rsp.b_valid === 1'b1) break;
      if (++n == WaitCycles) begin
        error($sformatf("AXI write %h: no B", addr));
        return;
      end
    end
    resp = rsp.b.resp;
  endtask

  // One single-beat AXI read at the APLIC port.
  task automatic aplic_read(input logic [63:0] addr, output logic [63:0] data,
                            output logic [1:0] resp);
    int unsigned n = 0;
    @(negedge clk_fabric);
    aplic_req.ar       = '0;
    aplic_req.ar.addr  = addr;
    aplic_req.ar.size  = 3'd2;
    aplic_req.ar.burst = 2'b01;
    aplic_req.ar_valid = 1'b1;
    aplic_req.r_ready  = 1'b1;
    forever begin
      #1;
      if (aplic_rsp.ar_ready === 1'b1) begin
        @(negedge clk_fabric);
        break;
      end
      @(negedge clk_fabric);
      if (++n == WaitCycles) begin
        error($sformatf("AXI read %h: no AR handshake", addr));
        return;
      end
    end
    aplic_req.ar_valid = 1'b0;
    n                  = 0;
    forever begin
      #1;
      if (aplic_rsp.r_valid === 1'b1) break;
      @(negedge clk_fabric);
      if (++n == WaitCycles) begin
        error($sformatf("AXI read %h: no R", addr));
        return;
      end
    end
    data = aplic_rsp.r.data;
    resp = aplic_rsp.r.resp;
    @(negedge clk_fabric);
  endtask

  // A 32-bit APLIC register: its byte lanes in the 64-bit word (register specification, "Bus
  // rules of the APLIC slave").
  task automatic aplic_wr(input logic [15:0] off, input logic [31:0] value);
    logic [63:0] addr = AplicRoot + off;
    logic [ 1:0] resp;
    axi_write(1'b1, addr, addr[2] ? {value, 32'h0} : {32'h0, value}, addr[2] ? 8'hF0 : 8'h0F, 3'd2,
              resp);
    if (resp !== 2'b00) error($sformatf("APLIC write %h: resp %b, expected OKAY", addr, resp));
  endtask

  task automatic aplic_check(input logic [15:0] off, input logic [31:0] expected);
    logic [63:0] addr = AplicRoot + off;
    logic [63:0] data;
    logic [ 1:0] resp;
    logic [31:0] value;
    aplic_read(addr, data, resp);
    value = addr[2] ? data[63:32] : data[31:0];
    if (resp !== 2'b00 || value !== expected) begin
      error($sformatf("APLIC read %h: %h resp %b, expected %h OKAY", addr, value, resp, expected));
    end
  endtask

  // An MSI into the aperture: seteipnum_le (lanes 0..3) or seteipnum_be (lanes 4..7,
  // byte-swapped) of the page.
  task automatic msi(input logic [63:0] page, input logic [31:0] id, input bit big_endian);
    logic [ 1:0] resp;
    logic [31:0] swapped = {id[7:0], id[15:8], id[23:16], id[31:24]};
    if (big_endian) axi_write(1'b0, page + 4, {swapped, 32'h0}, 8'hF0, 3'd2, resp);
    else axi_write(1'b0, page, {32'h0, id}, 8'h0F, 3'd2, resp);
    if (resp !== 2'b00) error($sformatf("MSI to %h: resp %b, expected OKAY", page, resp));
  endtask

  // One CSR access at hart h's port; checks rdata and error against the expected values.
  task automatic csr(input int h, input logic [1:0] op, input logic [1:0] csr_sel,
                     input logic [1:0] priv, input logic [5:0] vgein, input logic [11:0] isel,
                     input logic [63:0] wdata, input logic [63:0] expected);
    int unsigned n = 0;
    csr_req_t    req;
    csr_rsp_t    rsp;
    req.op    = op;
    req.csr   = csr_sel;
    req.priv  = priv;
    req.vgein = vgein;
    req.isel  = isel;
    req.wdata = wdata;
    @(negedge clk_hart);
    csr_req[h]       = req;
    csr_req_valid[h] = 1'b1;
    forever begin
      #1;
      if (csr_req_ready[h] === 1'b1) begin
        @(negedge clk_hart);
        break;
      end
      @(negedge clk_hart);
      if (++n == WaitCycles) begin
        error($sformatf("hart %0d CSR: no request handshake", h));
        return;
      end
    end
    csr_req_valid[h] = 1'b0;
    n                = 0;
    forever begin
      #1;
      if (csr_rsp_valid[h] === 1'b1) break;
      @(negedge clk_hart);
      if (++n == WaitCycles) begin
        error($sformatf("hart %0d CSR: no response", h));
        return;
      end
    end
    rsp = csr_rsp[h];
    if (rsp.error !== 1'b0 || rsp.rdata !== expected) begin
      error($sformatf(
            "hart %0d CSR op %0d csr %0d isel %h: rdata %h error %b, expected %h",
            h,
            op,
            csr_sel,
            isel,
            rsp.rdata,
            rsp.error,
            expected
            ));
    end
    @(negedge clk_hart);
  endtask

  // Line "which" of hart h: meip, seip, geip (guest 1) or sgeip.
  localparam int LineM = 0;
  localparam int LineS = 1;
  localparam int LineG = 2;
  localparam int LineSg = 3;
  function automatic logic line(input int which, input int h);
    if (which == LineM) return meip[h];
    if (which == LineS) return seip[h];
    if (which == LineG) return geip[h];
    return sgeip[h];
  endfunction

  // Waits until a line has the value, within WaitCycles hart cycles.
  task automatic wait_line(input int which, input int h, input logic value);
    int unsigned n = 0;
    while (line(
        which, h
    ) !== value) begin
      @(negedge clk_hart);
      if (++n == WaitCycles) begin
        error($sformatf(
              "line %0d (0 meip, 1 seip, 2 geip, 3 sgeip) of hart %0d did not become %b",
              which,
              h,
              value
              ));
        return;
      end
    end
  endtask

  task automatic expect_lines(input logic [NumHarts-1:0] m, input logic [NumHarts-1:0] s,
                              input logic [NumHarts-1:0] g, input logic [NumHarts-1:0] sg);
    if ({meip, seip, geip, sgeip} !== {m, s, g, sg}) begin
      error($sformatf(
            "lines meip %b seip %b geip %b sgeip %b, expected %b %b %b %b",
            meip,
            seip,
            geip,
            sgeip,
            m,
            s,
            g,
            sg
            ));
    end
  endtask

  // topei value of identity i: the identity in 26:16 and again in 10:0.
  function automatic logic [63:0] topei(input int unsigned i);
    return 64'((i << 16) | i);
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Tests
  // -----------------------------------------------------------------------------------------------
  task automatic idle_inputs(input bit payload_x);
    test_en            = 1'b0;
    imsic_req          = payload_x ? 'x : '0;
    aplic_req          = payload_x ? 'x : '0;
    msi_rsp            = payload_x ? 'x : '0;
    csr_req            = payload_x ? 'x : '0;
    imsic_req.aw_valid = 1'b0;
    imsic_req.w_valid  = 1'b0;
    imsic_req.ar_valid = 1'b0;
    imsic_req.b_ready  = 1'b1;
    imsic_req.r_ready  = 1'b1;
    aplic_req.aw_valid = 1'b0;
    aplic_req.w_valid  = 1'b0;
    aplic_req.ar_valid = 1'b0;
    aplic_req.b_ready  = 1'b1;
    aplic_req.r_ready  = 1'b1;
    msi_rsp.aw_ready   = 1'b0;
    msi_rsp.w_ready    = 1'b0;
    msi_rsp.b_valid    = 1'b0;
    msi_rsp.ar_ready   = 1'b0;
    msi_rsp.r_valid    = 1'b0;
    csr_req_valid      = '0;
    csr_rsp_ready      = '1;
    irq                = '0;
    qreqn              = 1'b1;
    wake_ack           = 1'b0;
  endtask

  task automatic reset_block(input bit inputs_x);
    rst_fabric_n = 1'bx;
    rst_hart_n   = 1'bx;
    rst_aon_n    = 1'bx;
    if (inputs_x) begin
      {test_en, imsic_req, aplic_req, msi_rsp, irq, csr_req_valid, csr_rsp_ready} = 'x;
      {qreqn, wake_ack, csr_req}                                                  = 'x;
    end else begin
      idle_inputs(1'b0);
    end
    #5000;
    rst_fabric_n = 1'b0;
    rst_hart_n   = 1'b0;
    rst_aon_n    = 1'b0;
    repeat (5) @(negedge clk_aon);
    idle_inputs(inputs_x);
    @(negedge clk_aon);
    rst_fabric_n = 1'b1;
    rst_hart_n   = 1'b1;
    rst_aon_n    = 1'b1;
    checking     = 1'b1;
  endtask

  task automatic test_smoke();
    int unsigned n;
    $display("%0t ps: smoke: hart 0 machine file, identity 5", $time);
    // Hart 0, machine file, identity 5, little-endian.
    csr(0, OpWrite, RegIreg, PrivM, 0, IselEidelivery, 1, 0);
    csr(0, OpWrite, RegIreg, PrivM, 0, IselEie0, 1 << 5, 0);
    msi(ImsicM, 5, 1'b0);
    wait_line(LineM, 0, 1'b1);
    expect_lines(2'b01, 2'b00, 2'b00, 2'b00);
    csr(0, OpRead, RegTopei, PrivM, 0, 0, 0, topei(5));
    csr(0, OpWrite, RegTopei, PrivM, 0, 0, 0, topei(5));
    wait_line(LineM, 0, 1'b0);
    csr(0, OpRead, RegTopei, PrivM, 0, 0, 0, 0);

    $display("%0t ps: smoke: hart 1 supervisor file, identity 9, big-endian", $time);
    // Hart 1, supervisor file (page 0x2400_2000), identity 9, big-endian.
    csr(1, OpWrite, RegIreg, PrivS, 0, IselEidelivery, 1, 0);
    csr(1, OpWrite, RegIreg, PrivS, 0, IselEie0, 1 << 9, 0);
    msi(ImsicS + 64'h2000, 9, 1'b1);
    wait_line(LineS, 1, 1'b1);
    expect_lines(2'b00, 2'b10, 2'b00, 2'b00);
    csr(1, OpWrite, RegTopei, PrivS, 0, 0, 0, topei(9));
    wait_line(LineS, 1, 1'b0);

    $display("%0t ps: smoke: hart 0 guest file 1, identity 12", $time);
    // Hart 0, guest file 1 (page 0x2400_1000), identity 12; hgeie bit 1 makes sgeip follow.
    csr(0, OpWrite, RegIreg, PrivVs, 1, IselEidelivery, 1, 0);
    csr(0, OpWrite, RegIreg, PrivVs, 1, IselEie0, 1 << 12, 0);
    csr(0, OpWrite, RegHgeie, PrivM, 0, 0, 64'h2, 0);
    msi(ImsicS + 64'h1000, 12, 1'b0);
    wait_line(LineG, 0, 1'b1);
    wait_line(LineSg, 0, 1'b1);
    expect_lines(2'b00, 2'b00, 2'b01, 2'b01);
    csr(0, OpRead, RegHgeip, PrivM, 0, 0, 0, 64'h2);
    csr(0, OpWrite, RegTopei, PrivVs, 1, 0, 0, topei(12));
    wait_line(LineG, 0, 1'b0);
    wait_line(LineSg, 0, 1'b0);

    $display("%0t ps: smoke: wired edge of source 1, MSI mode, EIID 7", $time);
    // A wired edge on source 1 through the root domain in MSI delivery mode, aimed at hart 0's
    // machine file with EIID 7 (register specification, "IMSIC aperture": the bring-up
    // msiaddrcfg values that address the block's own files).
    aplic_wr(OffMmsiaddrcfg, 32'h0002_0000);
    aplic_wr(OffMmsiaddrcfgh, 32'h0000_1000);
    aplic_wr(OffDomaincfg, 32'h0000_0104);  // IE, DM = MSI
    aplic_check(OffDomaincfg, 32'h8000_0104);
    aplic_wr(OffSourcecfg1, 32'h0000_0004);  // Edge1
    aplic_check(OffSourcecfg1, 32'h0000_0004);
    aplic_wr(OffTarget1, 32'h0000_0007);  // hart index 0, EIID 7
    aplic_check(OffTarget1, 32'h0000_0007);
    aplic_wr(OffSetienum, 32'd1);
    csr(0, OpWrite, RegIreg, PrivM, 0, IselEie0, 1 << 7, 1 << 5);
    @(negedge clk_fabric);
    irq[0] = 1'b1;
    wait_line(LineM, 0, 1'b1);
    expect_lines(2'b01, 2'b00, 2'b00, 2'b00);
    aplic_check(OffSetip0, 32'h0000_0000);  // cleared when the MSI was sent
    aplic_check(OffInClrip0, 32'h0000_0002);  // the rectified input of source 1
    csr(0, OpWrite, RegTopei, PrivM, 0, 0, 0, topei(7));
    wait_line(LineM, 0, 1'b0);
    @(negedge clk_fabric);
    irq[0] = 1'b0;

    $display("%0t ps: smoke: Q-channel quiesce", $time);
    // Q-channel quiesce of the idle block: accepted, then left.
    repeat (200) @(negedge clk_fabric);
    @(negedge clk_aon);
    qreqn = 1'b0;
    n     = 0;
    while (qacceptn !== 1'b0 && qdeny !== 1'b1 && n < WaitCycles) begin
      @(negedge clk_aon);
      n++;
    end
    if (qacceptn !== 1'b0 || qdeny !== 1'b0) begin
      error($sformatf("quiesce: QACCEPTn %b QDENY %b, expected an accept", qacceptn, qdeny));
    end
    @(negedge clk_aon);
    qreqn = 1'b1;
    n     = 0;
    while (qacceptn !== 1'b1 && n < WaitCycles) begin
      @(negedge clk_aon);
      n++;
    end
    if (qacceptn !== 1'b1) error("quiesce exit: QACCEPTn did not rise");

    $display("%0t ps: smoke: MSI after the quiesce", $time);
    // An MSI after the quiesce: hart 0's machine file, identity 7 again.
    repeat (20) @(negedge clk_fabric);
    msi(ImsicM, 7, 1'b1);
    wait_line(LineM, 0, 1'b1);
    csr(0, OpWrite, RegTopei, PrivM, 0, 0, 0, topei(7));
    wait_line(LineM, 0, 1'b0);
    expect_lines(2'b00, 2'b00, 2'b00, 2'b00);
  endtask

  initial begin : p_main
    if ($test$plusargs("xreset")) begin
      test_name = "xreset";
      reset_block(1'b1);
      repeat (400) @(negedge clk_fabric);
      expect_lines(2'b00, 2'b00, 2'b00, 2'b00);
      if ({qacceptn, qdeny, wake_req} !== 3'b100) begin
        error($sformatf(
              "after reset: QACCEPTn %b QDENY %b wake %b, expected 1 0 0", qacceptn, qdeny, wake_req
              ));
      end
    end else begin
      test_name = "smoke";
      reset_block(1'b0);
      repeat (400) @(negedge clk_fabric);
      test_smoke();
    end
    finish();
  end

endmodule
