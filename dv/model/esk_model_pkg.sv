// esk_model_pkg: the transaction-level reference model of the Esker-AIA subsystem.
//
// Function: an untimed model of the IMSIC interrupt files, the APLIC domains and the bus and CSR
// ports around them, written from the register specification and the architecture
// specification (sections "Interpretations" of both). The scoreboard builds one esk_aia_model
// per configuration (the esk_pkg::esk_cfg_t is a constructor argument) and calls its methods for
// every observed transaction; each method returns the expected response.
// Latency: none. Every method applies its effects, including every MSI that becomes eligible,
// before it returns; the order of MSIs is not modelled (sets merge, so the final state is
// independent of it).
// Classes, one per included file: esk_aperture_map (IMSIC aperture decode), esk_imsic_file_model
// (one interrupt file), esk_aplic_model (the APLIC domains), esk_aia_model (the whole block).
`default_nettype none

package esk_model_pkg;

  // A message made by the APLIC model: an internal file set (hart, file, identity) or an external
  // MSI write (address, data).
  typedef struct {
    bit          internal;
    int unsigned hart;
    int unsigned file;
    int unsigned id;
    logic [63:0] addr;
    logic [31:0] data;
  } esk_model_msg_t;

  // What an aperture address maps to.
  typedef enum int unsigned {
    ApOutside = 0,  // outside both IMSIC regions
    ApHole    = 1,  // inside a region, no file
    ApFile    = 2   // a page of an interrupt file
  } esk_ap_kind_e;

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
    if (burst == esk_pkg::AxiBurstFixed || n == 0) return addr;
    a = aligned + 64'(n) * bytes;
    if (burst == esk_pkg::AxiBurstWrap) begin
      wrap_bytes = bytes * 64'(len + 1);
      lower      = addr & ~(wrap_bytes - 64'd1);
      if (a >= lower + wrap_bytes) a = a - wrap_bytes;
    end
    return a;
  endfunction

  `include "esk_aperture_map.svh"
  `include "esk_imsic_file_model.svh"
  `include "esk_aplic_model.svh"
  `include "esk_aia_model.svh"

endpackage

`default_nettype wire
