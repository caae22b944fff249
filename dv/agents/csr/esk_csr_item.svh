// esk_csr_item: one access of a hart's CSR port: the request (op, register, privilege level,
// VGEIN, select, operand) and, once done, the response (old value, error).
//
// Function: a plain container with constructors for the common accesses (indirect register,
// topei read and claim, hgeip, hgeie).
// Timing: none; the driver sets done and rsp_time at the response handshake, req_time at the
// request handshake.
class esk_csr_item;

  esk_pkg::csr_req_t req;
  esk_pkg::csr_rsp_t rsp;
  bit                done;
  bit                aborted;  // cut by a reset of the cluster: no response
  // Handshake times (ps) at the hart port: the request and the response; 0 until then.
  longint unsigned   req_time;
  longint unsigned   rsp_time;

  function new(esk_pkg::esk_csr_op_e op, esk_pkg::esk_csr_reg_e csr, esk_pkg::esk_priv_e priv,
               int unsigned vgein, logic [11:0] isel, logic [63:0] wdata);
    req.op    = op;
    req.csr   = csr;
    req.priv  = priv;
    req.vgein = 6'(vgein);
    req.isel  = isel;
    req.wdata = wdata;
    rsp       = '0;
    done      = 1'b0;
    aborted   = 1'b0;
    req_time  = 0;
    rsp_time  = 0;
  endfunction

  function string sprint();
    return $sformatf(
        "op %0d csr %0d priv %0d vgein %0d isel 0x%03h wdata 0x%0h",
        req.op,
        req.csr,
        req.priv,
        req.vgein,
        req.isel,
        req.wdata
    );
  endfunction

endclass
