`default_nettype none
// esk_csr_engine: fabric-side CSR engine of one hart.
// Function: accepts one access from the fabric half of the hart's crossing (cycle A, on the
// free-running clock, so a gated cluster clock costs no cycle), decodes the crossing's held
// payload (esk_csr_decode) into the decode register (A + 1, on the gated clock, which the accept
// has requested) and performs it: errors, registers without identities, hgeip, hgeie (a flop here)
// and topei reads answer in A + 2; eip/eie become one CSR row operation, eidelivery/eithreshold
// one or two interrupt-register accesses, offered from A + 2. A claim (topei write, top_id != 0)
// offers the read-and-clear to the claim port from A + 3; its answer leaves in the cycle the file
// bank captures it (claim_taken_i) and stays owed until the hart has taken it (rsp_taken_i). A
// crossing reset first (xing_down_i), or at the capture, makes the rollback due: a Set of the
// claimed eip bit on the bank port, sent before anything else. The next access is taken after the
// operation has completed in the bank and, after a claim or a write, top_busy of the file is low;
// hold_i (cluster quiesce) stops new accesses.
// Latency: topei reads, hgeip, hgeie and errors in A + 2 (topei waits while top_busy); a claim at
// its capture, A + 3 at the earliest; row and ireg accesses the cycle their response arrives.
// Handshakes: req valid/ready; req_i is read until the answer is sent (the crossing holds it);
// rsp_valid_o only with rsp_ready_i. rsp_ready_i low during an access means the crossing was
// reset: the answer is dropped, and an access not yet executed (its operation not yet taken by a
// port) is abandoned, since req_i may change from then on.
// bank, ireg and claim requests held until taken. Every control input changes only at a rising
// edge of the fabric clock (the crossing's fabric half is reset in that clock).
module esk_csr_engine #(
    parameter esk_pkg::esk_cfg_t Cfg = esk_pkg::EskCfgTensorArray,
    parameter type csr_req_t = esk_pkg::csr_req_t,
    parameter type csr_rsp_t = esk_pkg::csr_rsp_t,
    parameter type bank_csr_req_t = logic,
    parameter type ireg_req_t = logic,
    // Index of the hart this engine serves
    parameter int unsigned HartIdx = 0,
    // Derived, do not override.
    localparam int unsigned FilesPerHart = esk_pkg::files_per_hart(Cfg),
    localparam int unsigned IdW = esk_pkg::id_w(Cfg),
    localparam int unsigned NumGuests = Cfg.NumGuests,
    localparam int unsigned FileW = esk_pkg::file_w(Cfg),
    // Guests visible in hgeip and hgeie: bits 1..HgeW of an XLEN-bit register.
    localparam int unsigned HgeW = (NumGuests < Cfg.HartXlen) ? NumGuests : Cfg.HartXlen - 1
) (
    // Gated cluster clock (state machine, decode register, hgeie) and the free-running fabric
    // clock of the same root (request register and the decode flag)
    input  logic                                      clk_i,
    input  logic                                      clk_free_i,
    // Also read by the assertions' disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Access from the fabric half of the crossing
    input  csr_req_t                                  req_i,
    input  logic                                      req_valid_i,
    output logic                                      req_ready_o,
    output csr_rsp_t                                  rsp_o,
    output logic                                      rsp_valid_o,
    input  logic                                      rsp_ready_i,
    // CSR row operation (or a rollback's Set), to the bank port arbiters
    output bank_csr_req_t                             bank_req_o,
    output logic                                      bank_valid_o,
    input  logic                                      bank_taken_i,
    // Bank response routed to this hart (registered)
    input  logic                                      bank_rsp_valid_i,
    input  logic          [            63:0]          bank_rsp_rdata_i,
    // Interrupt-register access, to the ireg port arbiter
    output ireg_req_t                                 ireg_req_o,
    output logic                                      ireg_valid_o,
    input  logic                                      ireg_taken_i,
    // Interrupt-register response routed to this hart (registered)
    input  logic                                      ireg_rsp_valid_i,
    input  logic          [            31:0]          ireg_rsp_rdata_i,
    // Claim: the identity and file to read and clear, to the claim arbiter
    output logic                                      claim_valid_o,
    output logic          [         IdW-1:0]          claim_id_o,
    output logic          [       FileW-1:0]          claim_file_o,
    input  logic                                      claim_taken_i,
    // The claim's row was written in the bank (registered)
    input  logic                                      claim_done_i,
    // The hart has taken every answer sent (confirmed over two cycles); the crossing was reset
    input  logic                                      rsp_taken_i,
    input  logic                                      xing_down_i,
    // Cluster quiesce: take no new access
    input  logic                                      hold_i,
    // Top identities and guest lines of this hart (registered in the top-identity engine)
    input  logic          [FilesPerHart-1:0][IdW-1:0] top_id_i,
    input  logic          [FilesPerHart-1:0]          top_busy_i,
    input  logic          [   NumGuests-1:0]          geip_i,
    // hgeie bits 1..HgeW, for sgeip
    output logic          [        HgeW-1:0]          hgeie_o,
    // No access in progress and no rollback pending
    output logic                                      idle_o,
    // An answer of a claim is owed to the hart (not yet taken)
    output logic                                      claim_owed_o
);

  localparam int unsigned HartW = esk_pkg::hart_w(Cfg);
  localparam int unsigned RowW = esk_pkg::row_w(Cfg);
  localparam bit Xlen64 = Cfg.HartXlen == 64;
  localparam int unsigned RowIdW = 6;  // identity bits within a row
  localparam int unsigned RowPadW = esk_pkg::row_pad_w(Cfg);  // row index bits of an identity
  localparam int unsigned TopeiIdW = 11;  // identity field of a topei value (bits 26:16, 10:0)
  localparam int unsigned XlenW = Cfg.HartXlen;
  // eidelivery 0x40000000 (the APLIC's direct-mode hand-off) and the IdW bits of eithreshold.
  localparam int unsigned EideliveryAplicBit = 30;
  localparam int unsigned IregOldW = IdW + 1;

  typedef enum logic [3:0] {
    StIdle,      // waiting for an access, decoding one (dec_pend_q), or sending a rollback
    StExec,      // answer from the decode register (errors, flops, topei, claim)
    StClaimReq,  // claim offered to the claim arbiter; answers when the bank captures it
    StClaimRsp,  // claim captured and answered, waiting for its row write in the bank
    StBankReq,   // row operation (or a rollback's Set) waiting for the bank port
    StBankRsp,   // row operation issued, waiting for its response
    StBankDone,  // after a claim or a row write: waiting for top_busy of the file to drop
    StIregReq,   // interrupt-register access waiting for the ireg port
    StIregRsp    // interrupt-register access issued, waiting for its response
  } state_e;

  state_e                                 state_d;
  state_e                                 state_q;
  // The flag that the access accepted in the previous cycle is to be decoded now (free-running
  // clock). The access itself is not copied: the crossing holds req_i from the request until the
  // answer, or until a crossing reset, which drops rsp_ready_i at the same edge.
  logic                                   dec_pend_q;

  // Combinational decode of req_i (used in the decode cycle)
  logic                                   dec_error;
  logic                                   dec_ireg;
  logic                                   dec_row;
  logic                                   dec_row_zero;
  logic                                   dec_topei;
  logic                                   dec_hgeip;
  logic                                   dec_hgeie;
  logic                                   dec_write;
  logic                    [   FileW-1:0] dec_file;
  esk_pkg::esk_ireg_e                     dec_ireg_sel;
  logic                    [    RowW-1:0] dec_row_idx;
  logic                                   dec_row_eie;
  logic                                   dec_row_upper;
  logic                                   dec_row_first;
  esk_pkg::esk_bank_func_e                dec_bank_func;
  logic                    [   XlenW-1:0] dec_bank_data;

  // Decode register, loaded in the decode cycle. The class bits steer the state machine and are
  // reset; the operands are datapath, read only in the states after it. A register without
  // identities needs no class bit: it is the execute-cycle answer of zero without error.
  logic                                   cls_error_q;
  logic                                   cls_topei_q;
  logic                                   cls_hgeip_q;
  logic                                   cls_hgeie_q;
  logic                                   cls_write_q;
  logic                    [   FileW-1:0] file_q;
  esk_pkg::esk_ireg_e                     ireg_sel_q;
  logic                    [    RowW-1:0] row_idx_q;
  logic                                   row_eie_q;
  logic                                   row_upper_q;
  logic                                   row_first_q;
  esk_pkg::esk_bank_func_e                bank_func_q;
  esk_pkg::esk_csr_op_e                   op_q;

  // The current row operation is a rollback's Set (nothing is answered).
  logic                                   roll_d;
  logic                                   roll_q;
  // The claim's answer is in the crossing and the hart has not taken it; a rollback is due.
  logic                                   owed_d;
  logic                                   owed_q;
  logic                                   roll_pend_d;
  logic                                   roll_pend_q;
  logic                                   claim_capture;
  // Identity claimed (datapath, loaded with the claim).
  logic                    [     IdW-1:0] claim_id_q;
  logic                    [    RowW-1:0] claim_row;
  logic                    [   XlenW-1:0] claim_bit;
  logic                    [         1:0] claim_half;
  logic                    [         1:0] row_half;  // halves of the decoded row operation
  // Set/Clear of eidelivery/eithreshold: 0 while reading the old value, 1 while writing.
  logic                                   ireg_wr_d;
  logic                                   ireg_wr_q;
  // Old value read by the first access of a Set/Clear (datapath): only the bits that eidelivery
  // and eithreshold can hold (bit 30 and bits IdW-1:0, register specification, section "Hart CSR
  // port"); the others read zero.
  logic                    [IregOldW-1:0] ireg_old_q;
  logic                    [        31:0] ireg_old;
  // hgeie bits 1..HgeW (architectural state, kept across resets of the crossing)
  logic                    [    HgeW-1:0] hgeie_d;
  logic                    [    HgeW-1:0] hgeie_q;

  // Conditions
  logic                                   req_accept;
  logic                                   in_decode;
  logic                                   in_exec;
  logic                                   top_busy;
  logic                    [     IdW-1:0] top_id;
  logic                                   claim_win;  // a claim answers now
  logic                                   claim_follow;  // a waiting claim takes the current top
  logic                                   exec_fire;  // the access answers in the execute cycle
  logic                                   ireg_rmw;  // Set or Clear: read first, then write
  logic                                   ireg_old_load;
  logic                                   bank_rsp_fire;
  logic                                   ireg_rsp_fire;
  logic                    [        63:0] rsp_rdata;
  logic                    [        63:0] row_rdata;
  logic                    [        31:0] ireg_new;
  logic                    [    HgeW-1:0] hgeie_wdata;

  esk_csr_decode #(
      .Cfg      (Cfg),
      .csr_req_t(csr_req_t)
  ) i_decode (
      .req_i      (req_i),
      .error_o    (dec_error),
      .ireg_o     (dec_ireg),
      .row_o      (dec_row),
      .row_zero_o (dec_row_zero),
      .topei_o    (dec_topei),
      .hgeip_o    (dec_hgeip),
      .hgeie_o    (dec_hgeie),
      .write_o    (dec_write),
      .file_o     (dec_file),
      .ireg_sel_o (dec_ireg_sel),
      .row_idx_o  (dec_row_idx),
      .row_eie_o  (dec_row_eie),
      .row_upper_o(dec_row_upper),
      .row_first_o(dec_row_first),
      .bank_func_o(dec_bank_func),
      .bank_data_o(dec_bank_data)
  );

  // No new access while one is being decoded, while a rollback is due (it goes first) or while
  // the cluster is quiesced.
  assign req_ready_o = (state_q == StIdle) && !dec_pend_q && !roll_pend_q && !hold_i;
  assign req_accept = req_valid_i && req_ready_o;
  // The decode cycle: the state is StIdle, the flag set by the accept of the previous cycle.
  assign in_decode = dec_pend_q;
  assign in_exec = state_q == StExec;
  assign idle_o = (state_q == StIdle) && !dec_pend_q && !roll_pend_q;
  assign claim_owed_o = owed_q;

  // top_id_i and top_busy_i are registered at their source and file_q is a register: one
  // 1-of-FilesPerHart multiplexer level here.
  assign top_busy = top_busy_i[file_q];
  assign top_id = top_id_i[file_q];
  assign ireg_rmw = (op_q == esk_pkg::CsrOpSet) || (op_q == esk_pkg::CsrOpClear);

  // Execute cycle. A topei access waits while the file's top is being recomputed. Without
  // rsp_ready_i the crossing was reset since the handshake: nothing is done.
  assign exec_fire = in_exec && rsp_ready_i && !(cls_topei_q && top_busy);
  assign claim_win = exec_fire && cls_topei_q && cls_write_q && (top_id != '0);
  // While the claim waits for the claim port, only sets reach the file (this hart has nothing
  // else in flight), so its top stays settled and nonzero, and a lower identity that arrives
  // meanwhile is the one claimed.
  assign claim_follow = (state_q == StClaimReq) && !claim_taken_i && !top_busy && (top_id != '0);

  assign bank_rsp_fire = (state_q == StBankRsp) && bank_rsp_valid_i && !roll_q;
  // The answer of a claim leaves in the cycle its bank captures it, never before.
  assign claim_capture = (state_q == StClaimReq) && claim_taken_i;
  assign ireg_rsp_fire = (state_q == StIregRsp) && ireg_rsp_valid_i && !(ireg_rmw && !ireg_wr_q);
  assign ireg_old_load = (state_q == StIregRsp) && ireg_rsp_valid_i && ireg_rmw && !ireg_wr_q;
  assign rsp_valid_o   = ((exec_fire && !claim_win) || claim_capture || bank_rsp_fire ||
                          ireg_rsp_fire) && rsp_ready_i;

  // ---------------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------------
  always_comb begin : p_state_next
    state_d = state_q;
    unique case (state_q)
      StIdle: begin
        // Decode: row and interrupt-register accesses start from the decode register without
        // waiting for the execute cycle; everything else answers there. If the crossing was
        // reset since the handshake (rsp_ready_i low), the access is abandoned. A rollback made
        // due in the accept cycle waits for the decode cycle to pass.
        if (in_decode) begin
          if (!rsp_ready_i) begin
            state_d = StIdle;
          end else if (dec_row) begin
            state_d = StBankReq;
          end else if (dec_ireg) begin
            state_d = StIregReq;
          end else begin
            state_d = StExec;
          end
        end else if (roll_pend_q) begin
          state_d = StBankReq;
        end
      end
      StExec: begin
        if (!rsp_ready_i) begin
          state_d = StIdle;
        end else if (claim_win) begin
          state_d = StClaimReq;
        end else if (exec_fire) begin
          state_d = StIdle;
        end
      end
      StClaimReq: begin
        if (claim_taken_i) begin
          state_d = StClaimRsp;
        end
      end
      StClaimRsp: begin
        if (claim_done_i) begin
          state_d = StBankDone;
        end
      end
      StBankReq: begin
        // Abandoned on a crossing reset before the port takes it (a rollback is never).
        if (bank_taken_i) begin
          state_d = StBankRsp;
        end else if (!roll_q && !rsp_ready_i) begin
          state_d = StIdle;
        end
      end
      StBankRsp: begin
        if (bank_rsp_valid_i) begin
          state_d = (roll_q || cls_write_q) ? StBankDone : StIdle;
        end
      end
      StBankDone: begin
        if (!top_busy) begin
          state_d = StIdle;
        end
      end
      StIregReq: begin
        // Abandoned on a crossing reset before the port takes it (a first read has no effect).
        if (ireg_taken_i) begin
          state_d = StIregRsp;
        end else if (!rsp_ready_i) begin
          state_d = StIdle;
        end
      end
      StIregRsp: begin
        if (ireg_rsp_valid_i) begin
          state_d = (ireg_rmw && !ireg_wr_q) ? StIregReq : StIdle;
        end
      end
      default: begin
        state_d = StIdle;
      end
    endcase
  end

  // The rollback flag marks the bank operation started from StIdle for a pending rollback.
  always_comb begin : p_roll_next
    roll_d = roll_q;
    if (in_decode) begin
      roll_d = 1'b0;
    end else if ((state_q == StIdle) && roll_pend_q) begin
      roll_d = 1'b1;
    end else if ((state_q == StBankRsp) && bank_rsp_valid_i) begin
      roll_d = 1'b0;
    end
  end

  // Owed answer: from the claim's capture (answer sent into the crossing) until the hart has
  // taken it (or has sent its next access, which proves it). If the crossing is reset first,
  // or was already reset at the capture (the answer could not be sent), a rollback is due.
  // rsp_taken_i and xing_down_i are clean fabric-clock levels from the channel.
  always_comb begin : p_owed_next
    owed_d      = owed_q;
    roll_pend_d = roll_pend_q;
    if (claim_capture) begin
      owed_d      = rsp_ready_i;
      roll_pend_d = roll_pend_q || !rsp_ready_i;
    end else if (owed_q && xing_down_i) begin
      owed_d      = 1'b0;
      roll_pend_d = 1'b1;
    end else if (owed_q && (rsp_taken_i || req_accept)) begin
      owed_d = 1'b0;
    end
    // The rollback's Set has been applied in the bank.
    if (roll_q && (state_q == StBankRsp) && bank_rsp_valid_i) begin
      roll_pend_d = 1'b0;
    end
  end

  always_comb begin : p_ireg_wr_next
    ireg_wr_d = ireg_wr_q;
    if (in_decode) begin
      ireg_wr_d = 1'b0;
    end else if (ireg_old_load) begin
      ireg_wr_d = 1'b1;
    end
  end

  // hgeie: WARL, bits 1..HgeW writable; Read leaves it.
  assign hgeie_wdata = req_i.wdata[HgeW:1];

  always_comb begin : p_hgeie_next
    hgeie_d = hgeie_q;
    if (exec_fire && cls_hgeie_q) begin
      unique case (op_q)
        esk_pkg::CsrOpWrite: hgeie_d = hgeie_wdata;
        esk_pkg::CsrOpSet:   hgeie_d = hgeie_q | hgeie_wdata;
        esk_pkg::CsrOpClear: hgeie_d = hgeie_q & ~hgeie_wdata;
        default:             hgeie_d = hgeie_q;
      endcase
    end
  end

  assign hgeie_o = hgeie_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ctrl_regs
    if (!rst_ni) begin
      state_q     <= StIdle;
      roll_q      <= 1'b0;
      owed_q      <= 1'b0;
      roll_pend_q <= 1'b0;
      ireg_wr_q   <= 1'b0;
      hgeie_q     <= '0;
    end else begin
      state_q     <= state_d;
      roll_q      <= roll_d;
      owed_q      <= owed_d;
      roll_pend_q <= roll_pend_d;
      ireg_wr_q   <= ireg_wr_d;
      hgeie_q     <= hgeie_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_class_regs
    if (!rst_ni) begin
      cls_error_q <= 1'b0;
      cls_topei_q <= 1'b0;
      cls_hgeip_q <= 1'b0;
      cls_hgeie_q <= 1'b0;
      cls_write_q <= 1'b0;
    end else if (in_decode) begin
      cls_error_q <= dec_error;
      cls_topei_q <= dec_topei;
      cls_hgeip_q <= dec_hgeip;
      cls_hgeie_q <= dec_hgeie;
      cls_write_q <= dec_write;
    end
  end

  // Accept stage on the free-running clock: the decode flag, high for the one cycle after each
  // accept. The accept raises the cluster's clock request for that cycle, so the decode always
  // finds the gated clock running.
  always_ff @(posedge clk_free_i or negedge rst_ni) begin : p_dec_pend_reg
    if (!rst_ni) begin
      dec_pend_q <= 1'b0;
    end else begin
      dec_pend_q <= req_accept;
    end
  end

  always_ff @(posedge clk_i) begin : p_dec_reg
    if (in_decode) begin
      file_q      <= dec_file;
      ireg_sel_q  <= dec_ireg_sel;
      row_idx_q   <= dec_row_idx;
      row_eie_q   <= dec_row_eie;
      row_upper_q <= dec_row_upper;
      row_first_q <= dec_row_first;
      bank_func_q <= dec_bank_func;
      op_q        <= req_i.op;
    end
  end

  always_ff @(posedge clk_i) begin : p_claim_id_reg
    if (claim_win || claim_follow) begin
      claim_id_q <= top_id;
    end
  end

  always_ff @(posedge clk_i) begin : p_ireg_old_reg
    if (ireg_old_load) begin
      ireg_old_q <= {ireg_rsp_rdata_i[EideliveryAplicBit], ireg_rsp_rdata_i[IdW-1:0]};
    end
  end

  always_comb begin : p_ireg_old
    ireg_old                     = '0;
    ireg_old[IdW-1:0]            = ireg_old_q[IdW-1:0];
    ireg_old[EideliveryAplicBit] = ireg_old_q[IdW];
  end

  // ---------------------------------------------------------------------------------------------
  // Claim request: the identity read from top_id in the execute cycle and in every cycle the
  // claim waits, and its file
  // ---------------------------------------------------------------------------------------------
  assign claim_valid_o = state_q == StClaimReq;
  assign claim_id_o    = claim_id_q;
  assign claim_file_o  = file_q;

  // ---------------------------------------------------------------------------------------------
  // Bank row operation: the decoded eip/eie operation, or the rollback's Set of the claimed bit
  // ---------------------------------------------------------------------------------------------
  // Withdrawn when the crossing is reset before the port takes it (not for a rollback, which
  // follows a crossing reset): the access has not been executed and req_i may change.
  assign bank_valid_o  = (state_q == StBankReq) && (roll_q || rsp_ready_i);

  // Row of the claimed identity: its bits above the 6 bits within a row (none with one row).
  if (IdW > RowIdW) begin : gen_claim_row
    assign claim_row = RowW'(claim_id_q[IdW-1:RowIdW]);
  end else begin : gen_claim_row_zero
    assign claim_row = '0;
  end
  // The claimed bit as an XLEN-bit operand and its half of the row (the bank repeats a 32-bit
  // operand over both halves).
  if (Xlen64) begin : gen_claim_bit64
    assign claim_bit  = XlenW'(1) << claim_id_q[RowIdW-1:0];
    assign claim_half = 2'b11;
    assign row_half   = 2'b11;
  end else begin : gen_claim_bit32
    assign claim_bit  = XlenW'(1) << claim_id_q[RowIdW-2:0];
    assign claim_half = claim_id_q[RowIdW-1] ? 2'b10 : 2'b01;
    assign row_half   = row_upper_q ? 2'b10 : 2'b01;
  end

  // The row operand is the decode's data (wiring from the crossing's held wdata); the half enables
  // follow from the registered half. The rollback sets the claimed bit in its half.
  always_comb begin : p_bank_req
    bank_req_o      = '0;
    bank_req_o.hart = HartW'(HartIdx);
    bank_req_o.file = file_q;
    if (roll_q) begin
      bank_req_o.row     = claim_row;
      bank_req_o.eie     = 1'b0;
      bank_req_o.func    = esk_pkg::BankFuncSet;
      bank_req_o.data    = claim_bit;
      bank_req_o.half_en = claim_half;
    end else begin
      bank_req_o.row     = row_idx_q;
      bank_req_o.eie     = row_eie_q;
      bank_req_o.func    = bank_func_q;
      bank_req_o.data    = dec_bank_data;
      bank_req_o.half_en = row_half;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Interrupt-register access: Read and Write in one access (the response is the old value), Set
  // and Clear as a read, then a write of the new value (only this engine writes these registers).
  // ---------------------------------------------------------------------------------------------
  assign ireg_valid_o = (state_q == StIregReq) && rsp_ready_i;
  assign ireg_new = (op_q == esk_pkg::CsrOpSet) ? (ireg_old | req_i.wdata[31:0])
                                                : (ireg_old & ~req_i.wdata[31:0]);

  always_comb begin : p_ireg_req
    ireg_req_o       = '0;
    ireg_req_o.hart  = HartW'(HartIdx);
    ireg_req_o.file  = file_q;
    ireg_req_o.sel   = ireg_sel_q;
    ireg_req_o.we    = ireg_wr_q || (op_q == esk_pkg::CsrOpWrite);
    ireg_req_o.wdata = ireg_wr_q ? ireg_new : req_i.wdata[31:0];
  end

  // ---------------------------------------------------------------------------------------------
  // Response data
  // ---------------------------------------------------------------------------------------------
  // Row answer: the row (HartXlen 64) or the addressed half (HartXlen 32) of the old row, with the
  // bit of identity 0 read as zero.
  always_comb begin : p_row_rdata
    if (Xlen64) begin
      row_rdata = bank_rsp_rdata_i;
    end else begin
      row_rdata = {32'h0, row_upper_q ? bank_rsp_rdata_i[63:32] : bank_rsp_rdata_i[31:0]};
    end
    row_rdata[0] = row_rdata[0] && !row_first_q;
  end

  always_comb begin : p_rsp_rdata
    rsp_rdata = '0;
    unique case (state_q)
      StBankRsp: begin
        rsp_rdata = row_rdata;
      end
      StIregRsp: begin
        rsp_rdata = {32'h0, ireg_wr_q ? ireg_old : ireg_rsp_rdata_i};
      end
      StClaimReq: begin
        // {identity, 5'b0, identity}: the identity in bits 26:16, its priority in bits 10:0.
        rsp_rdata = {37'h0, TopeiIdW'(claim_id_q), 5'h0, TopeiIdW'(claim_id_q)};
      end
      default: begin
        // Execute cycle. Errors and registers without identities read zero.
        if (cls_topei_q) begin
          // {identity, 5'b0, identity}: the identity in bits 26:16, its priority in bits 10:0.
          rsp_rdata = {37'h0, TopeiIdW'(top_id), 5'h0, TopeiIdW'(top_id)};
        end else if (cls_hgeip_q) begin
          rsp_rdata = 64'({geip_i[HgeW-1:0], 1'b0});
        end else if (cls_hgeie_q) begin
          rsp_rdata = 64'({hgeie_q, 1'b0});
        end
      end
    endcase
  end

  always_comb begin : p_rsp
    rsp_o       = '0;
    rsp_o.error = in_exec && cls_error_q;
    rsp_o.rdata = rsp_rdata;
  end

  localparam string CfgError = esk_pkg::cfg_error(Cfg);

  initial begin : p_param_check
    if (CfgError != "") begin
      $fatal(1, "esk_csr_engine %m: illegal configuration: %s", CfgError);
    end
    if (HartIdx >= Cfg.NumHarts) begin
      $fatal(1, "esk_csr_engine %m: HartIdx must be below NumHarts");
    end
    if (IdW > TopeiIdW) begin
      $fatal(1, "esk_csr_engine %m: topei holds an identity of at most 11 bits");
    end
    if (IdW != RowPadW + RowIdW) begin
      $fatal(1, "esk_csr_engine %m: an identity must be {row, bit within the row}");
    end
  end

`ifndef SYNTHESIS
  // Checker state: a bank or ireg operation taken and not yet answered; previous payloads for
  // the hold checks (explicit registers, so no $stable is needed).
  logic                             bank_owed_q;
  logic                             ireg_owed_q;
  logic [$bits(bank_csr_req_t)-1:0] bank_req_prev_q;
  logic [    $bits(ireg_req_t)-1:0] ireg_req_prev_q;
  logic [$bits(bank_csr_req_t)-1:0] bank_req_bits;
  logic [    $bits(ireg_req_t)-1:0] ireg_req_bits;

  assign bank_req_bits = bank_req_o;
  assign ireg_req_bits = ireg_req_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_owed_regs
    if (!rst_ni) begin
      bank_owed_q <= 1'b0;
      ireg_owed_q <= 1'b0;
    end else begin
      bank_owed_q <= (bank_owed_q && !bank_rsp_valid_i) || (bank_valid_o && bank_taken_i);
      ireg_owed_q <= (ireg_owed_q && !ireg_rsp_valid_i) || (ireg_valid_o && ireg_taken_i);
    end
  end

  always_ff @(posedge clk_i) begin : p_prev_regs
    bank_req_prev_q <= bank_req_bits;
    ireg_req_prev_q <= ireg_req_bits;
  end

  // The engine's next state reads only inputs of its own clock and reset domain: each control
  // input changes only in the time step of a rising edge of the fabric clock (flops of the fabric
  // domain, or of the crossing's fabric half, whose reset is asserted in that clock), never at the
  // moment an asynchronous reset of another domain arrives.
  longint unsigned rise_time;
  // A checker's time stamp: blocking, so the checks below read it in the same time step.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk_free_i) begin : p_rise_time
    rise_time = $time;
  end
  /* verilator lint_on BLKSEQ */
  always @(req_valid_i or rsp_ready_i or rsp_taken_i or xing_down_i or hold_i) begin : p_chk_sync
    if (rst_ni) begin
      a_inputs_on_edge : assert ($time == rise_time);
    end
  end

  default clocking cb_assert @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // The decode cycle follows each accept, in StIdle; the gated clock runs in it (the accept
  // raised the clock request), so the decode is never skipped.
  a_decode_in_idle :
  assert property (dec_pend_q |-> state_q == StIdle && !req_accept);

  // Requests held until taken, valid and payload, or withdrawn when a crossing reset abandons
  // the access (the payload read from the crossing may change only after that).
  a_bank_valid_held :
  assert property (bank_valid_o && !bank_taken_i |=> (bank_valid_o
                   && bank_req_bits == bank_req_prev_q) || (!roll_q && !rsp_ready_i));
  a_ireg_valid_held :
  assert property (ireg_valid_o && !ireg_taken_i |=> (ireg_valid_o
                   && ireg_req_bits == ireg_req_prev_q) || !rsp_ready_i);
  // The old value of a Set/Clear holds only the bits the two registers can read as nonzero.
  a_ireg_old_bits :
  assert property (ireg_old_load |-> (ireg_rsp_rdata_i & ~(32'(1) << EideliveryAplicBit)
                   & ~((32'(1) << IdW) - 32'(1))) == '0);
  // One operation outstanding: no new operation while one is owed, no response without one.
  a_one_bank_op :
  assert property (bank_valid_o |-> !bank_owed_q);
  a_one_ireg_op :
  assert property (ireg_valid_o |-> !ireg_owed_q);
  a_bank_rsp_owed :
  assert property (bank_rsp_valid_i |-> bank_owed_q);
  a_ireg_rsp_owed :
  assert property (ireg_rsp_valid_i |-> ireg_owed_q);
  a_no_access_while_busy :
  assert property (req_accept |-> !bank_owed_q && !ireg_owed_q);
  // The decode names exactly one class and an existing file.
  a_decode_one_class :
  assert property (in_decode |-> $onehot(
      {dec_error, dec_ireg, dec_row, dec_row_zero, dec_topei, dec_hgeip, dec_hgeie}
  ) && 32'(dec_file) < FilesPerHart);
  a_bank_taken_needs_valid :
  assert property (bank_taken_i |-> bank_valid_o);
  a_ireg_taken_needs_valid :
  assert property (ireg_taken_i |-> ireg_valid_o);
  // A claim reads a settled top identity, claims a real one and clears exactly its bit.
  a_claim_not_busy :
  assert property (claim_win |-> !top_busy && top_id != '0);
  a_rollback_set_onehot :
  assert property (bank_valid_o && roll_q |-> bank_req_o.func == esk_pkg::BankFuncSet
                   && !bank_req_o.eie && $onehot(
      bank_req_o.data
  ) && (Xlen64 ? (bank_req_o.half_en == 2'b11) : $onehot(
      bank_req_o.half_en
  )));
  a_claim_clears_answer :
  assert property (claim_win |=> claim_id_q == $past(top_id));
  // Atomic claim: the answer of a claim leaves only in the cycle its bank captures the claim.
  a_claim_answer_at_capture :
  assert property (rsp_valid_o && (state_q == StClaimReq) |-> claim_taken_i);
  a_claim_taken_needs_valid :
  assert property (claim_taken_i |-> claim_valid_o);
  a_claim_held :
  assert property (claim_valid_o && !claim_taken_i |=> claim_valid_o && $stable(claim_file_o));
  // A waiting claim names the file's top identity of the cycle before, never identity 0.
  a_claim_follows_top :
  assert property (claim_valid_o && !claim_taken_i |=> claim_id_o != '0);
  // A claim whose answer the hart never took is rolled back: a crossing reset with an owed
  // answer makes the rollback due, and it is sent before any new access.
  a_rollback_after_reset :
  assert property (owed_q && xing_down_i && !claim_capture |=> roll_pend_q);
  a_rollback_first :
  assert property (roll_pend_q |-> !req_accept);
  a_owed_one_claim :
  assert property (claim_capture |-> !owed_q);
  a_no_identity_zero :
  assert property (bank_valid_o && bank_req_o.row == '0 && bank_req_o.half_en[0]
                   |-> !bank_req_o.data[0]);
  a_rsp_needs_ready :
  assert property (rsp_valid_o |-> rsp_ready_i);
  a_error_no_data :
  assert property (rsp_valid_o && rsp_o.error |-> rsp_o.rdata == '0);
  a_xlen32_upper_zero :
  assert property (rsp_valid_o && !Xlen64 |-> rsp_o.rdata[63:32] == '0);
  a_known_after_reset :
  assert property (!$isunknown(
      {
        req_ready_o,
        rsp_valid_o,
        dec_pend_q,
        bank_valid_o,
        ireg_valid_o,
        claim_valid_o,
        idle_o,
        state_q,
        claim_owed_o,
        hgeie_o
      }
  ));
`endif

endmodule
`default_nettype wire
