// esk_model_pkg: the transaction-level reference model of the Esker-AIA subsystem.
//
// Function: an untimed model of the IMSIC interrupt files, the APLIC domains with their IDCs,
// the control and status page and the bus and CSR ports around them, written from the register
// specification and the architecture specification (sections "Interpretations" of both) and the
// ratified AIA. The scoreboard builds one esk_aia_model per configuration (the
// esk_pkg::esk_cfg_t is a constructor argument) and calls its methods for every observed
// transaction; each method returns the expected response.
// Independence: from the design's package the model reads only the configuration struct's fields
// and the port structs (csr_req_t and csr_rsp_t with their enums, the AXI channel structs).
// Every offset, encoding and address rule is typed in esk_model_defs.svh.
// Latency: none. Every method applies its effects, including every MSI that becomes eligible,
// before it returns; the order of MSIs is not modelled (sets merge, so the final state is
// independent of it).
// Classes, one per included file: esk_aperture_map (IMSIC aperture decode), esk_imsic_file_model
// (one interrupt file), esk_csp_model (the control and status page), esk_aplic_model (the APLIC
// domains and IDCs), esk_aia_model (the whole block), esk_claim_oracle (port-level judgement of
// claims racing sets), esk_file_cand, esk_file_set and esk_file_orders (the states of one file
// while the order of its sets and a CSR access is open at the ports).
`default_nettype none

package esk_model_pkg;

  `include "esk_model_defs.svh"

  // A message made by the APLIC model: an internal file set (hart, file, identity) or an external
  // MSI write (address, data); src (0 for genmsi), dom and genmsi name its origin.
  typedef struct {
    bit          internal;
    int unsigned hart;
    int unsigned file;
    int unsigned id;
    logic [63:0] addr;
    logic [31:0] data;
    int unsigned src;
    int unsigned dom;
    bit          genmsi;
    // The configuration generations of the source and of the domain when the message was
    // formed (esk_aplic_model::cfg_gen_src, cfg_gen_dom): a write in between makes it stale.
    int unsigned gen_src;
    int unsigned gen_dom;
  } esk_model_msg_t;

  // A source message the model sent, as logged for the scoreboard: the message and, for an
  // internal one, the pending bit of its identity in the file before the message set it.
  typedef struct {
    esk_model_msg_t msg;
    bit             prior;
  } esk_model_sent_t;

  // A set of identity id in file file of hart hart that the model queued instead of applying
  // (esk_aia_model::file_set).
  typedef struct {
    int unsigned hart;
    int unsigned file;
    int unsigned id;
  } esk_model_file_set_t;

  // What an aperture address maps to.
  typedef enum int unsigned {
    ApOutside = 0,  // outside both IMSIC regions
    ApHole    = 1,  // inside a region, no file
    ApFile    = 2   // a page of an interrupt file
  } esk_ap_kind_e;

  // The root's msiaddrcfg fields (register specification, "msiaddrcfg registers").
  typedef struct packed {
    logic [43:0] m_ppn;
    logic [2:0]  m_lhxs;
    logic [4:0]  hhxs;
    logic [2:0]  hhxw;
    logic [3:0]  lhxw;
    logic [43:0] s_ppn;
    logic [2:0]  s_lhxs;
  } esk_model_acfg_t;

  // MSI address of hart index hi and guest g by the ratified formula: with h = hi[LHXW-1:0] and
  // grp = hi[LHXW+HHXW-1:LHXW], a machine-level domain sends to
  // (mPPN | grp << (HHXS + 12) | h << mLHXS) << 12 and a supervisor-level domain to
  // (sPPN | grp << (HHXS + 12) | h << sLHXS | g) << 12. Returns 0 (refused, addr 0) when a bit
  // of hi lies above the LHXW + HHXW fields, or when g does not fit below sLHXS (it would carry
  // into the hart bits); the formula never masks such a value into another hart or guest.
  function automatic bit msi_address(esk_model_acfg_t c, bit supervisor, logic [13:0] hi,
                                     logic [5:0] g, output logic [63:0] addr);
    longint unsigned h;
    longint unsigned grp;
    longint unsigned ppn;
    int unsigned     lhxs;
    addr = '0;
    if ((32'(hi) >> (32'(c.lhxw) + 32'(c.hhxw))) != 0) return 1'b0;
    h    = longint'(hi) & ((64'd1 << c.lhxw) - 1);
    grp  = (longint'(hi) >> c.lhxw) & ((64'd1 << c.hhxw) - 1);
    lhxs = supervisor ? 32'(c.s_lhxs) : 32'(c.m_lhxs);
    if (supervisor) begin
      if (32'(g) >= (32'd1 << lhxs)) return 1'b0;
      ppn = longint'(c.s_ppn) | (grp << (32'(c.hhxs) + 12)) | (h << lhxs) | longint'(g);
    end else begin
      ppn = longint'(c.m_ppn) | (grp << (32'(c.hhxs) + 12)) | (h << lhxs);
    end
    addr = 64'(ppn) << MPageBits;
    return 1'b1;
  endfunction

  // The new value of a CSR operation before the register's WARL rules.
  function automatic logic [63:0] csr_apply(esk_pkg::esk_csr_op_e op, logic [63:0] old_value,
                                            logic [63:0] wdata);
    case (op)
      esk_pkg::CsrOpWrite: return wdata;
      esk_pkg::CsrOpSet:   return old_value | wdata;
      esk_pkg::CsrOpClear: return old_value & ~wdata;
      default:             return old_value;
    endcase
  endfunction

  // Byte swap of a 32-bit value (seteipnum_be, setipnum_be).
  function automatic logic [31:0] bswap32(logic [31:0] v);
    return {v[7:0], v[15:8], v[23:16], v[31:24]};
  endfunction

  // The more severe of two AXI responses (DECERR over SLVERR over OKAY).
  function automatic logic [1:0] resp_max(logic [1:0] a, logic [1:0] b);
    return (a > b) ? a : b;
  endfunction

  // Address of beat n of a burst (AMBA AXI and ACE Protocol Specification, section on burst
  // addresses): FIXED repeats the start address; INCR and WRAP step by the beat size from the
  // start address aligned to it, WRAP within its wrap boundary.
  function automatic logic [63:0] beat_addr(logic [63:0] addr, logic [1:0] burst, int unsigned len,
                                            int unsigned size, int unsigned n);
    logic [63:0] bytes;
    logic [63:0] aligned;
    logic [63:0] wrap_bytes;
    logic [63:0] lower;
    logic [63:0] a;
    bytes   = 64'd1 << size;
    aligned = addr & ~(bytes - 64'd1);
    if (burst == MBurstFixed || n == 0) return addr;
    a = aligned + 64'(n) * bytes;
    if (burst == MBurstWrap) begin
      wrap_bytes = bytes * 64'(len + 1);
      lower      = addr & ~(wrap_bytes - 64'd1);
      if (a >= lower + wrap_bytes) a = a - wrap_bytes;
    end
    return a;
  endfunction

  `include "esk_aperture_map.svh"
  `include "esk_imsic_file_model.svh"
  `include "esk_csp_model.svh"
  `include "esk_aplic_model.svh"
  `include "esk_aia_model.svh"
  `include "esk_claim_oracle.svh"
  `include "esk_file_cand.svh"
  `include "esk_file_set.svh"
  `include "esk_file_orders.svh"

endpackage

`default_nettype wire
