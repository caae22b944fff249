Control and status page
=======================

The control and status page unit (``esk_csp``) holds the registers of the block's
implementation-defined 4 KiB page: identification, hardware configuration, power status and
control, the MSI master's error record, the route-refusal record, the MSI write attributes and
timeout, and the per-cluster sleep control and status. The architecture specification, section
"Control and status page access", defines its port; the register specification, section "Control
and status page", every register, offset, field and reset value. This page is the unit's
microarchitecture.

Files (``rtl/csp/csp.f``, paths from the repository root; the list needs the shared package
``rtl/pkg/pkg.f`` and ``rtl/pkg/esk_typedef.svh``):

==================  ============================================================================
file                contents
==================  ============================================================================
``esk_csp.sv``      word decode, read multiplexer, response register, every page register
==================  ============================================================================

.. contents::
   :local:
   :depth: 1


Parameters
----------

=================  =====================  =========================================================
parameter          default                meaning
=================  =====================  =========================================================
``Cfg``            ``EskCfgTensorArray``  configuration; checked with ``esk_pkg::cfg_error``; read
                                          for hwcfg0..2, NumClusters and the msiaxattr reset
``csp_req_t``,     ``logic``              ``esk_csp_req_t``, ``esk_csp_rsp_t`` of
``csp_rsp_t``                             ``ESK_TYPEDEF_ALL``
``msi_err_t``,     ``logic``              ``esk_msi_err_t``, ``esk_route_err_t``
``route_err_t``
=================  =====================  =========================================================


Ports
-----

==========================  ====  ================================================================
port                        dir   meaning
==========================  ====  ================================================================
``clk_i``, ``rst_ni``       in    fabric clock (ungated) and synchronized reset
``req_i``, ``req_valid_i``  in    page access from the APLIC slave: ``{we, word, wdata}``
``req_ready_o``             out   always 1: the unit takes one access per cycle
``rsp_o``,                  out   ``{rdata}``, valid exactly one cycle after the accepted request
``rsp_valid_o``                   (registered); write accesses answer too, with ``rdata`` 0
``pwr_qstate_i``,           in    pwrstatus fields from the power controller (registered there)
``pwr_light_idle_i``,
``pwr_denied_i``,
``pwr_deny_cause_i``
``light_idle_en_o``         out   pwrctrl bit 0, a flop
``sleep_wr_o[c]``,          out   a clctrl[c] write: a one-cycle pulse of cluster c one edge after
``sleep_wdata_o``                 the write, and the written SLEEP bit (flops)
``cl_sleep_i[c]``           in    clctrl[c].SLEEP as the power controller holds it (always-on
                                  domain; the last written value while a write is in flight)
``cl_asleep_i[c]``,         in    clstatus[c] fields from the power controller
``cl_wake_i[c]``,
``cl_pending_i[c]``
``msi_err_valid_i``,        in    one-cycle pulse and record of a failed external MSI write
``msi_err_i``
``route_err_valid_i``,      in    one-cycle pulse and record of a refused message
``route_err_i``
``msi_timeout_o``           out   msitimeout[23:0], a flop
``msi_axattr_prot_o``,      out   msiaxattr fields, flops
``msi_axattr_cache_o``,
``msi_axattr_qos_o``
==========================  ====  ================================================================


Access and timing
-----------------

One stage: the request's word offset is decoded against the ``esk_pkg::Csp*`` offsets (byte
offset = ``word << 2``); a read loads the selected register into the response register, a write
updates the selected register at the same edge. The cluster registers are indexed, not
compared: words ``0x40 + 2c`` (clctrl) and ``0x41 + 2c`` (clstatus) for c below NumClusters
select cluster ``word[5:1]``, so the read path is a 10-bit decode, a one-of-32 multiplexer and a
one-of-16 multiplexer, into a flop. Reserved words and cluster words of c at or above
NumClusters read zero and ignore writes. A write answers with ``rdata`` 0.

The error and route inputs are pulses from the notifier and the AXI master (connected at
integration); a pulse in the same cycle as a software write of the register it updates:

* msierrstatus: the write of 1 to V is applied first, then the pulse: the new error is recorded
  with V 1 and OVF 0. Without that write, a pulse while V is 1 only sets OVF.
* msierrcount and routeerrcount count every pulse and saturate at 0xFFFF_FFFF; they are read
  only. The increment is a 32-bit incrementer with an all-ones detect in parallel, one stage.
* routeerrlast takes every refused message's record and sets V; it is read only and cleared
  only by reset.

pwrstatus is assembled from the power controller's registered fields and clstatus from the
power controller's registered cluster status, so every read is of flops.

clctrl: the page holds no SLEEP bit. SLEEP is kept in the power controller's always-on domain so
that a fabric reset, which resets this page, does not lose it (power controller unit page,
"Cluster sleep and wake"). A write of clctrl[c] loads ``sleep_wr_o[c]`` and ``sleep_wdata_o`` at
its edge (a one-cycle pulse); a read returns ``sleep_wdata_o`` in the cycle of that pulse and
``cl_sleep_i[c]`` otherwise (which from the next cycle on is the written value until the
always-on half has taken it), so a read always returns the last written value, and after a
fabric reset the always-on one.


Reset values
------------

pwrctrl 1 (light idle enabled), the clctrl write pulse 0 (clctrl.SLEEP itself is reset by the
always-on reset only, in the power controller), msitimeout 0, msiaxattr ``{MsiAwQos, MsiAwCache,
MsiAwProt}`` of the configuration, every record and count 0.


Assertions
----------

Response exactly one cycle after each accepted request and never otherwise; the request stable
is not required (no backpressure); the word of a request known; known outputs after reset; a
record pulse's payload known; the clctrl write pulse of at most one cluster, with the value
written in the previous cycle.


Verification status
-------------------

The top-level tests reach the page through the APLIC port; the scoreboard compares the page
reads that a test does not take out of it with the reference model. ``pwr_status`` judges pwrstatus (state, light idle active, denied and each
denial cause of the register specification) and the ASLEEP, WAKE and PENDING bits of clstatus,
with the model given the Q-channel answers and the handshakes seen at the ports; the other tests
leave pwrstatus and the ASLEEP and WAKE bits unchecked (their timing is the power controller's).
