`default_nettype none
// esk_csr_decode: decode of one hart CSR access (register specification, section "Hart CSR
// port").
//
// Function: classifies the access into exactly one class (error, eidelivery/eithreshold through
// the interrupt-register port, eip/eie row operation, eip/eie register without identities, topei,
// hgeip, hgeie), selects the interrupt file (M: 0, S: 1, VS: 1 + vgein) and forms the row
// operation of an eip/eie access: row k/2, eip or eie, the half for HartXlen 32, whether the
// register holds identity 0, the bank function from the op, and the bank data.
// Errors: priv 3; VS with vgein 0 or above NumGuests (Ireg, Topei); an isel other than 0x70,
// 0x72 and 0x80..0xFF; an odd eip/eie register at HartXlen 64; a write op to hgeip.
// Registers beyond the file's rows (identities above NumIds) are class "row_zero": they read zero,
// ignore writes and need no bank access.
// Latency: combinational. The class and file take the isel and vgein compares and a priority
// select (one comparator level); the data is wiring and one gate level from isel bits 5:0 and
// wdata. The engine feeds it from its request register and registers the result.
// Handshakes: none. Outputs other than the class bits are don't-care for the other classes;
// file_o is 0 where no file is named, so that it always indexes an existing file.
module esk_csr_decode #(
    parameter  esk_pkg::esk_cfg_t Cfg       = esk_pkg::EskCfgTensorArray,
    parameter  type               csr_req_t = esk_pkg::csr_req_t,
    // Derived, do not override.
    localparam int unsigned       FileW     = esk_pkg::file_w(Cfg),
    localparam int unsigned       RowW      = esk_pkg::row_w(Cfg),
    localparam int unsigned       XlenW     = Cfg.HartXlen
) (
    // The access, from the engine's request register
    input  csr_req_t                            req_i,
    // Class of the access: exactly one is set
    output logic                                error_o,
    output logic                                ireg_o,
    output logic                                row_o,
    output logic                                row_zero_o,
    output logic                                topei_o,
    output logic                                hgeip_o,
    output logic                                hgeie_o,
    // Operands
    output logic                                write_o,      // op is Write, Set or Clear
    output logic                    [FileW-1:0] file_o,       // file within the hart
    output esk_pkg::esk_ireg_e                  ireg_sel_o,   // eidelivery or eithreshold
    output logic                    [ RowW-1:0] row_idx_o,    // eip/eie row
    output logic                                row_eie_o,    // 1: eie, 0: eip
    output logic                                row_upper_o,  // HartXlen 32: upper half of the row
    output logic                                row_first_o,  // holds identity 0 (read-only zero)
    output esk_pkg::esk_bank_func_e             bank_func_o,
    output logic                    [XlenW-1:0] bank_data_o   // the register's operand
);

  localparam int unsigned NumGuests = Cfg.NumGuests;
  localparam int unsigned RowsPerFile = esk_pkg::rows_per_file(Cfg);
  localparam bit Xlen64 = Cfg.HartXlen == 64;
  // eip/eie register k: isel 0x80 + k (eip) or 0xC0 + k (eie), k = isel[5:0]; the whole range
  // 0x080..0x0FF shares isel[11:7].
  localparam logic [4:0] IselRowHigh = esk_pkg::IselEip0[11:7];

  // Select decode
  logic       priv_ok;
  logic       isel_eidelivery;
  logic       isel_eithreshold;
  logic       isel_row;
  logic [4:0] row_sel;  // k / 2
  logic       row_odd;  // k odd
  logic       row_in_file;

  assign isel_eidelivery  = req_i.isel == esk_pkg::IselEidelivery;
  assign isel_eithreshold = req_i.isel == esk_pkg::IselEithreshold;
  assign isel_row         = req_i.isel[11:7] == IselRowHigh;
  assign row_sel          = req_i.isel[5:1];
  assign row_odd          = req_i.isel[0];
  assign row_in_file      = 32'(row_sel) < RowsPerFile;

  // Level of the access: M, S, or VS with a guest file that exists.
  always_comb begin : p_priv
    priv_ok = 1'b0;
    unique case (req_i.priv)
      esk_pkg::PrivM, esk_pkg::PrivS: priv_ok = 1'b1;
      esk_pkg::PrivVs: priv_ok = (req_i.vgein != '0) && (32'(req_i.vgein) <= NumGuests);
      default: priv_ok = 1'b0;
    endcase
  end

  // Class of the access, exactly one bit set.
  always_comb begin : p_class
    error_o    = 1'b0;
    ireg_o     = 1'b0;
    row_o      = 1'b0;
    row_zero_o = 1'b0;
    topei_o    = 1'b0;
    hgeip_o    = 1'b0;
    hgeie_o    = 1'b0;
    unique case (req_i.csr)
      esk_pkg::CsrRegIreg: begin
        if (!priv_ok) begin
          error_o = 1'b1;
        end else if (isel_eidelivery || isel_eithreshold) begin
          ireg_o = 1'b1;
        end else if (isel_row && !(Xlen64 && row_odd)) begin
          row_o      = row_in_file;
          row_zero_o = !row_in_file;
        end else begin
          error_o = 1'b1;
        end
      end
      esk_pkg::CsrRegTopei: begin
        topei_o = priv_ok;
        error_o = !priv_ok;
      end
      esk_pkg::CsrRegHgeip: begin
        hgeip_o = req_i.op == esk_pkg::CsrOpRead;
        error_o = req_i.op != esk_pkg::CsrOpRead;
      end
      default: begin
        hgeie_o = 1'b1;
      end
    endcase
  end

  assign write_o = req_i.op != esk_pkg::CsrOpRead;

  // File within the hart: 0 machine, 1 supervisor, 1 + vgein guest vgein. Only Ireg and Topei
  // name a file; for the other classes and for errors it is 0.
  always_comb begin : p_file
    file_o = '0;
    if (priv_ok && (req_i.csr == esk_pkg::CsrRegIreg || req_i.csr == esk_pkg::CsrRegTopei)) begin
      unique case (req_i.priv)
        esk_pkg::PrivS:  file_o = FileW'(esk_pkg::FileS);
        esk_pkg::PrivVs: file_o = FileW'(req_i.vgein) + FileW'(1);
        default:         file_o = FileW'(esk_pkg::FileM);
      endcase
    end
  end

  assign ireg_sel_o  = isel_eithreshold ? esk_pkg::IregEithreshold : esk_pkg::IregEidelivery;

  // Row operation. HartXlen 32: register k is half k[0] of row k/2. HartXlen 64: even k is the
  // whole row k/2.
  assign row_idx_o   = RowW'(row_sel);
  assign row_eie_o   = req_i.isel[6];
  assign row_upper_o = !Xlen64 && row_odd;
  assign row_first_o = (row_sel == '0) && !row_upper_o;

  always_comb begin : p_bank_func
    unique case (req_i.op)
      esk_pkg::CsrOpWrite: bank_func_o = esk_pkg::BankFuncWrite;
      esk_pkg::CsrOpSet:   bank_func_o = esk_pkg::BankFuncSet;
      esk_pkg::CsrOpClear: bank_func_o = esk_pkg::BankFuncClear;
      default:             bank_func_o = esk_pkg::BankFuncRead;
    endcase
  end

  // Data: the XLEN-bit operand; the file bank repeats it over the row at HartXlen 32, and the
  // engine's half enables (from row_upper_o) select the register's half (both halves at HartXlen
  // 64). The bit of identity 0 is cleared in the operand of the register that holds it (read-only
  // zero): with it at zero, Write, Set and Clear leave that bit at zero, so no operation can make
  // identity 0 pending or enabled.
  always_comb begin : p_bank_operand
    bank_data_o    = req_i.wdata[XlenW-1:0];
    bank_data_o[0] = req_i.wdata[0] && !row_first_o;
  end

  localparam string CfgError = esk_pkg::cfg_error(Cfg);

  initial begin : p_param_check
    if (CfgError != "") begin
      $fatal(1, "esk_csr_decode %m: illegal configuration: %s", CfgError);
    end
    if (RowsPerFile > 32) begin
      $fatal(1, "esk_csr_decode %m: at most 32 rows per file (2047 identities)");
    end
    // The decode takes k from isel[5:0], eip/eie from isel[6] and the range from isel[11:7].
    if (esk_pkg::IselEip63 != esk_pkg::IselEip0 + 12'd63 ||
        esk_pkg::IselEie0 != esk_pkg::IselEip0 + 12'd64 ||
        esk_pkg::IselEie63 != esk_pkg::IselEip0 + 12'd127 || esk_pkg::IselEip0[6:0] != '0) begin
      $fatal(1, "esk_csr_decode %m: the eip/eie selects must be 0x80..0xBF and 0xC0..0xFF");
    end
    if ($bits(req_i.wdata) != 64) begin
      $fatal(1, "esk_csr_decode %m: csr_req_t.wdata must be 64 bits");
    end
  end

`ifndef SYNTHESIS
  // Combinational checks, deferred so that they see settled values. The module has no clock, so
  // these are the deferred immediate form of the end-of-module assertions.
  always_comb begin : p_assert
    if (!$isunknown(req_i)) begin
      a_one_class :
      assert final ($onehot({error_o, ireg_o, row_o, row_zero_o, topei_o, hgeip_o, hgeie_o}));
      a_file_exists : assert final (32'(file_o) < esk_pkg::files_per_hart(Cfg));
      a_data_no_id0 : assert final (!(row_first_o && bank_data_o[0]));
      a_row_exists : assert final (!row_o || 32'(row_idx_o) < RowsPerFile);
    end
  end
`endif

endmodule
`default_nettype wire
