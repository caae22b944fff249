============================
Esker-AIA architecture
============================

Esker-AIA is a RISC-V Advanced Interrupt Architecture subsystem for up to 32 harts: a four-domain
APLIC for up to 1023 wired sources, per-hart IMSIC interrupt files (machine, supervisor and guest
files) held inside the block so that they keep working while the harts are clock-gated or off, an
AXI4 MSI aperture, an AXI4 MSI master for targets outside the block and a direct internal message
channel from the APLIC to the block's own interrupt files.

The programming model is that of "The RISC-V Advanced Interrupt Architecture", Version 1.0
(ratified), chapters on the IMSIC, the APLIC and the CSRs. Where that specification leaves a choice
to the implementation, or where a detail is not certain, the choice made here is stated in this
document or in the register specification (section "Interpretations" at the end of each).

.. contents::
   :local:

Block diagram
=============

::

                    fabric clock domain                                  hart clock domains
   AXI4 slave  +-------------+  set (port 0)   +-----------+ row events +--------------+
   IMSIC  ---->| MSI ingress |---------------->|           |----------->| top-identity |
   aperture    | write buffer|<-- done mask ---| file bank |<-- rescan -| engine       |
               +-------------+                 | 8 banks,  |            +--------------+
                                   set (port 1)| eip/eie   |                 |   | meip, seip,
               +-----------------+ credited    | SRAM rows |<-- CSR rows --+   | geip (fabric)
               | delivery router |------------>|           |               |   v
               | direct channel  |<- credits --+-----------+    +---------------------+
               +-----------------+                              | hart CSR channel    |==> CSR port,
                 ^          |  external MSIs                    | engine + crossings  |    meip, seip,
                 | messages +----> AXI4 master (MSI writes)     | + line synchronizers|    geip, sgeip
               +--------------+                                 +---------------------+    per hart
               | MSI notifier |  per-domain scans, 8 in flight
               +--------------+
                 ^  eligible sources, target reads, pending clears
   AXI4 slave  +--------------------+      +------------------+  always-on domain
   APLIC  ---->| APLIC domain block |<-----| wired-source     |<======= 512 interrupt wires
   regions     | root + 3 children  |      | gateway          |-------> activity (always-on)
               +--------------------+      +------------------+
                                           +------------------+
   Q-channel, wake pairs <================>| power and quiesce|  (clock gates, always-on slice)
                                           +------------------+

Clocks and resets
=================

==================  ================================================  ==================
clock               what runs on it                                   reset
==================  ================================================  ==================
``clk_fabric_i``    every unit's datapath and the AXI ports           ``rst_fabric_ni``
``clk_hart_i[c]``   the hart half of the CSR crossings of cluster c   ``rst_hart_ni[c]``
                    and the synchronizers of its interrupt lines
``clk_aon_i``       the always-on slice: input activity detection,    ``rst_aon_ni``
                    the Q-channel and the wake pairs
==================  ================================================  ==================

After reset the file bank and the APLIC target array clear every RAM row (one row of every RAM
per cycle) before their ports become ready; every interrupt file and target reads zero after reset.

The three are asynchronous to one another. Every reset input is asserted asynchronously and
released through ``esk_rst_sync`` in its own domain. Every signal that crosses between domains
goes through a common cell: ``esk_sync`` for levels and quasi-static values, ``esk_cdc_req_rsp``
for the CSR request/response crossing. Reference clocks for the ASAP7 flow: fabric 500 MHz,
hart 450 MHz, always-on 100 MHz.

Units
=====

==================  ==================  ===========================================================
unit                folder              boundary
==================  ==================  ===========================================================
MSI ingress         ``msi_ingress``     AXI4 aperture slave; decodes each write beat to hart, file
                                        and identity; holds up to WriteBufDepth writes until the
                                        file bank commits them; answers B and R
interrupt file bank ``file_bank``       eip and eie of every file in NumBanks single-port SRAM
                                        banks; a three-stage read-modify-write pipeline per bank;
                                        two set ports, a CSR row port, a rescan read port
top-identity engine ``top_identity``    per-file row summary and cached top identity; eidelivery
                                        and eithreshold; meip, seip and guest lines (fabric domain)
hart CSR channel    ``csr_channel``     per hart: the CSR crossing, the fabric-side CSR engine
                                        (select decode, claim, hgeie), the line synchronizers
wired-source        ``gateway``         synchronizers, rectification and edge detection per source;
gateway                                 the always-on activity detector
APLIC domain block  ``aplic``           AXI4 region slave; per-source ownership, mode, pending and
                                        enable; the target array; msiaddrcfg; genmsi
MSI notifier        ``msi_notifier``    per-domain scan over pending-and-enabled words; target read,
                                        address formation, route check; up to MsiInFlight messages
delivery router     ``delivery_router`` internal messages to the file bank over the credited direct
                                        channel; external messages to the AXI master
AXI master          ``axi_master``      MSI writes to targets outside the block, up to 8 outstanding
IDC                 ``idc``             direct-mode delivery: per domain that can run in direct mode,
                                        one interrupt delivery controller per IDC hart of the domain
power controller    ``power``           always-on Q-channel device, quiesce handshake with the
                                        fabric, light-idle clock gates, cluster sleep and wake
control and status  ``csp``             the implementation-defined control and status page:
page                                    identification, power and cluster sleep, MSI master error
                                        record, route-refusal count, MSI write attributes
==================  ==================  ===========================================================

The top level ``rtl/top/esk_aia_top.sv`` instantiates every unit. An output of a unit not yet
wired is tied at the top to its safe idle value; each tie-off is in the README's known-issues
list. At the boundary of each of the three AXI ports the top level places an AXI4 register
slice (``esk_axi_slice``, a common cell): every AXI port output comes from a flop and no path
runs through logic from a port input to a port output. Each slice adds one fabric cycle to each
direction of its port.

Interfaces
==========

All interfaces between units are in the fabric domain unless stated. Structs whose widths follow
the configuration are declared by ``ESK_TYPEDEF_ALL`` in ``rtl/pkg/esk_typedef.svh`` and passed as
type parameters. Valid/ready handshakes follow the AXI rule: valid never waits for ready, and once
valid is high the payload is stable until the transfer. Bit vectors indexed by source run
``[NumSources:0]``; bit 0 (no source 0 exists) is always zero.

Set ports (ingress and direct channel to file bank)
---------------------------------------------------

``esk_set_req_t {hart, file, id, tag}``. Port 0 carries aperture writes, port 1 the direct channel.
The identity is always 1..NumIds: the sender drops identity 0 and identities above NumIds itself.

* Port 0 is valid/ready, one port per bank: the ingress's per-bank set queues offer their heads
  on ``set0[b]``, which carries rows of bank b only; ``set0_ready[b]`` (the bank's port-0 queue
  has room) comes from registers.
* Port 1 is credited: the router sends only while it holds a credit (``esk_credit_cnt`` with
  DirectDepth credits); the file bank returns one credit per entry leaving its direct FIFO.
* Completion: per port, a mask ``set_done[set_tags-1:0]`` with bit t high for one cycle when the
  write-back of the request tagged t is done (the RAM write of its row happens in that cycle or
  has happened). Several bits may be high in one cycle (different banks). A sender does not reuse
  a tag before its done bit.
* Ordering: requests of one port to one bank are applied in order; there is no order between
  banks, or between the two ports.

CSR row port (CSR engine to file bank)
--------------------------------------

One port per bank: ``esk_bank_csr_req_t {hart, file, row, eie, func, data, half_en}`` valid/ready on
port b carries only rows of bank b (the CSR channel routes by ``esk_pkg::row_bank``), so a busy bank
holds only the harts that wait for it. ``esk_bank_csr_rsp_t {hart, rdata}`` valid only, one port for
all banks (the engine always accepts). ``rdata`` is the row before the operation, ``func`` one of
Read, Write, Set, Clear applied to the row operand under the row mask: ``data`` is one HartXlen-bit
register, repeated over the 64-bit row at HartXlen 32, and ``half_en[i]`` lets the operation change
row bits 32i+31:32i (both at HartXlen 64, the register's half at 32). Responses return in request
order per bank; the engine has at most one operation outstanding per hart, so the ``hart`` field
routes the response.

Claim port (CSR channel to file bank)
-------------------------------------

``esk_claim_req_t {hart, file, id}``: the read-and-clear of eip bit ``id`` of a file, one bank
operation. At most one claim per cycle; ``claim_ready[b]`` (per bank, from registers) and the
channel sends a claim only to a ready bank, so a valid claim is captured in its cycle. The
capture fixes the claim's place among the sets of its row (no set issues in that bank between
the capture and the claim). ``claim_done[h]`` (valid only, one bit per hart) rises in the cycle
the claim's row is written. The claim's row event carries ``csr`` set.

Row events (file bank to top-identity engine)
---------------------------------------------

``esk_row_evt_t {hart, file, row, rescan, csr, nonempty, first}``, one per bank per cycle, valid
only. Every operation of the bank pipeline (a set, any operation of the CSR row port on an eip or
eie row, including a Read, and a rescan read) produces one event in its last stage, carrying
the row's pending-and-enabled state afterwards: ``nonempty = |(eip & eie)`` and ``first`` = the
lowest set bit of ``eip & eie``. ``rescan`` marks the answer to a rescan read, ``csr`` an
operation of the CSR row port.
Events of one row are produced in the order its operations were applied.

Rescan port (top-identity engine to file bank)
----------------------------------------------

``esk_rescan_req_t {hart, file, row}`` valid/ready: read one row and produce a row event with
``rescan`` set. ``rescan_free[b]`` (per bank, registers) tells the engine which banks' rescan
holding registers are free; the engine offers a read only to such a bank, so the port never
waits for a busy bank. ``rescan_ready`` is a register of the file bank (its rescan skid register
is empty): a read offered to a busy bank all the same waits in that register. A rescan read has
priority over set traffic in its bank (one slot per claim, eie clear or eip clear).

Claim notice (CSR engine to top-identity engine)
-----------------------------------------------

``claim_valid, claim_hart, claim_file`` (registered): a claim of file f of hart h was captured by
the file bank in the previous cycle (and answered then); at most one notice per cycle; the notice
comes at least two cycles before that claim's row event (the engine needs one). The engine raises ``top_busy[h][f]``
from the next cycle until the claim has produced its row event (``csr`` set) and any rescan it
starts has finished.

Interrupt-register port (CSR engine to top-identity engine)
-----------------------------------------------------------

``esk_ireg_req_t {hart, file, sel, we, wdata}`` valid only; ``esk_ireg_rsp_t {hart, rdata}`` valid
one cycle later with the old value. eidelivery and eithreshold are flops in the engine.

Top identities and lines (top-identity engine to CSR channel)
-------------------------------------------------------------

Flat arrays, registered: ``top_id[h][f]`` (the threshold-filtered top identity of file f of hart
h, 0 when none), ``top_busy[h][f]`` (a claim or rescan is in progress and ``top_id`` is not to be used),
``meip[h]``, ``seip[h]``, ``geip[h][g-1]`` for guest g (fabric domain).

APLIC to notifier
-----------------

* ``msi_pend[d][NumSources:0]``: sources eligible for an MSI in domain d: active in d, pending,
  enabled, d's domaincfg.IE = 1 and DM = 1 (MSI). Registered. ``msi_pend_any[d]``: a flop equal
  to the OR of ``msi_pend[d]`` in every cycle (loaded from the next state), for the notifier's
  clock request.
* Target reads: ``esk_tgt_rd_req_t {src}`` valid/ready, ``esk_tgt_rd_rsp_t {src, target}`` valid
  only, some cycles later, in order.
* ``msi_addr_cfg`` (``esk_pkg::msi_addr_cfg_t``): the root's msiaddrcfg fields; ``dom_ie[d]``,
  ``dom_dm[d]``.
* Configuration changes, one cycle pulses: ``src_cfg_wr {valid, src}`` when a source's sourcecfg
  (including delegation) or target changes; ``dom_cfg_wr[d]`` when domaincfg or any msiaddrcfg
  register changes.
* ``genmsi`` (``esk_genmsi_req_t``) valid/ready from the APLIC, ``genmsi_done[d]`` pulse back.

Notifier to APLIC
-----------------

``msi_offer {valid, src, src_onehot, dom_onehot}``: the issue stage's offer (the commit point
below), from the notifier's registers. The offer commits when, in the same cycle, the source is
eligible in the offered domain (its ``msi_pend`` bit), that domain's IE and DM are 1, and no
``src_cfg_wr`` of the source and no ``dom_cfg_wr`` of the domain comes. The APLIC evaluates this
per source from the offer and its own flops and clears the pending bit by the pending rules at
the end of the cycle; the notifier evaluates the same condition, registers it and hands the
message to the router in the next cycle. ``msi_sent {valid, src}``, registered: the offer of the
previous cycle committed (the APLIC asserts that it names exactly its own commit).

Notifier to router, router to external master
---------------------------------------------

``esk_msg_t {internal, hart, file, id, addr, data, tag}`` valid/ready, with one ready per path,
each from the router's registers: ``msg_int_ready`` (a direct-channel credit held) and
``msg_ext_ready`` (room in the external FIFO); the notifier applies the one its message's
``internal`` field selects, so no input of either unit reaches an output of it in the same
cycle. ``internal`` messages carry
hart, file and identity and a notifier tag (below MsiInFlight); external ones the MSI address and
data and, as their tag, their external entry (below AxiMstOutstanding), which is also their
write slot in the AXI master (AXI ID ``{alt, entry}``, one of the slot's two IDs). ``msi_tag_w`` covers both. Completion of internal messages back to the notifier:
``msg_done[MsiInFlight-1:0]`` mask, as for the set ports. The router always takes an external
message (the notifier issues one only with a free external entry, and the AXI master has a slot
and FIFO room for each entry).

AXI master to notifier
----------------------

``ext_cpl {valid, tag, resp}``: the B of the external message tagged ``tag`` arrived with
``resp``, one cycle after the B handshake; ``ext_to {valid, tag}``: that write's B has not come
``msi_timeout`` cycles after the master took it (once per write, never in a cycle with
``ext_cpl``). Both valid only.

A time-out retires the write: the external entry ``tag`` is free from the cycle after
``ext_to`` (the notifier records the error and re-pends the source by the rule of section
"Notifier to APLIC: re-pend"), and no ``ext_cpl`` follows for it. The write's AXI ID stays out
of use until its late B arrives, which the master consumes without a completion; the master
takes AWIDs from a pool larger than its AxiMstOutstanding write slots, so that retired writes
whose B never comes do not stop external delivery (AXI master unit page). A retired write is
still outstanding on the manager port: the master's ``idle`` stays low until its late B, so
the quiesce handshake never accepts with a write outstanding on the bus (a B that never comes
ends each quiesce request in a deny at the quiesce timeout).

Hart ports (top level, hart clock)
----------------------------------

``esk_pkg::csr_req_t`` and ``csr_rsp_t`` with valid/ready both ways, one access outstanding;
``meip_o``, ``seip_o``, ``geip_o[NumGuests]`` (hgeip bits 1..NumGuests) and ``sgeip_o``
(``|(hgeip & hgeie)``), each through a two-flop synchronizer in the hart's cluster clock.

Control and status page access (APLIC slave to control and status page)
-----------------------------------------------------------------------

The APLIC slave decodes, besides the domain regions, one 4 KiB page at ``AplicBase +
esk_pkg::CspOffset`` (``0x2_0000`` above the base, behind the four possible domain regions). Its
register access output carries ``acc_csp_o``: 1 for an access to that page (``acc_off_o[9:0]`` is
then the word offset within the page, ``acc_dom_o`` zero). ``esk_aplic`` steers such an access to
its control and status page port, ``esk_csp_req_t {we, word, wdata}`` valid/ready and
``esk_csp_rsp_t {rdata}`` valid only, at most one access in flight, the response at least one
cycle after the request. The page's bus rules are the APLIC slave's (32-bit registers, all four
strobes to write, reserved words read zero). Every unit that reports status to software extends
this one page; the register map is in the register specification, section "Control and status
page".

IDC interfaces (APLIC to IDC, IDC to top-identity engine)
---------------------------------------------------------

A domain can run in direct mode when its hart set contains at least one of the harts
0..NumIdcHarts-1 (the IDC harts); it then has one IDC per IDC hart in its hart set, and its
domaincfg.DM is writable. A domain without IDC harts has DM read-only 1. Shipped: the root and
S1 at tensor-array (IDCs of harts 0..3 in each), the root and S1 at bring-up (IDC of hart 0).

* ``idc_pend[d][NumSources:0]`` (APLIC to IDC, registered): sources eligible for direct delivery
  in domain d: active in d, pending, enabled, and d's domaincfg.DM = 0. IE is not part of it
  (the IDC line applies IE).
* ``idc_hart[NumSources:0]`` and ``idc_prio[NumSources:0]`` (APLIC to IDC, registered): the
  target's hart index (``idc_hart_w`` low bits; a target whose hart index is not an IDC hart of
  the owner domain is never eligible: the APLIC clears its ``idc_pend`` bit) and IPRIO
  (IprioBits bits, never 0) of each source, as stored in the direct-mode target format. Held
  in flops beside the target RAM, written with it.
* ``dom_ie[d]`` as for the notifier; ``src_cfg_wr`` and ``dom_cfg_wr`` pulses as for the
  notifier (a change of enable, priority or target starts a rescan).
* Register access (APLIC register pipeline to IDC): ``esk_idc_req_t {dom, idc, word, we,
  wdata}`` valid/ready, ``esk_idc_rsp_t {rdata}`` valid exactly one cycle after the accepted
  request. A topi or claimi read is accepted in its first cycle when the IDC's cached top is
  exact; otherwise the IDC holds ready low until one rescan of that IDC has ended, at most
  NumWords + 4 fabric cycles after the read's first cycle (13 at tensor-array, 5 at bring-up),
  with the IDC's triggers held meanwhile; the read answers for the IDC's inputs up to the cycle
  before its first cycle (IDC unit page, section "Register access and ready"). ready comes from
  the IDC's registers and the claim and configuration pulses. ``word`` is the
  register's byte offset bits 4:2 (0 idelivery, 1 iforce, 2 ithreshold, 6 topi, 7 claimi). The
  APLIC sends an access only for an IDC hart in the domain's hart set; other IDC offsets read
  zero in the APLIC.
* Claim (IDC to APLIC): ``idc_claim {valid, src}``, one cycle pulse in the cycle of the claimi
  read's response: the APLIC clears the source's pending bit by the direct-mode rules (a level
  source's pending follows its input). The claimi read returns the topi value of the cycle of
  the claim; the claimed source leaves ``idc_pend`` in the next cycle.
* Lines (IDC to top-identity engine, registered): ``idc_meip[NumIdcHarts]`` the OR of the lines
  of every machine-level direct-mode domain's IDC of that hart, ``idc_seip[NumIdcHarts]`` the OR
  over the supervisor-level domains. An IDC's line is ``IE and not DM and idelivery and (iforce
  or topi != 0)``.
* Status: ``idc_idle`` (no rescan pending or in flight, no trigger present or held).

The top-identity engine drives meip of an IDC hart from ``idc_meip`` while the machine file's
eidelivery is 0x40000000, and from the file's own line while it is 1; seip likewise from the
supervisor file's eidelivery and ``idc_seip``.

Notifier to APLIC: re-pend
--------------------------

``msi_repend {valid, src, dom}``: an external message of source src, sent by domain dom, was
not delivered (an error B or a time-out). The notifier raises it only when no configuration
write of the source or of dom took effect between the message's issue and its end (a stale flag
per external entry, as for the internal tags); the APLIC then sets the source's pending bit
again by the rule of a setipnum write, and only while the source is still active in dom and dom
is in MSI delivery mode: a re-pend never reaches a source owned by another domain. The notifier
holds a re-pended source from its scan (as after a route-check failure) until a configuration
write releases it, so a failing target causes no retry storm.

Error and route records (notifier and AXI master to the control and status page)
--------------------------------------------------------------------------------

* ``msi_err {valid, esk_msi_err_t}`` one cycle pulse: an external MSI write was answered SLVERR or
  DECERR, or its B did not arrive within the programmed timeout (``timeout`` set; the write is
  retired, section "AXI master to notifier").
* ``route_err {valid, esk_route_err_t}`` one cycle pulse: a message was refused at the route
  check (section "APLIC-to-file message path").
* From the page: ``msi_axattr {prot, cache, qos}`` (the AWPROT, AWCACHE and AWQOS of every MSI
  write, reset from the configuration's MsiAwProt, MsiAwCache, MsiAwQos) and ``msi_timeout``
  (24 bits, fabric cycles, 0 = no timeout).

Power and quiesce interfaces
----------------------------

* Clock requests: the file bank, the MSI notifier and the fabric half of each cluster's CSR
  crossings and engines (``cluster c``) each run on a clock gated by ``esk_clk_gate`` in the
  power controller, and each drives ``clk_req``: high when the unit needs its clock in this
  cycle. While it is low, every valid-only output of the unit is low and every ready and status
  output is stable; an input valid or pulse raises it in the same cycle, so a gated unit takes
  a request at the same edge as a running one and light idle adds no cycle to any budget of
  runs through the unit from an input to an output. The file bank's and the notifier's
  requests are built from registered terms only (a few gate levels to the gate's latch): a
  register of the unit's need in the previous cycle, the valids of the inputs that come from
  registers of their senders, and, for an input decoded too late for the gate, a registered
  level of its sender that precedes it: the CSR channel's ``cluster_idle`` for the file bank's
  claims, the APLIC's ``idle`` for the notifier's ``dom_cfg_wr`` (unit pages, section "Clock
  request"). The notifier's request is assembled in the top level from its registered need
  (its ``clk_req`` output) and the senders' flops: the APLIC's ``msi_pend_any`` flags (in place
  of an OR over every ``msi_pend`` bit), its genmsi and ``src_cfg_wr`` registers and ``idle``,
  the router's done register and the AXI master's completion and time-out registers; so the
  notifier has no path from an input to an output. Each unit
  keeps its clock one cycle longer than its work. The power controller opens a gate when its
  ``clk_req`` is high, when light idle is disabled in the control and status page, or when
  ``test_en_i`` is set.
* Port hold: the AXI register slice at each slave port takes ``hold`` from the power controller:
  while high it accepts no new AW or AR (beats of an accepted write burst and R beats still
  pass) and reports ``req_pending`` when a new AW or AR is waiting. The hold takes effect from
  the cycle after ``hold`` rises (an AW or AR can still be taken in that cycle), and
  ``req_pending`` is registered. Each slice also gives ``idle`` (none of its registers holds a
  transfer): a transfer taken just before the hold sits in the slice for a cycle or two while
  the unit behind it is still idle, so the quiesce handshake reads the slices' ``idle`` too.
* Quiesce handshake (fabric side of the power controller): it collects every unit's ``idle``
  output (ingress: write buffer empty and every B sent; APLIC slave idle; notifier, router and
  AXI master nothing outstanding; file bank and top-identity engine no operation or rescan;
  every cluster's crossings empty; IDC no rescan) and answers the always-on slice's quiesce
  request with accept (all idle with the ports held) or deny (a held port has a request, a
  CSR request is waiting, or a wake is in progress).
* Cluster quiesce (power controller to CSR channel): ``cluster_quiesce_req[c]`` level;
  ``cluster_quiesce_ack[c]`` rises when the cluster's crossings take no new request, every
  access of its harts has finished in the fabric, the cluster's hart ports have been closed in
  the hart clock (no answer is taken after that, so whether each answer was taken is final), a
  claim whose answer its hart did not take has been rolled back (the identity is pending again;
  one whose answer the hart took never is), and both halves of its crossings are held in reset;
  it falls after the request falls and both halves have left reset. With the cluster's hart clock
  stopped the port cannot close and the sequence goes on after a time-out (hart CSR channel unit
  page, section "Clocks, resets, quiesce and rollback").
* Fabric reset alone: allowed at any moment; the power controller completes any Q-channel
  handshake in progress (power controller unit page, section "Fabric reset during a
  handshake").
* Lines for the wake rule: ``fab_meip``, ``fab_seip`` (after the IDC hand-off) and
  ``fab_sgeip[h]`` (``|(hgeip & hgeie)`` in the fabric domain, from the CSR channel).
* Reset domains and clock-gate enables. ``cluster_clk_req[c]`` and ``cluster_idle[c]`` are
  flops of the ungated fabric clock, reset by the fabric reset only; no term that another
  reset drives asynchronously reaches them, or any next-state logic of the fabric domain,
  except through a synchronizer. A cluster reset (``rst_hart_ni[c]``) reaches the fabric half
  of the cluster's crossings as a reset asserted and released in the fabric clock, and the CSR
  engines act on the crossing state only through it. Every clock-gate enable is built from
  flops of the gated clock's own (ungated) domain.
* ``cluster_idle[c]`` is high only when no access of the cluster's harts is in flight, no claim
  rollback is owed, and the cluster quiesce handshake is at rest (request equal to
  acknowledge). The power controller accepts a Q-channel request only while every cluster's
  handshake is at rest and every ``cluster_idle`` is high.
* ``hart_req_active[h]`` (CSR channel to power controller, hart clock of h's cluster): a flop,
  hart h's request valid while its port is open; low while the port is closed (quiesce, sleep)
  and while the cluster's reset is asserted. The power controller reads it through
  ``esk_sync`` for QACTIVE and the CSR deny cause, in place of the raw request valid.
* Cluster sleep state: clctrl.SLEEP and each cluster's sleep and wake state are held in the
  always-on domain, reset by the always-on reset only, so that a fabric reset does not lose
  them; the control and status page writes SLEEP through a request/acknowledge crossing and
  reads SLEEP, ASLEEP and WAKE through synchronizers; PENDING is a fabric flop (power controller
  unit page).

Configurations
==============

=====================  ============================  ========================
field                  tensor-array                  bring-up
=====================  ============================  ========================
harts, clusters        32 in 4 clusters of 8         2 in 1 cluster
files per hart         M, S, 4 guests                M, S, 1 guest
identities per file    511 (8 rows)                  63 (1 row)
wired sources          512                           32
domains                root M (all harts); S1 harts  root M, S1 (both harts)
                       0-15; S2 16-23; S3 24-31
IDC harts              4                             1
hart XLEN              64                            32
file-bank banks        8 (192 rows each, three       2 (4 rows each, two
                       128 x 64 RAMs)                4 x 64 RAMs)
write buffer           16                            2
direct channel         4 credits                     2 credits
messages in flight     8                             2
AXI master outstanding 8                             2
IMSIC M / S base       0x2000_0000 / 0x2400_0000     0x2000_0000 / 0x2400_0000
hart-index layout      LHXW 3, HHXW 2, HHXS 0        LHXW 1, HHXW 0
APLIC base             0x0C00_0000, 32 KiB/domain    0x0C00_0000, 32 KiB/domain
=====================  ============================  ========================

The configuration struct is ``esk_pkg::esk_cfg_t``; the two constants are
``esk_pkg::EskCfgTensorArray`` and ``esk_pkg::EskCfgBringUp``. ``esk_pkg::cfg_error`` states every
legality rule and every unit checks it at elaboration.

Address map
===========

IMSIC aperture
--------------

One 4 KiB page per interrupt file, laid out as the AIA MSI address formula expects so that the
block's own APLIC and any external APLIC target the files by hart index. A hart number h is the
hart index ``{group, hart-within-group}`` with HartIdxBits (LHXW) low bits.

* Machine files: ``ImsicMBase + (group << (GroupShift + 24)) + (hart_in_group << 12)``.
* Supervisor and guest files: ``ImsicSBase + (group << (GroupShift + 24)) +
  (hart_in_group << (guest_sel_w + 12)) + (guest << 12)``, guest 0 being the supervisor file and
  1..NumGuests the guest files; guest_sel_w is the number of bits needed for 0..NumGuests.
* Within a page, offset 0x000 is seteipnum_le and 0x004 seteipnum_be; all other offsets of a page
  that maps to a file read zero and ignore writes.
* Holes answer DECERR: an address inside a region that maps to no file (hart number
  NumHarts or above, guest index above NumGuests, bits between the fields not zero), and every
  address outside both regions.

APLIC regions
-------------

Domain d's registers occupy ``AplicBase + d * 0x8000`` to ``+ 0x7FFF``; the register layout
within a region is in the register specification. Addresses in no configured domain answer
DECERR.

File bank and the throughput argument
=====================================

Every MSI is a read-modify-write of one 64-bit eip row: the RAM macros available for ASAP7 are
single-port with no write mask, so a row update needs one read cycle and one write cycle of its
bank. The aperture must accept one write per fabric cycle (at least 95% AW/W utilization over
10,000 single-beat writes from 8 IDs to random files at tensor-array) while CSR traffic never
backpressures it.

Banking
-------

The rows of all files are spread over NumBanks banks (8 at tensor-array) by the row key
``{hart, file, row}``: the bank is the XOR of all 3-bit fields of the key, bank = key[2:0] XOR
key[5:3] XOR key[8:6] XOR key[10:9], and the address within the bank is ``{file, hart}`` =
``{key[5:3], key[10:6]}``, the other key bits with the file field on top (``esk_pkg::row_bank``
and ``row_addr``); for a fixed address key[2:0] takes each value once, so the mapping is a
bijection, and the six files fill addresses 0 to 191 of each bank. At tensor-array the bank is
row XOR file XOR hart[2:0] XOR hart[4:3]: every key field reaches the bank. The eight rows of
one file fall in eight different banks, and so does one row of the files of one hart; the same
row of the same file kind falls in eight different banks on harts 0 to 7 and in each bank on
four of the 32 harts; row 0 of some file lies in every bank.
Each bank holds its eip and eie rows on three single-port RAMs of 128 x 64 at tensor-array (two
of 4 x 64 at bring-up): the addresses form groups (of 64 at tensor-array), RAM i holds the eip
rows of group i and the eie rows of group i + 1 (group 0 for the last RAM), so the eip and eie
rows of an address are in two different RAMs, read together and written separately (file bank
unit page, section "RAM layout"). Every macro row is addressable: 24 macros of 128 x 64
instead of 16 of 256 x 64 of which a quarter was never addressed.

Pipeline and bank slots
-----------------------

Each bank runs a three-stage pipeline: S1 reads the eip and eie rows, S2 receives the data,
applies forwarding and computes the new row, S3 emits the row event; the new row of an
operation that writes is then held in the bank's write-back register (the last stage's row).
A later operation on the same row takes the row from the register instead of the RAM, and its
update replaces the register's: successive updates of one row are combined there, and the RAM
is written only on a row change (the eviction, in the S2 cycle of a writing operation of
another row, a cycle in which the bank issues nothing) or in a cycle in which nothing issues.
So one bank sustains one update per cycle for a stream to one row, and one update every two
cycles for distinct rows (each needs a read and a write on the single port); the eight banks
sustain at least four per cycle against a demand of at most two (one ingress write and one
direct-channel message). Operations that do not write (rescan reads, CSR reads) take one slot
and neither load nor evict the register; sets whose bit is already set, known only in S2,
count as writes.

Forwarding: the latest value of a row is in S2 (a writing operation), else in the write-back
register, else in the RAM; a row leaves the register only by a RAM write of it, in a cycle in
which nothing issues. S1 compares its row with the register's row of the next cycle and S2 takes
the register's rows on a match, so back-to-back and combined updates of one row in any mix of
sets, claims, CSR writes and rescan reads are applied exactly once each, in order. Completion
(the done bits and the B after them) comes in S3, when the update is in the register that the
next read of the row takes.

Scheduling rule
---------------

Each cycle, each bank issues at most one operation into S1, unless the port writes back an
evicted row in that cycle, chosen in this order:

1. a claim, from the cycle after its capture (the claim notice leaves in that cycle and leads the
   claim's row event by two cycles); while a claim is held no set issues in its bank;
2. a CSR row operation that has waited 32 cycles (the CSR starvation guard);
3. set traffic that has waited 8 cycles (the set starvation guard);
4. a rescan read (at most one per claim, eie clear or eip clear; it bounds the next-top latency);
5. set traffic: the heads of the port-0 and port-1 queues of that bank, alternating round-robin
   when both wait (neither starves the other);
6. a CSR row operation, when nothing above is waiting.

While either guard is owed, the bank captures no new claim, so claims, which take the first
free slot, cannot starve sets or CSR operations: a guarded operation waits at most for the one
claim already held.

The ingress decodes each beat into a per-bank queue (BankQueueDepth entries per bank and port),
so a busy bank stalls the aperture only when its own queue is full.

Worst case and why nothing starves
----------------------------------

* Random files: each bank sees one eighth of the writes, 25% of its slots; a two-entry queue is
  rarely full, and the 16-entry write buffer hides the commit latency (about eight cycles), so the
  aperture accepts a write every cycle. CSR operations use the free slots and never delay a set.
* All writes to one row: combined in the write-back register, one update per cycle, so the
  aperture runs at full rate. All writes to distinct rows of one bank: the bank sustains one
  update every two cycles, so the aperture runs at 50% for that traffic; that is the stated
  worst case. CSR
  operations of that bank then get one slot in 33 by the starvation guard, which is the only case
  in which CSR traffic takes a slot a set could have used.
* The direct channel and the aperture alternate per bank, so neither starves; rescan reads are
  bounded by the claims that cause them.
* Claims: one per cycle for the whole block, each one slot of its bank and an eviction slot when
  it changes the bank's write-back row. A claim is held in its
  bank for at most four cycles; a stream of claims to one bank yields to set traffic after 8
  cycles of set waiting (guard 3). With random files a claim rarely finds its bank's claim
  register busy, and sets lose at most the two slots of each claim (its own and an eviction).

Top identity
============

For each file the engine keeps a summary bit per row (the row has a pending-and-enabled identity)
and the cached top identity: the lowest pending-and-enabled identity, independent of eithreshold.
The threshold is applied after the cache: ``topei = top`` if ``eithreshold = 0`` or
``top < eithreshold``, else 0; so a threshold change needs no rescan, only the compare, and takes
effect within two cycles. The interrupt line of a file is ``eidelivery = 1 and topei != 0``, held
stable across rescans (below); with eidelivery 0x40000000 (the M and S files of IDC harts) meip
or seip is the IDC unit's line instead.

On each row event the engine updates the summary bit of that row and the cache:

* the row holds identities below the cached top (or the cache is empty) and is nonempty: the top
  becomes ``row * 64 + first``;
* the row is the top's row: the top becomes ``row * 64 + first`` if nonempty, else the engine
  starts a rescan: it takes the lowest summary row above, reads it through the rescan port and
  takes its ``first`` (or 0 if no summary bit is set);
* otherwise the cache is unchanged.

While a rescan runs, ``top_busy`` is high and sets of the file update the summary and a pending
minimum that merges with the rescan result. Events of one file from several banks in one cycle
are combined by a minimum. No loop searches the RAM: a rescan reads one row, chosen by the summary
bits.

Stable lines. A line stays asserted across a claim, an eip or eie write and a rescan while any
identity that is still pending, enabled and passes eithreshold exists, and falls only when none
does. During a rescan or a claim (from the claim notice to the Clear's row event) the engine
knows the summary rows whose first is not yet known: such a row lies wholly below eithreshold
(it passes for certain), holds it (it may pass) or lies above it (it cannot pass). The line is
high when a passing identity is certain (the cache, or an unknown row wholly below the
threshold), keeps its value while one is only possible, and is low when none can exist. It never
falls while a deliverable identity exists and never rises without one; it may fall late, at the
latest when ``top_busy`` falls (5 cycles after a claim notice at an idle bank, 9 with one rescan
read). The line is one flop per file, so it cannot glitch. The top-identity unit page gives the
rule in full and the assertions that check it against an exact shadow of the rows.

Hart CSR channel and claims
===========================

Each hart has one ``esk_cdc_req_rsp`` crossing between its cluster clock and the fabric clock,
one access outstanding, and a fabric-side engine on the cluster's gated fabric clock that decodes
the access:

* eidelivery and eithreshold go to the interrupt-register port;
* eip and eie selects become CSR row operations on the port of the row's bank (XLEN 32: select
  0x80 + k covers identities 32k..32k+31, half of row k/2; XLEN 64: even k covers row k/2, odd k
  is illegal);
* the engine registers the request, then its decode, and executes in the third fabric cycle; a
  topei read answers from ``top_id`` there (waiting while ``top_busy``); a topei write with a
  nonzero top is a claim (below);
* hgeip reads the file lines of the hart's guests; hgeie is a flop in the engine;
* a select that is reserved or not implemented, an odd eip/eie select at XLEN 64, a VS access
  with VGEIN 0 or above NumGuests, and a write to hgeip answer with ``error`` and change nothing.

Atomic claim
------------

A claim's read and clear are one operation of the file bank's read-modify-write pipeline. The
engine reads the top identity i (not busy) in its execute cycle and offers the read-and-clear of
i to the claim port; the file bank captures it in the bank of i's row, and from that cycle no
set issues in that bank before the claim, so the capture fixes the claim's place among the sets
of its row (the pipeline's forwarding applies them in that order). The answer i is released to
the crossing in the capture cycle, not earlier. Between the read and the capture i stays pending
and enabled (only this hart's CSR operations clear an eip or eie bit or change the threshold,
and the hart has nothing else in flight); an assertion in the bank checks that the claimed bit
is pending and enabled when the claim is applied. Port-level contract, for a claim that answers
identity i and a set of identity i of the same file:

* a set whose aperture write (AW and W) is accepted after the hart received the claim's answer
  leaves i pending: it reaches the bank after the capture and is applied after the claim;
* a set whose B was received before the claim request was issued is consumed by the claim: it was
  applied before the request, and the claim clears i once;
* a set in between is one or the other, never lost and never counted twice (the bank applies the
  set and the claim once each, in one order).

A set of another identity during a claim is never consumed by it; if it is lower than i it is
the next top identity. After the claim's row write (``claim_done``) the engine waits for
``top_busy`` of the file to fall before the hart's next access is accepted, so no later access
sees the old top.

Isolation
---------

No hart's traffic can hold another hart's claim or the top-identity engine's rescans for more
than a bounded time:

* CSR row operations go through one round-robin port per bank; a bank that is busy (for
  example under saturating set traffic, where a CSR operation waits for the 32-cycle guard)
  holds only the harts waiting for that bank.
* Claims have their own port: round-robin over the harts, one capture per cycle. A claim waits
  at most NumHarts - 1 captures of other harts' claims, and for each capture at most 10 cycles
  for its bank's claim register (at most three cycles until the held claim issues, plus a guard
  owed in the bank): at most ``(NumHarts - 1) * 11 + 10`` cycles (351 at tensor-array, 21 at
  bring-up), asserted in the RTL. CSR row operations of other harts never delay a claim.
* A rescan read waits in its bank behind at most an armed claim, a guarded CSR operation and a
  guarded set, each at most two slots.

Cluster quiesce, cluster reset and claim rollback
-------------------------------------------------

A claim's answer can be lost only in the crossing, when the cluster's crossings are reset before the
hart takes it. The engine keeps such an answer as owed from the capture until the fabric has seen
the hart take it (a toggle per response taken at the hart port, synchronized into the fabric clock
and compared with a toggle per response sent, confirmed over two cycles). If the crossing is reset
first (by ``rst_hart_ni[c]`` or the cluster quiesce, at any moment; a fabric reset clears the
interrupt files as well), the engine rolls the claim back: one bank operation, a Set of the claimed
eip bit on the bank's CSR row port, before it takes any new access. The claim and its rollback are
thus each one bank operation, and the identity is pending again. Stated limit of an asynchronous
cluster reset (``rst_hart_ni[c]``): an answer that the hart takes within the synchronizer delay
(about four fabric cycles) before the crossing reset is rolled back too, so a hart that is being
reset while taking an answer may see the identity once more; it is never lost. The cluster quiesce
has no such window (below). An access not yet executed when the reset comes is abandoned without effect; one already sent
to the bank or the interrupt-register port is completed there and its answer dropped, so no access
has a half-applied effect.

Cluster quiesce (``cluster_quiesce_req[c]``): the engines of the cluster take no new access from
their crossings; when every engine is idle, a stop level closes the cluster's hart ports in the
hart clock (from that hart edge no answer is taken and one on the port is withdrawn), its
acknowledge returns through a synchronizer, and after a few cycles more, in which the last take
is confirmed, the owed state is final; then both halves of the cluster's crossings are put in
reset (a request still in a crossing is discarded without effect); owed claims are rolled back;
then ``cluster_quiesce_ack[c]`` rises. A claim whose answer the hart took is therefore never
rolled back, and one whose answer it did not take always is. With the hart clock stopped the
ports cannot close and the sequence goes on after a time-out of 128 fabric cycles (exact while the
clock stays stopped; hart CSR channel unit page). When the request falls the reset and the stop
are released and the acknowledge falls once both halves have left reset. hgeie is held in the
engine and survives. The cluster quiesce is tested against a claim's answer by the CSR channel's
unit testbench; at the top level, ``pwr_wake`` and ``pwr_random`` put clusters to sleep without a
claim in flight, and ``pwr_claim_reset`` resets one cluster alone (``rst_hart_ni``).

Wired inputs and the gating transition
======================================

* Fabric clock running: each input passes a two-flop ``esk_sync`` in the fabric clock; the
  gateway rectifies it by the source mode (inverted for Edge0 and Level0, zero while inactive or
  detached) and detects a rising rectified edge against the previous sample. This path is what the
  14-cycle budget below uses.
* Fabric clock gated (deep idle): the always-on slice samples every input through its own
  two-flop synchronizer at 100 MHz and counts, per source, the transitions it sees (0, 1, or 2
  and more, saturating), starting from the fabric's frozen last sample. It raises activity
  from the OR over active sources of "a transition seen" in its third cycle; the power
  controller's QACTIVE flop takes the same OR as one term of its input, so ``qactive_o`` rises
  at that edge too (section "Power states"). The fabric's sample registers and the per-source active flags are static while
  the fabric clock is stopped, so the always-on slice reads them through ``esk_sync`` without a
  race.
* Handover on exit: after the fabric clock restarts (and likewise when a quiesce request is
  denied after the always-on slice was armed), the power controller pulses the resume and then
  freezes the always-on counters; the fabric reads the frozen counts and last samples (static, through ``esk_sync``)
  and, in one cycle, turns them into rises: for an edge mode a rising rectified edge happened if
  two or more transitions were seen, or one transition ending at a rectified 1; for a level mode
  if the final rectified value is 1 and either the frozen one was 0 or two or more transitions
  were seen. In the same cycle each edge detector's reference is loaded with the always-on
  slice's last sample, and the fabric's own detection resumes from it. A transition before the
  freeze is counted by the always-on slice only; one after it changes the fabric's sample
  relative to the loaded reference and is counted by the fabric only. No edge is counted twice.
* Handover on entry: the counters start from the fabric's frozen samples, so a transition after
  the fabric's last sample is counted by the always-on slice.
* Stated limit: while the block enters, stays in or leaves deep idle, an edge-sensitive input must
  hold each level for at least four always-on periods (40 ns) to be seen; a shorter pulse in that
  time may be missed. While the fabric clock runs, a level held for two fabric cycles is seen.

Power states
============

The power and quiesce controller (unit page "Power and quiesce controller") runs three states.
The Q-channel is that of "AMBA Low Power Interface Specification", chapter "Q-Channel": the
block is the device, the SoC's clock controller the controller.

* Run: every clock runs; the Q-channel is in Q_RUN. ``qactive_o`` is high while any unit is
  busy, a request waits at a slave port or a hart CSR port, or a cluster wake is in progress;
  low otherwise, so that the controller may ask for a quiesce.
* Light idle: the fabric clock runs; the clocks of the file bank, the MSI notifier and the fabric
  half of each cluster's CSR crossings and engines pass ``esk_clk_gate`` cells whose enable is
  the unit's clock request (section "Power and quiesce interfaces"), or 1 while the control and
  status page's pwrctrl disables light idle or ``test_en_i`` is set. Light idle has no
  handshake: a gate opens in the cycle its unit requests the clock.
* Deep idle: the Q-channel state Q_STOPPED. The controller may stop the fabric clock; only the
  always-on slice runs: the gateway's always-on detection, the Q-channel state machine, QACTIVE
  and the wake pairs.

Entry. On QREQn low (Q_REQUEST) the always-on half arms the gateway and asks the fabric half to
quiesce; the fabric half holds both slave ports (no new AW or AR; accepted bursts complete) and
accepts once every unit has been idle for 8 consecutive fabric cycles with the gateway's fabric
detector held: the ingress's write buffer empty and every B sent, the APLIC slave idle, no
notifier message in flight and nothing left to scan, the router and the AXI master with nothing
outstanding, the file bank and the top-identity engine with no operation or rescan, every
cluster's crossings empty, no IDC rescan. The always-on half lowers QACCEPTn when it has seen the
accept for two always-on cycles, the gateway's always-on slice records, and no wake races in.

Deny. QDENY rises instead when, between QREQn falling and QACCEPTn falling, a wake races in: a
transition of a wired source seen by the armed always-on slice, an AW or AR valid at either slave
port, a CSR request valid at a hart port, a cluster wake in progress, work seen by the fabric
after its accept; or when the fabric denies (a request waiting at a held port, or the units not
idle within 1024 fabric cycles). The cause is recorded in pwrstatus. A request in progress at
QREQn (a multi-beat APLIC access, a stream of MSIs) therefore either completes before the accept
or, when the next request of the stream waits at the held port, ends in a deny; nothing is cut.
A wired edge or MSI that arrives around the accept either denies the request (before QACCEPTn
falls) or, after it, is held (the gateway's always-on slice records the edge; the AW waits at the
port) and raises QACTIVE; nothing is lost.

Exit. The controller restarts the fabric clock and raises QREQn (Q_EXIT); after a deny it raises
QREQn (Q_CONTINUE). In both cases the gateway's resume hand-over (section "Wired inputs and the
gating transition") runs, the fabric releases the port hold, and only then does the state machine
return to Q_RUN (QACCEPTn high, or QDENY low).

Cluster sleep. Each cluster has a sleep state set by software in the control and status page
(clctrl.SLEEP) before the cluster powers down, in the style of a redistributor's processor-sleep
handshake: the controller raises the cluster quiesce request to the CSR channel, which drains the
cluster's crossings (rolling back a claim whose answer the hart never took) and holds both halves
in reset; the acknowledge makes clstatus.ASLEEP 1. While ASLEEP, an interrupt deliverable to any
of the cluster's harts (meip, seip, or a guest line whose hgeie bit is set) raises
``wake_req_o[c]`` by the four-phase rule, also from deep idle (an MSI or a wired edge first
raises QACTIVE, the fabric restarts, the interrupt reaches the line), and again after each
acknowledge falls while the condition holds, so an interrupt that arrives after a wake was
acknowledged is signalled too. The sleep state, ASLEEP and the wake state are held in the
always-on domain, so that a fabric reset does not lose them. SLEEP = 0 releases the crossings;
ASLEEP falls when both halves have left reset, and the wake rule holds through that release
phase, so a cluster whose hart clock is stopped can still be woken to leave sleep.

Decided for this project (binding on the RTL, the model and the tests):

* The Q-channel device leaves reset in Q_RUN only; the clock controller holds QREQn high while
  the always-on reset is asserted and for two always-on cycles after its release. A request
  withdrawn (QREQn high again) before QACCEPTn or QDENY answers it is a protocol error of the
  controller. The fabric clock runs in every Q-channel state but Q_STOPPED.
* A cluster's wake request rises while ASLEEP and an interrupt deliverable to one of its harts
  coincide, from ASLEEP rising until ASLEEP falls (the release phase after SLEEP = 0
  included), and again after each acknowledge falls while they still coincide. It rises only
  while the acknowledge is low, stays high until the acknowledge is high, and does not rise
  again before the acknowledge is low.

APLIC-to-file message path
==========================

Commit point: the notifier's issue stage offers the message's source to the APLIC and re-checks
that the source is still eligible (pending, enabled, active in the same domain, target not
written since it was read, domain IE and DM unchanged); in that cycle the APLIC clears the
pending bit where the re-check passes (it evaluates the same condition per source from the
registered offer), and the notifier registers the same decision and hands the message to the
router in the next cycle. A change before the commit cycle, or a configuration write in it,
cancels the message (the source is scanned again if still eligible); a message committed is
delivered to the target it was formed for. Hence:

* a level source that drops after the scan but before the commit cycle sends nothing (its
  pending bit is already cleared by the input); one that drops in the commit cycle or later sends
  the one message;
* re-delegation, a sourcecfg, target or domaincfg write, or a domain disable with a message
  between scan and issue cancels it; with a message already issued, that message is delivered
  and no further one is sent;
* a target that does not fit the address formula (a hart index with bits beyond LHXW + HHXW, or
  a guest index not below 2^sLHXS), or whose address falls in the block's aperture but names a
  file the domain may not reach (a hart outside the domain's hart set, a supervisor or guest file
  from a machine-level domain, a machine file from a supervisor-level domain, a hole, or another
  file than the one the target's hart index and guest index name in the block's own layout) or
  carries an identity 0 or above NumIds, is not sent: the source is held pending and masked from the
  scan until its sourcecfg or target, or its domain's domaincfg or msiaddrcfg, is written, and
  the refusal pulses ``route_err``. An aperture address is never delivered to another file and
  never sent out of the AXI MSI master. A bad configuration masks; it never misroutes.

In flight: internal and external messages use separate resources, so that no external target
can hold up internal delivery.

* Tags: every message takes one of MsiInFlight notifier tags at launch (its target read). An
  internal message keeps it until the file bank's done; an external message, and any message
  dropped at the issue stage, releases it in its issue cycle. So the tags bound the messages
  in the notifier's pipeline and the internal messages not yet committed, and they return within
  a bound set by the file bank alone.
* External entries: an external message is issued only with one of AxiMstOutstanding external
  entries free; it keeps the entry (its tag and write slot) until the AXI master reports its B
  or retires the write. An external source message that finds no free entry is not issued: its
  source stays pending and is deferred (masked from the scan); each entry that ends releases one
  deferred source, round robin, so it neither blocks the issue stage nor re-reads its target in
  a loop. A genmsi that finds no free entry returns to its own domain's holding register and
  waits for one there; an internal genmsi never waits for external room, and no domain's genmsi
  waits behind another's.
* Errors: an external write answered SLVERR or DECERR, or retired because its B has not come
  ``msi_timeout`` cycles after the master took it, ends its entry and pulses ``msi_err`` (record
  for the control and status page, ``timeout`` set for a retirement) and, by the rule of section
  "Notifier to APLIC: re-pend" (not when the source or its domain was configured after the
  issue), ``msi_repend``; a re-pended source is masked from the scan until a src_cfg_wr of the
  source or a dom_cfg_wr of any domain, so a failing target causes no retry storm. A failed
  genmsi is recorded and not retried. A retired write's AXI ID stays out of use until its late
  B, which completes nothing. What software sees and how it recovers is in the register
  specification (section "Interpretations").

A held (masked) source is also released when it stops being eligible in every domain, and is
checked again when it is eligible again. A genmsi message is never cancelled by a configuration
write; its address is formed from the msiaddrcfg fields as registered in the notifier one cycle
before it passes the address stage. genmsi's busy bit clears when its message and every message
of its domain issued before it have committed (internal: the file bank's done; external: the
B or the retirement).

Internal messages never leave the block: the router passes them over the direct channel into the
file bank's port 1, which has its own queues and credits and does not depend on the AXI ports, so
an APLIC-to-own-IMSIC loop cannot deadlock. External messages go to the AXI master.

Latency budgets
===============

Cycles are counted at tensor-array with the subsystem idle. F is a fabric cycle, H a hart cycle.

MSI handshake to meip/seip at the hart port (target 6 F + 3 H)
--------------------------------------------------------------

==========  ===============================================================================
cycle       what happens
==========  ===============================================================================
F0          AW and W handshake of a single-beat write at the block's port (the AXI register
            slice takes both)
F1          the slice offers AW and W to the ingress, which takes them and decodes the beat
F2          ingress decode register: hart, file, identity, bank; set request valid at port 0;
            bank scheduler takes it from an empty queue (bypass) and issues the S1 read
F3          S2: data, forward, set the bit, eie bit of the identity
F4          S3: write back, row event
F5          top-identity cache updated
F6          line register (threshold compare, eidelivery)
H1-H3       two-flop synchronizer in the hart clock; the port changes within 3 H
==========  ===============================================================================

The register slice at the port costs one fabric cycle (F1); the B response of the write also
leaves the block one cycle after the ingress answers it, through the slice's B register.

Wired edge to IMSIC pending through the direct channel (target 14 F)
--------------------------------------------------------------------

==========  ===============================================================================
cycle       what happens
==========  ===============================================================================
F1-F2       two-flop synchronizer
F3          rectified rising edge; pending bit set; eligibility register of the domain
F4          notifier: per-word OR and per-word lowest set bit over the registered scan mask,
            registered
F5          notifier: round-robin word choice, source number registered
F6          domain arbitration under the launch room registered in F5; target RAM read
F7          target data; MSI address formed from the registered msiaddrcfg copy, registered
F8          address decoded against the aperture, route check, registered
F9          issue stage: offer and re-check, commit (pending clear in the APLIC), decision
            registered
F10         message to the router from the notifier's output queue
F11         router: direct channel FIFO write (credited)
F12         bank S1 read (bypass of an empty queue)
F13         bank S2
F14         bank S3: eip written (IMSIC pending)
==========  ===============================================================================

The notifier's long paths are cut without a stage: the scan mask is a register (no tag
comparator before F4), the launch room is registered from the next state of the tags and the
launch queue (the tag state no longer reaches the target read address in F6), and the masks and
shift amounts of the address formula are registered from msiaddrcfg (F7 is one AND level and two
barrel shifters after the RAM read). The commit of F9 has no round trip: the APLIC clears each
pending bit from the notifier's registered offer and its own flops, and the notifier's re-check
tree over ``msi_pend`` ends in the notifier's registers; the cost is F10, the cycle between the
commit and the message reaching the router.

Claim response (target 8 H) and next top identity (target 12 F)
---------------------------------------------------------------

==========  ===============================================================================
cycle       what happens
==========  ===============================================================================
H0          request at the hart port, captured by the crossing, request toggle flips
2 to 3 F    toggle synchronized into the fabric; the engine accepts the request (A)
A+1         engine: registered decode
A+2         engine: execute, top_id read, claim request registered
A+3         claim port: round robin, the bank captures the claim (X = A+3); the answer is
            loaded into the crossing's response register, response toggle flips
A+4         claim notice; top_busy from A+5; the claim at bank S1; A+6 its row event and claim
            done
2 to 3 H    response toggle synchronized into the hart clock; response valid at the port
==========  ===============================================================================

With 2.0 ns and 2.22 ns periods the response reaches the port 7 to 8 hart cycles after H0, one
fabric cycle later than an answer from the execute cycle. After the answer in X: the notice and
the claim's read in X+1, the claim's row event in X+3, and the next top with ``top_busy`` low in
X+5 when the row is still nonempty or nothing is left; when the engine must read one row through
the rescan port (offered in X+5 and read by that row's bank in the same cycle) the next top is
there in X+9, 8 cycles after the notice. Each eviction slot that the claim or the rescan read
meets in its bank adds one cycle; each meets at most one (an eviction cycle issues nothing, so
the next cycle is free).

Wired edge to the hart line in direct mode (no requirement figure)
------------------------------------------------------------------

Design values of the IDC unit page, with the APLIC registering ``idc_pend`` in the cycle it
registers ``msi_pend`` (F3); the test idc_perf measures the path at the hart port (``make
test``). The hart's file has eidelivery 0x40000000.

==========  ===============================================================================
cycle       what happens
==========  ===============================================================================
F1-F3       as above: synchronizer, rectified edge, pending bit, eligibility register
F4          IDC: rise detected against the previous ``idc_pend``; the word is dirty
F5          issue: the dirty word is read (round robin over dirty words), leaves per IDC
F6          min-tree stage 1: eight groups of eight
F7          min-tree stage 2: the word's minimum per IDC
F8          merge into the IDC's cached top
F9          topi and the line from the cache; ``idc_meip``/``idc_seip`` register
F10         top-identity engine: line register of the M or S file (eidelivery 0x40000000)
H1-H3       two-flop synchronizer in the hart clock; the port changes within 3 H
==========  ===============================================================================

claimi to the next topi (no requirement figure)
-----------------------------------------------

A claimi read accepted in cycle A is answered in A+1 together with the claim pulse; the claimed
source leaves ``idc_pend`` in A+2, when the IDC's rescan walks the NumWords source words (one per
cycle) through the three-stage min-tree. The next topi is valid, and a topi or claimi read of
that IDC is accepted again, in A+1+NumWords+4: A+14 at tensor-array (9 words), A+6 at bring-up
(1 word). When no source is left for the IDC its line falls without waiting for the rescan:
``idc_meip``/``idc_seip`` are low in A+5. These are design values of the IDC unit page; the test
idc_perf measures the claimi to topi spacing at the APLIC port (``make test``).

Deep idle to QACTIVE on a wired edge (target 3 always-on cycles)
----------------------------------------------------------------

Measured from the first always-on edge that samples the changed input, with the block in
Q_STOPPED (the gateway's always-on slice recording) and the fabric clock stopped:

==========  ===============================================================================
cycle       what happens
==========  ===============================================================================
A1          first flop of the gateway's always-on synchronizer
A2          second flop; the transition against the previous sample, the OR over the active
            sources (the gateway's activity term), OR the power controller's other QACTIVE
            terms
A3          QACTIVE flop: ``qactive_o`` high (the gateway's activity flop rises at the same
            edge)
==========  ===============================================================================

Interrupt line to wake request on a sleeping cluster (1 F + 4 A)
----------------------------------------------------------------

==========  ===============================================================================
cycle       what happens
==========  ===============================================================================
F0          the line (meip, seip or sgeip of a hart of the cluster) rises in its register
F1          the cluster's wake-condition flop (ASLEEP and a line high)
A1          the first always-on edge after F1 (within one always-on period): synchronizer
A2          second synchronizer flop
A3          ``wake_req_o[c]`` flop (A4 when the first synchronizer flop resolves late)
==========  ===============================================================================

From an MSI handshake to a file of a hart of that cluster (subsystem idle, tensor-array) this is
6 F + 4 A: the line register at F5 (section "MSI handshake to meip/seip"), the wake condition at
F6.

Interpretations
===============

The AIA specification leaves these to the implementation, or they are details this project
decided; each is binding on the RTL, the reference model and the tests.

#. topei is the lowest pending-and-enabled identity that passes eithreshold, regardless of
   eidelivery; eidelivery gates only the interrupt line. eidelivery implements values 0 and 1 in
   every file, and 0x40000000 (delivery from the APLIC's direct-mode domains through the IDC
   unit) in the M and S files of harts 0..NumIdcHarts-1; a write of exactly 0x40000000 there
   selects it, every other written value is stored as its low bit (so 0x40000000 reads back 0 in
   guest files and in files of harts without an IDC).
#. eithreshold holds id_w bits (0..511 at tensor-array, 0..63 at bring-up); higher written bits are
   dropped.
#. hgeie is held in the block, in the CSR engine, so that the block can decide on wake-ups while
   the hart is off; the core forwards hgeie and hgeip accesses through the CSR port. The block
   drives hgeip as ``geip_o`` and ``sgeip_o = |(hgeip & hgeie)``.
#. A CSR access that the block does not implement answers with ``error``; the core turns it into
   the exception the privileged specification names.
#. A write beat to an IMSIC page applies seteipnum_le when byte strobes 0..3 are all set and
   seteipnum_be when strobes 4..7 are all set (both when all eight are); other strobe patterns
   change nothing and answer OKAY. Identity 0 or above NumIds changes nothing and answers OKAY.
#. Rows of a file are padded to a power of two in the row key; the padding rows are never
   accessed.
#. An edge-sensitive input must hold each level four always-on periods while the block moves
   into, stays in or leaves deep idle (section "Wired inputs and the gating transition").
#. The APLIC interpretations (delegation changes, source-mode changes, level sources in MSI
   mode, the msiaddrcfg views of child domains, genmsi) are listed in the register specification.
