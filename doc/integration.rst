===========================
Esker-AIA integration guide
===========================

This page is for the SoC integrator: what to connect, how to configure, and what the block
expects of its clocks, resets and software. The behaviour behind each port is in the architecture
specification and the register specification.

.. contents::
   :local:

Files
=====

* ``rtl/esk_aia.f``: the whole design in compile order (paths relative to the repository root).
  It includes ``rtl/pkg/pkg.f`` (with ``+incdir+rtl/pkg`` for ``esk_typedef.svh`` and
  ``esk_cfg_default.svh``), the common cells and every unit.
* Top module: ``esk_aia_top``. Every other module is internal.

Configuration
=============

``esk_aia_top`` has one configuration parameter ``Cfg`` of type ``esk_pkg::esk_cfg_t``; every
field is documented in ``rtl/pkg/esk_pkg.sv`` and every rule in ``esk_pkg::cfg_error``, which the
block checks at elaboration. Two configurations ship: ``esk_pkg::EskCfgTensorArray`` and
``esk_pkg::EskCfgBringUp``. Without an override the parameter takes ``ESK_DEFAULT_CFG``
(tensor-array unless the define names another constant). The AXI and CSR port structs are type
parameters with the ``esk_pkg`` types as defaults.

Ports
=====

================================  ==========  =================================================
port group                        clock       notes
================================  ==========  =================================================
``clk_fabric_i``, ``rst_fabric_ni``  --       fabric clock (500 MHz reference) and its reset
``clk_hart_i[c]``, ``rst_hart_ni[c]``  --     one hart clock and reset per cluster
``clk_aon_i``, ``rst_aon_ni``     --          always-on clock (100 MHz reference) and reset
``test_en_i``                     static      scan test: holds the internal clock gates open
``imsic_axi_req_i/rsp_o``         fabric      AXI4 subordinate, IMSIC aperture
``aplic_axi_req_i/rsp_o``         fabric      AXI4 subordinate, APLIC domain regions
``msi_axi_req_o/rsp_i``           fabric      AXI4 manager, MSIs to targets outside the block
``irq_i[k]``                      async       wired source k + 1
``hart_csr_*[h]``                 hart        CSR request/response of hart h (its cluster clock)
``hart_meip_o``, ``hart_seip_o``  hart        synchronized in the hart's cluster clock
``hart_geip_o[h]``, ``hart_sgeip_o``  hart    hgeip bits 1..NumGuests, and SGEIP
``qreqn_i``, ``qacceptn_o``,      async       AMBA Low Power Interface Q-channel of the block
``qdeny_o``, ``qactive_o``
``wake_req_o[c]``, ``wake_ack_i[c]``  always-on  wake request/acknowledge per cluster
================================  ==========  =================================================

The AXI ports are 64-bit data, 64-bit address, 8-bit ID. The IMSIC aperture accepts up to
WriteBufDepth writes outstanding (16 at tensor-array).

Clocks and resets
=================

The three clocks are asynchronous to one another. Each reset input is asserted asynchronously
and may be released at any time; the block releases it internally through a reset synchronizer
in its own domain. A cluster's hart reset also resets the hart half of that cluster's CSR
crossings: assert it only while the cluster's harts have no CSR access outstanding, and assert
the fabric reset together with every cluster reset (the crossing's halves must be reset
together; the common-cell page gives the rule).

Timing constraints
==================

Every clock-domain crossing goes through the common cells. Paths that need constraints:

* the first flop of every ``esk_sync`` (false path from the source domain);
* the held request and response payload registers of ``esk_cdc_req_rsp``, captured in the other
  domain two or more cycles after the toggle: constrain them with a maximum data-path delay of one
  destination clock period;
* the always-on slice's reads of fabric registers that are static while the fabric clock is
  stopped (through ``esk_sync``).

Power
=====

The block is a Q-channel device ("AMBA Low Power Interface Specification", chapter "Q-Channel")
toward the SoC's clock controller for the fabric clock, and has one four-phase wake pair per
cluster toward the cluster's power controller. The states and rules are in the architecture
specification, section "Power states", and the power controller's unit page.

Clocks and the Q-channel:

* ``clk_aon_i`` runs whenever the block is powered; the always-on slice never stops.
* Hold ``qreqn_i`` high while ``rst_aon_ni`` is asserted and for two always-on cycles after its
  release; the block leaves reset in Q_RUN.
* Deep idle entry: lower ``qreqn_i`` only in Q_RUN with the fabric clock running (``qactive_o``
  low is the hint that the block is idle). Wait for ``qacceptn_o`` low (Q_STOPPED) or
  ``qdeny_o`` high (Q_DENIED). Only after ``qacceptn_o`` is low may the fabric clock be stopped;
  keep it running in every other state.
* Deep idle exit: on ``qactive_o`` high (or whenever the SoC wants), restart the fabric clock,
  then raise ``qreqn_i``; wait for ``qacceptn_o`` high before lowering ``qreqn_i`` again. After
  a deny, raise ``qreqn_i`` and wait for ``qdeny_o`` low. Never raise ``qreqn_i`` before one of
  the two answers.
* ``qactive_o`` is a flop output in the always-on clock; a wired edge in deep idle raises it
  within 3 always-on cycles.
* Light idle needs nothing from the integrator: the internal clock gates open by themselves;
  ``test_en_i`` holds them open during scan.

Cluster power-down (software on any hart, or the cluster's power controller through the APLIC
slave's control and status page):

#. Stop the cluster's harts from issuing CSR accesses (the block cannot stop a hart).
#. Write clctrl[c].SLEEP = 1; poll clstatus[c] until ASLEEP = 1. The block has then drained the
   cluster's CSR crossings (a claim whose answer a hart did not take is rolled back and its
   identity pending again) and holds both halves in reset.
#. Gate the cluster's hart clock and power the cluster down. Clamp the cluster's CSR request
   valids and response readies to 0 while it is off (isolation): a high valid is pending work
   and keeps ``qactive_o`` high.
#. While ASLEEP, an interrupt deliverable to a hart of the cluster raises ``wake_req_o[c]``. The
   cluster's power controller raises ``wake_ack_i[c]`` when it has taken the request, keeps it
   high until ``wake_req_o[c]`` is low, then lowers it. One wake per sleep period.

Cluster power-up:

#. Power the cluster, run its hart clock, release ``rst_hart_ni[c]`` if it was asserted.
#. Write clctrl[c].SLEEP = 0; poll clstatus[c] until ASLEEP = 0; the CSR ports of the cluster
   then take accesses again.

Software
========

Software sees the IMSIC interrupt files through the aperture (seteipnum) and through each hart's
CSRs (forwarded by the core over the CSR port), and the APLIC domains through their regions. The
register layouts are in the register specification.

``sw/`` holds a C register header (``sw/include/esk_aia_regs.h``) and a small bare-metal driver
(``sw/esk_aia_drv.h``, ``sw/esk_aia_drv.c``) with caller-supplied MMIO and CSR accessors;
``sw/README.md`` gives its bring-up order in MSI mode, which the top-level test ``driver`` runs
on the RTL, and the functions not yet run on the design (direct mode, the control and status
page).

Not yet built
=============

The README's known-issues list names the parts of the block that are not built yet and what the
top level drives in their place.
