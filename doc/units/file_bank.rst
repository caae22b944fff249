===================
Interrupt file bank
===================

The interrupt file bank holds the eip and eie arrays of every interrupt file in the block:
machine, supervisor and guest files of every hart. It applies the four kinds of operation the
rest of the block sends it, each as a read-modify-write of one 64-bit SRAM row:

* set requests from two ports: port 0 from the MSI ingress (aperture writes), port 1 from the
  delivery router (the direct channel);
* claims from the hart CSR channel: the atomic read-and-clear of one eip bit, one per cycle;
* CSR row operations from the hart CSR channel, one port per bank;
* rescan reads from the top-identity engine.

For each operation it reports the row's pending-and-enabled state to the top-identity engine. The
interfaces are specified in the architecture specification, section "Interfaces" (set ports, CSR row
port, claim port, row events, rescan port, clock requests). The banking and the throughput argument
are in its section "File bank and the throughput argument". This page describes what the RTL in
``rtl/file_bank/`` does.

.. contents::
   :local:

Overview
========

==========================  ======================================================================
module                      function
==========================  ======================================================================
``esk_file_bank``           top: post-reset clear sweep, request routing to banks, the direct
                            FIFO, the rescan skid register, the banks, the per-port done masks,
                            the claim done mask, the CSR response arbiter, idle, the clock
                            request
``esk_file_bank_direct``    direct-channel FIFO (DirectDepth entries) in front of the banks'
                            port-1 queues; one credit pulse per entry leaving it
``esk_file_bank_bank``      one bank: port-0 and port-1 set queues, the claim, CSR and rescan
                            holding registers, the CSR response buffer, the scheduler and the
                            pipeline
``esk_file_bank_sched``     issue choice of one bank: held claim, the two starvation guards,
                            rescan, set round-robin, CSR
``esk_file_bank_rmw``       S1 read, S2 forward and modify, S3 outputs, the write-back register
                            that combines updates of one row and writes it back
``esk_file_bank_ram``       the bank's eip and eie arrays on ``bank_rams`` single-port RAMs
                            (section "RAM layout")
==========================  ======================================================================

File list: ``rtl/file_bank/file_bank.f``. It needs ``rtl/pkg`` and the common cells
``esk_fifo``, ``esk_rr_arb``, ``esk_first_set`` and ``esk_ram_sp``.

Parameters
==========

==================  ======================  ====================================================
parameter           default                 meaning
==================  ======================  ====================================================
``Cfg``             ``EskCfgTensorArray``   configuration; checked with ``esk_pkg::cfg_error``
``set_req_t``       ``logic``               ``esk_set_req_t`` of ``ESK_TYPEDEF_ALL(Cfg)``
``bank_csr_req_t``  ``logic``               ``esk_bank_csr_req_t``
``bank_csr_rsp_t``  ``logic``               ``esk_bank_csr_rsp_t``
``claim_req_t``     ``logic``               ``esk_claim_req_t``
``row_evt_t``       ``logic``               ``esk_row_evt_t``
``rescan_req_t``    ``logic``               ``esk_rescan_req_t``
==================  ======================  ====================================================

Elaboration checks: the configuration is legal; the identity and tag widths of ``set_req_t``
and the row widths of ``bank_csr_req_t`` and ``rescan_req_t`` match the configuration;
``bank_csr_req_t`` data is 32 or 64 bits (HartXlen) of a 64-bit row; ``row_evt_t.first`` is 6
bits. A CSR operation's row operand is its data repeated over the row, its mask
``{{32{half_en[1]}}, {32{half_en[0]}}}``.

Configuration fields used: ``NumBanks``, ``BankQueueDepth``, ``DirectDepth``, ``NumHarts``,
``NumGuests``, ``NumIds``, and through ``set_tags`` ``WriteBufDepth`` and ``MsiInFlight``. The
CSR starvation limit (32 cycles) and the set starvation limit (8 cycles) are constants of
``esk_file_bank_bank``.

=====================================  ==============  ==============
value                                  tensor-array    bring-up
=====================================  ==============  ==============
banks                                  8               2
bank addresses (``bank_depth``)        256             4
addresses in use (``bank_rows``)       192             4
row key bits ``{hart, file, row}``     5 + 3 + 3       1 + 2 + 0
set queue entries per bank and port    2               2
direct FIFO entries (credits)          4               2
set tags per port (``set_tags``)       16              2
RAMs per bank (``bank_rams``)          3               2
RAM rows (``bank_ram_rows``)           128             4
RAMs in all                            24 x 128 x 64   4 x 4 x 64
=====================================  ==============  ==============

Ports
=====

======================  =====  ==============================================================
port                    dir    meaning
======================  =====  ==============================================================
``clk_i``, ``rst_ni``   in     fabric clock; fabric reset, active low, asynchronous assertion
``set0_req_i[b]``       in     port 0 set request ``{hart, file, id, tag}`` of a row of bank b,
                               identity 1..NumIds (the MSI ingress's per-bank queue heads)
``set0_valid_i[b]``     in     bank b's port 0 valid; held with a stable payload until ready
``set0_ready_o[b]``     out    bank b's port-0 queue is not full and the sweep is over
                               (registers)
``set0_done_o``         out    ``[set_tags-1:0]``: bit t high for one cycle in the S3 cycle of
                               the port-0 request tagged t
``set1_req_i``          in     port 1 set request, same format
``set1_valid_i``        in     port 1 push; credited, no ready
``set1_credit_o``       out    one pulse per entry leaving the direct FIFO
``set1_done_o``         out    ``[set_tags-1:0]``: as ``set0_done_o`` for port 1
``claim_req_i``         in     claim ``{hart, file, id}``: read and clear eip bit ``id``
``claim_valid_i``       in     claim valid, one per cycle, only while ``claim_ready_o`` of the
                               claim's bank is high; captured in that cycle
``claim_ready_o[b]``    out    bank b's claim holding register is free and no starvation guard
                               is owed (and the sweep is over); registers only
``claim_done_o[h]``     out    hart h's claim is in its row (S3 of the claim: the row in the
                               write-back register, which every later read of the row takes)
``csr_req_i[b]``        in     CSR row operation ``{hart, file, row, eie, func, data, half_en}``
                               of a row of bank b
``csr_valid_i[b]``      in     CSR valid; held with a stable payload until ready
``csr_ready_o[b]``      out    bank b's CSR holding register is free (and the sweep is over)
``csr_rsp_o``           out    ``{hart, rdata}``: the addressed array's row before the operation
``csr_rsp_valid_o``     out    response valid, one per CSR operation; no backpressure
``rescan_req_i``        in     rescan read ``{hart, file, row}``
``rescan_valid_i``      in     rescan valid; held with a stable payload until ready
``rescan_ready_o``      out    the rescan skid register is empty and the sweep is over (a
                               register); a read offered then goes to its bank in that cycle and
                               issues there when granted (bypass)
``rescan_free_o[b]``    out    bank b's rescan holding register is free (and the sweep is
                               over); registers: the top-identity engine offers a read only
                               to a bank whose bit was high when it loaded the read
``row_evt_o[b]``        out    row event of bank b ``{hart, file, row, rescan, csr, nonempty,
                               first}``
``row_evt_valid_o[b]``  out    row event valid, one per operation in S3; no backpressure
``cluster_idle_i[c]``   in     the CSR channel's ``cluster_idle_o``: no access of cluster c
                               in flight (a register there); a claim comes only while the bit
                               of the claiming hart's cluster is low (section "Clock request");
                               read by the assertion ``a_claim_cluster_busy`` only
``init_done_o``         out    the post-reset sweep is over; stays high until reset
``idle_o``              out    sweep over, direct FIFO empty, every bank idle (registers only)
``clk_req_o``           out    the unit needs its clock in this cycle for work it holds or took
                               in the previous cycle: a register (section "Clock request"; the
                               top level adds the input valids of the cycle); while low and no
                               input is valid, every valid-only output is low and every ready
                               and status output is stable
======================  =====  ==============================================================

``clk_i`` is the unit's clock as the power controller gates it (architecture specification,
"Clock requests"): the light-idle gate of the file bank, whose enable is the file bank's clock
request (``clk_req_o`` and the input valids, section "Clock request") while light idle is
enabled.

Every ready comes from registers: the set port-0, claim and CSR readies per bank, the rescan
ready from the skid register. No ready depends on a valid or a request, and no output depends
combinationally on an input: ``make pnr`` lays the unit out alone with half the clock period
as input and output delay on every port, which leaves no time for such a path.

Banking
=======

The row key of identity i of file f of hart h is ``{h, f, i >> 6}``. The file field is
``file_w`` bits (M is file 0, S is file 1, guest g is file 1 + g). The row field is padded to a
power of two. A file of one row, as in bring-up, has no row field. The bank is the XOR of all
``log2(NumBanks)``-bit fields of the key, from the lowest to the top one (narrower when the
width does not divide the key) (``esk_pkg::row_bank``). The address within the bank is the key
made of every key bit except the lowest ``log2(NumBanks)`` (``esk_pkg::row_addr``): when the row
field has at least ``log2(NumBanks)`` bits, as at tensor-array, it is ``{file, hart, row without
its lowest log2(NumBanks) bits}``, the file field on top, so that the rows of the existing files
fill addresses 0 to ``bank_rows - 1`` without a gap although only six of the eight file codes
exist; otherwise, as at bring-up, it is the key without its lowest ``log2(NumBanks)`` bits. For
a fixed address the low key bits take every value once and the other fields are fixed, so the
mapping is a bijection.

At tensor-array the key is 11 bits, ``{hart[4:0], file[2:0], row[2:0]}``, and the bank is
``row XOR file XOR hart[2:0] XOR {0, hart[4:3]}``:

* the eight rows of one file fall in eight banks, and so does the same row of the eight files
  of one hart (only six exist);
* the same row of the same file kind on harts h and h' is in one bank only when
  ``hart[2:0] XOR {0, hart[4:3]}`` is equal for both: each bank holds that row of four of the
  32 harts, and harts 0 to 7 put it in eight different banks;
* row 0 of a file lies in every bank over the harts and files, so no bank is left without the
  rows that the lowest identities use.

At bring-up the key is 3 bits, ``{hart, file[1:0]}``, and the bank is the XOR of all three. The
bank is one XOR tree of four inputs per bank bit at tensor-array (three at bring-up) from the
request's registers, in front of the bank routing of the requests.

At tensor-array the address is ``{file[2:0], hart[4:0]}``: the three row bits all go into the
bank, and files 0 to 5 take addresses 0 to 191. Addresses 192 to 255 (file codes 6 and 7) name
no row.

RAM layout
==========

``esk_file_bank_ram`` holds a bank's eip and eie arrays on ``bank_rams`` single-port RAMs
(``esk_ram_sp``, no write mask) of ``bank_ram_rows`` 64-bit rows each (``esk_pkg``,
``bank_group_rows``, ``bank_rams`` and ``bank_ram_rows``). The ``bank_rows`` addresses in use
are cut into groups of ``bank_group_rows`` addresses (a power of two, so the group is the
address's top bits and the offset its low bits). RAM i holds the eip rows of group i in its
lower half and the eie rows of group i + 1 (group 0 for the last RAM) in its upper half:

=========  ======================  ======================  ======================
tensor     RAM 0                   RAM 1                   RAM 2
=========  ======================  ======================  ======================
rows 0-63  eip, addresses 0-63     eip, addresses 64-127   eip, addresses 128-191
rows 64+   eie, addresses 64-127   eie, addresses 128-191  eie, addresses 0-63
=========  ======================  ======================  ======================

The eip and eie rows of one address are therefore always in two different RAMs: an operation
reads both in its S1 cycle (two of the RAMs, the third idle), and a write-back writes the dirty
arrays of the write-back register's address, one RAM each, in one cycle, as with one RAM per
array. The group decode is a compare of the address's two top bits with constants, ahead of the
RAM address; the read data of each array pass one AND-OR of the RAM outputs with the read's
RAM selects (registered in S1), in front of the forwarding multiplexer in S2.

The group size is the one that leaves the fewest RAM rows unused (the larger on a tie), among
the sizes that make RAMs of at least 128 rows where the bank has that many addresses
(``BankRamMinRows``): the RAM wrapper keeps an array of up to 4,096 bits in flops and tiles a
larger one onto the ASAP7 platform's macros of 128 or 256 rows (``rtl/common/esk_ram_sp.sv``).

Macros at tensor-array, from the platform's LEF sizes (not a synthesis or layout figure): with
one 256 x 64 RAM per array and bank, the bank held 16 ``fakeram_256x64`` macros of
16.720 x 42.000 um (702.24 um2 each), 11,235.8 um2, of which a quarter of every macro (the
addresses of file codes 6 and 7) was never addressed. The layout above takes 24
``fakeram7_128x64`` macros of 16.720 x 21.600 um (361.15 um2 each), 8,667.6 um2, with every
macro row addressable: 2,568.2 um2 (23%) less, 0.088 instead of 0.115 um2 per identity (98,112
identities) for the RAMs. The two macros have the same timing in the platform's libraries
(218 ps from clock to read data). At bring-up every RAM is 4 x 64 and stays in flops, as before.

Reset sweep
===========

After reset ``init_active`` is set and a shared RAM row counter runs from 0 to
``bank_ram_rows - 1``. In each of those cycles every bank writes zero to that row of every one
of its RAMs. ``init_done_o`` rises when the last row is written, so the sweep takes
``bank_ram_rows`` cycles (128 at tensor-array, 4 at bring-up) and clears every eip and eie row.
During the sweep ``set0_ready_o``, ``csr_ready_o`` and ``rescan_ready_o`` are low. The direct
FIFO still takes port-1 pushes, because the sender holds its credits from reset. Its head is not
moved into a bank before ``init_done_o``, so no credit returns during the sweep
(``a_closed_in_sweep``).

Pipeline
========

::

   port 0[b] ------------------------------------> bank b's port-0 queue (2, fall-through) --+
   port 1 --> direct FIFO (DirectDepth, registered) --> per-bank port-1 queue (2, fall-thr.) -+
                  |  credit pulse per entry popped                                           |
   claim  ---------------------------------------> per-bank claim holding register ----------+
   CSR[b] ---------------------------------------> bank b's CSR holding register ------------+
   rescan --> skid register (bypass) ------------> per-bank rescan holding register (bypass) +
                                                                                             |
                                                     scheduler (slot free? priority, RR) <---+
                                                                   |
   ---------- S1 (cycle t) ----------------------------------------v-----------------------
    grant -> operation's {hart, file, row} -> bank address -> group decode -> read of the
    eip and eie rows (two RAMs of the bank); the RAM selects registered into S2
    forward flag: S1 address == address of the write-back register in the next cycle (the
    writing operation now in S2, else the register's row), registered into S2; evict flag:
    S1 writes, that register will be dirty and holds another row (registered into S2)
   ---------- S2 (t + 1) ------------------------------------------------------------------
    RAM data = AND-OR of the RAM outputs with the registered selects, per array
    old rows = forward flag ? write-back register : RAM data
    evict flag: the RAM port writes the register's dirty row in this cycle (no issue)
    operand: set one bit | claim: clear one bit | CSR Write, Set, Clear under mask |
             Read or rescan: no change
    new rows = (old & ~clear) | set, for the addressed array; bit 0 of row 0 kept clear
    pending-and-enabled = eip_new & eie_new -> esk_first_set (64) -> nonempty, first
   ---------- S3 (t + 2) ------------------------------------------------------------------
    a writing operation's new rows are in the write-back register from this cycle (RAM write
    later: on eviction by another row, or in a cycle without an issue)
    row event {hart, file, row, rescan, csr, nonempty, first}
    set: done bit of (port, tag); claim: claim done of its hart;
    CSR: response {hart, row before} (or into the buffer)

Stage by stage:

* Input (before S1). A port-0 request comes on its bank's port (the MSI ingress has routed it
  through its per-bank set queues) and is pushed into that bank's port-0 queue. The queue is
  fall-through, so a request reaching an empty queue is its head in the same cycle and can
  issue then. A port-1 request goes into the direct FIFO. The FIFO has registered outputs, so
  its head appears one cycle later and moves into its bank's port-1 queue (also fall-through)
  when that queue has room. One credit pulse goes out in that cycle. A CSR request is captured in
  its bank's holding register and can issue from the next cycle. A rescan read is taken by the
  port while its skid register is empty (``rescan_ready_o``, a register) and goes to its bank in
  the same cycle. When the bank's holding register is empty the read can issue in that cycle; it
  is captured only when it is not granted then (the holding register is bypassed, like an empty
  set queue). When the bank's holding register is busy, the read waits in the skid register,
  which offers it to the bank in every later cycle until taken and keeps ``rescan_ready_o`` low
  meanwhile. The top-identity engine offers a read only to a bank whose ``rescan_free_o`` bit
  was high when it loaded the read, so with that sender the skid register stays empty (the top
  level asserts that every offered read is ready) and a read loses no cycle; the skid register
  exists so that the ready is a register, not a multiplexer of the banks' readies selected by
  the request. A claim is
  captured in its bank's claim holding register and can issue from the next cycle; from its
  capture until it issues, no set issues in the bank.
* S1 (``esk_file_bank_sched``, ``esk_file_bank_rmw``). When the bank's port is free, the
  scheduler grants at most one operation (see "Scheduling"). Its hart, file and row give the
  bank address, which drives both RAMs as a read. A granted set is popped from its queue in the
  same cycle. A granted rescan frees its holding register (or, bypassed, is never captured). A
  granted CSR operation stays in its holding register until S2, where its function, data and
  mask are read. S1 also compares its
  address with the address of the operation now in S2 and registers the result as S2's
  forwarding flag.
* S2. The stage takes the RAM data, or the write-back register's rows when the forwarding flag
  is set. It turns the
  operation into a clear mask and a set mask (a set: one bit; CSR Write: clear the mask, set the
  data under the mask; CSR Set; CSR Clear; Read and rescan: none) and applies them to the
  addressed array. Bit 0 of row 0 is never set, since identity 0 does not exist. The stage then
  finds the lowest set bit of ``eip & eie`` with a 64-bit ``esk_first_set``. This is the
  critical path of the bank: RAM output, forwarding multiplexer, AND-OR, a six-level first-set
  tree, register. An operation that writes (every set and claim, every CSR function but Read)
  loads its new rows into the write-back register at the end of S2; when the register holds a
  dirty row of another address, that row is written to the RAM in this cycle (the eviction,
  known from the evict flag, so nothing issues in this cycle).
* S3. The row event leaves in this cycle with the state after the operation. A set raises its
  done bit, a claim its claim done: the update is then in the write-back register, where the
  next operation on the row takes it (and the RAM has it once the register is written back). A
  CSR operation offers its response to the top's arbiter. If another bank's response is taken
  instead, the response waits in the bank's one-entry buffer.
* Write-back register (``wb``: valid, a dirty bit per array, address, eip and eie rows). A
  writing operation of the same row replaces the rows without a RAM write: successive updates
  of one row are combined, and only the last is written. The register's dirty arrays are
  written to the RAM in every cycle in which nothing issues (an eviction or an idle port), so
  the row reaches the RAM in the first cycle the port is not needed for a read. Operations
  that do not write (rescan reads, CSR Reads) neither load nor evict it.

Latency, idle bank:

================================================  =========================================
event                                             cycle
================================================  =========================================
port-0 set valid in t (empty queue)               S1 in t, row event and done in t + 2
port-1 set valid in t (empty FIFO and queue)      S1 in t + 1, row event and done in t + 3,
                                                  credit pulse in t + 1
claim captured in t                               S1 in t + 1, row event and claim done in
                                                  t + 3; an eviction slot adds at most one
                                                  cycle
rescan read offered in t (empty holding reg.)     S1 in t, row event in t + 2
CSR request accepted in t                         S1 in t + 1, row event in t + 3
CSR response                                      t + 3, later only while other banks'
                                                  responses are taken first
================================================  =========================================

Bank slots
==========

A bank has one RAM port per array. The two arrays share one address and are accessed together:
in a cycle the port reads both rows for the operation issued in S1, or writes the write-back
register's dirty arrays, or (in the sweep) writes zero. ``slot_free`` is low during the sweep
and in an eviction cycle, which the evict flag names one cycle ahead from registers. Every
issue reads the RAM (a forwarded operation ignores the data), and a write-back happens only in
a cycle without an issue, so the port never does both.

What one bank sustains, with ``esk_file_bank_rmw`` as built (one operation issued per cycle at
most):

==============================================  ===============================================
pattern (all in one bank)                        sustained rate
==============================================  ===============================================
writing operations to one row (sets, claims,     one per cycle: each forwards the previous row
CSR writes, in any mix)                          from the write-back register; no RAM write
                                                 until the row changes or an idle cycle
writing operations to distinct rows, each row    one per two cycles: one read and one write of
once (the random-file case)                      every row on the one port
runs of k writing operations to one row, then    k + 1 cycles per run: the first operation of
another row                                      a run evicts the previous row in its S2 cycle,
                                                 in which nothing issues
operations that do not write (rescan reads,      one per cycle, any rows; no eviction
CSR Reads)
==============================================  ===============================================

One per two cycles is the bound for distinct rows with a single-port RAM that has no write
mask: each row update needs its read and its write. An eviction cycle is never followed by
another (nothing issued in it), so a held claim waits for at most one. A set whose bit is
already set still loads the register and makes it dirty.

Scheduling
==========

In each cycle with a free slot, ``esk_file_bank_sched`` grants one operation, in this order:

1. a held claim (captured in the previous cycle or earlier);
2. a CSR operation that has waited ``CsrWaitLimit`` (32) cycles, the CSR starvation guard. Its
   wait counter counts every cycle the operation is pending without a grant and saturates at the
   limit. The guard acts only while the bank's response buffer is empty;
3. set traffic that has waited ``SetWaitLimit`` (8) cycles without a set issuing, the set
   starvation guard;
4. a rescan read;
5. set traffic: the port-0 and port-1 queue heads, alternated by a two-requester ``esk_rr_arb``
   when both wait. The pointer moves only when a set issues;
6. a CSR operation, when nothing above waits, and only while the response buffer is empty.

No set issues while a claim is held (``a_no_set_while_claim_held``). While either
guard is owed (``guard_owed``, from the counters only), ``claim_ready_o`` of the bank is low, so
no new claim is captured until the guarded operation has issued: a guarded operation waits at
most for the one claim already held (at most three cycles) and two eviction slots. A held claim
issues within three cycles of its capture (``a_claim_issue_bounded``): the capture cycle and at
most one eviction slot, since it goes first.

The scheduler is work-conserving: a free slot with anything eligible always issues
(``a_work_conserving``). Set traffic therefore never waits for a CSR operation younger than the
limit, and a CSR operation takes a slot from set traffic only through the guard. At most one CSR
operation per bank is in the pipeline at a time, because the holding register is freed only when
its operation leaves S2. Since a CSR operation issues only with the response buffer empty, a
response never finds the buffer full, and one bank's responses leave in order.

Fairness of the two set ports: the round-robin arbiter grants a waiting head before one
acknowledge to the other port has passed (``a_no_starvation`` of ``esk_rr_arb``). So neither the
aperture nor the direct channel can starve the other in a bank, and CSR traffic cannot stall
port 0 beyond one slot in 33.

Hazards and forwarding
======================

* Read after write in one bank: the latest value of a row is in S2 (a writing operation), else
  in the write-back register, else in the RAM. A row leaves the register only by a RAM write of
  it: the eviction in the S2 cycle of a writing operation of another row, in which nothing
  issues, or a write-back in a cycle without an issue. So an operation issued in cycle t finds
  its row in the register in t + 1 when it is the register's row then (the writing operation
  now in S2, else the present row: the forwarding flag, compared in S1 and registered), and
  otherwise in the RAM as read in t (``a_forward_select``, ``a_no_dirty_row_lost``,
  ``a_no_read_and_write``). Back-to-back and combined operations on one row, in any mix of
  sets, claims, CSR operations and rescan reads, are therefore each applied once, in issue
  order, and each row event reports the row after its own operation.
* Order: the requests of one port to one bank are applied in arrival order, through one FIFO
  queue. The direct FIFO is also in order. There is no order between the two ports, or between
  banks.
* Claim against set (atomic claim): a claim is one bank operation that clears one eip bit. Its
  place among the sets of its row is fixed at its capture: a set issued in or before the capture
  cycle is applied before it, every later set after it (no set issues while the claim is held).
  The two are serialized through forwarding or the RAM, so the identity is left pending at most
  once and no update is lost. The CSR channel releases the claim's answer in the capture cycle.
  ``a_claim_bit_pending`` checks in S2 that the claimed bit is pending and enabled: the channel
  claims only the file's top identity, and only the claiming hart clears eip or eie bits.
* Rollback of a claim whose answer was lost in a cluster reset: a CSR Set of the bit, one bank
  operation on the bank's CSR port.
* Completion: a set's done bit rises in its S3 cycle, when its update is in the write-back
  register, which every later read of the row takes until the RAM has it (B after commit: the
  ingress answers B only after this, and the next read of the row sees the set). The masks
  ``set0_done_o`` and ``set1_done_o`` are the OR over the banks of each S3 stage's port and tag
  decode. They are combinational from the S3 registers. Tags are unique per port among
  requests in flight, so each bit has at most one source (``a_done_one_source``).
* Direct-channel overflow: the FIFO has DirectDepth entries and the sender holds DirectDepth
  credits, so a push always finds room (``a_no_overflow``, ``a_credits_conserved``).

CSR responses
=============

The response of a CSR operation is ``{hart, rdata}``, where ``rdata`` is the addressed array's
row before the operation. The banks' responses meet in an ``esk_rr_arb`` over NumBanks, which
takes one per cycle. A bank offers the buffered response first, else its S3 response. Responses
of one bank leave in request order. Responses of different banks may leave in any order. The
CSR engine has at most one operation outstanding per hart and routes each response by its
``hart`` field.

Clock request
=============

The power controller's light-idle gate passes ``clk_i`` in a cycle only when the file bank's
clock request is high in that cycle (the gate's latch takes the enable at the rising edge). The
request is built from registered terms only, so that its path to the gate's latch is a few gate
levels. The unit drives only the first term, ``clk_req_o``; the others are its inputs, and the top
level ORs them with ``clk_req_o`` (``bank_clk_req`` in ``esk_aia_top``), so that no path runs
from an input of the unit to an output:

=====================================  ========================================================
term                                   why it is there, and where it comes from
=====================================  ========================================================
``busy_q`` (``clk_req_o``)             the unit's full need of the previous cycle, registered:
                                       ``busy_d`` = any input valid (the five ports, the claim
                                       included) or ``idle_o`` low. Set by reset, so the sweep
                                       is clocked
``|set0_valid``                        the MSI ingress's per-bank set queues: per bank a count
                                       register, or the set stage's register and its bank
                                       decode (fall-through), ORed over the banks
``set1_valid``                         the delivery router's set register (a flop)
``csr_valid[b]``                       the CSR channel's bank port registers (flops)
``rescan_valid``                       the top-identity engine's rescan register (a flop)
``~&cluster_idle``                     the CSR channel's cluster idle registers; stands for
                                       the claim valid
=====================================  ========================================================

Why ``busy_q`` covers the unit's state: the unit leaves idle only through an input, so when
anything is queued, held or in flight in cycle t, it was there in t - 1 or an input brought it
in t - 1; in both cases ``busy_d`` was high in t - 1, the clock ran then (by the same argument one
cycle earlier) and ``busy_q`` is high in t. A gated cycle changes nothing, since the unit was idle
and nothing arrived. The clock runs one cycle longer than the work.

Why the claim has a term of its own: ``claim_valid_i`` comes from the claim port's round robin
over every hart's engine and the banks' claim readies, too deep for the gate's enable. The
unit relies on one rule of its environment, named **claim_while_cluster_busy**: a claim is
sent only while ``cluster_idle_i`` of the claiming hart's cluster is low. The CSR channel
meets it: an engine leaves idle in its decode cycle, two cycles before it can offer a claim
(decode, execute, claim request), and stays busy until the claim is captured; ``cluster_idle_o``
is the registered AND of the idle levels of its cluster's engines and crossings (hart CSR
channel unit page), so it is low from the execute cycle until the cycle after the capture. The
assertion ``a_claim_cluster_busy`` checks it.

Wake-up latency: none. A request that arrives while the gate is closed opens it in its own
cycle, so the bank takes it at the same edge as with the clock running: every latency of
section "Pipeline" and the architecture's budgets (MSI handshake to meip/seip, wired edge to
IMSIC pending, claim and next top identity) hold in light idle without an added cycle, and the
unit's throughput is that of the running clock. After the last operation leaves S3 (or the last
response leaves the buffer, or the write-back register is written back, in the first cycle
without an issue), the gate closes two cycles later: one cycle for ``idle_o`` to rise, one for
``busy_q`` to follow. A bank with a dirty write-back register is not idle, so no row is held
only in a register when the clock stops or the unit's domain is reset for deep idle.

Checks: ``a_clk_req_busy`` (``idle_o`` low implies ``clk_req_o``), ``a_claim_cluster_busy`` and
``a_clk_req_covers`` (no valid-only output while ``clk_req_o`` is low) run on ``clk_i``, so they
see only clocked cycles. The top level checks, on the ungated fabric clock, that no input valid
reaches the unit and the unit is never busy while its gate's enable is low
(``a_bank_gate_open`` in ``esk_aia_top``), which covers the input terms the top level adds.

Assertions
==========

* ``esk_file_bank``: valid-held rules of ports 0, CSR (per bank) and rescan; a claim only to a
  ready bank; each CSR port carries rows of its bank; identities 1..NumIds and tags in range on
  both set ports; CSR and rescan rows in range; one source per claim done bit; the clock request
  covers every valid-only output; ports closed during the sweep,
  ``init_done_o`` stays; one-hot bank routing of set port 1, claims and rescans (port 0 is per
  bank); one-hot response grant; per port and
  tag: no reuse before done, done only in flight, done within 256 cycles after the sweep, one
  source per done bit; the clock request's terms (section "Clock request"); a read in the rescan
  skid register held stable until its bank takes it; known outputs.
* ``esk_file_bank_direct``: send only with a credit, no overflow, credits within DirectDepth,
  credits plus entries equal DirectDepth, a credit pulse only with a pop, head stable, known
  outputs.
* ``esk_file_bank_bank``: holding-register protocol (capture only when free, pending implies
  busy, release after issue, grant only while pending or offered, an offered rescan read
  issued or captured, held stable), a claim not issued in its capture cycle and issued within
  three cycles, claim identities in range, CSR wait bounded by
  ``CsrWaitLimit + NumBanks + 6`` cycles, queue counts, response buffer never overwritten and
  stable while waiting, known outputs.
* ``esk_file_bank_sched``: one-hot grants, issue is their OR, grants only with a slot and a
  request, work conservation, a held claim first, no set while a claim is held, an urgent CSR
  operation next, rescan before young set traffic, set before a young CSR operation, an urgent
  set is queued, wait counters in range.
* ``esk_file_bank_rmw``: one RAM access per cycle, no read of the row being written, the
  forwarding flag equals "the write-back register holds the S2 address", an eviction writes the
  dirty row of another address in the S2 cycle of a writing operation and no dirty row is
  replaced unwritten, a dirty register is valid, a write-back writes a changed array, operations
  that do not write neither evict nor change the register, the register is clean in the sweep,
  a claim writes eip, the claimed bit pending and enabled before the claim, identity 0
  never set, known RAM control and payloads.
* ``esk_file_bank_ram``: no read with a write or in the sweep, no write in the sweep, every
  address accessed is one in use, a read reads two RAMs (one-hot eip and eie selects, never the
  same RAM), a write reaches one RAM per written array, known controls and addresses.

Places where the RTL and the architecture specification differ
===============================================================

The RTL was read against the architecture specification, sections "Interfaces", "File bank and
the throughput argument" and "Latency budgets". These are the places where they differ, or
where the text is ambiguous:

* Per-bank queues. The specification says that the ingress decodes each beat into a per-bank
  queue. The ingress has them (``esk_msi_ingress_bank_q``, BankQueueDepth entries per bank) and
  each bank of the file bank keeps its own port-0 queue behind its port, so a bank holds
  2 x BankQueueDepth aperture requests before it stalls the aperture.
* Direct channel. The direct FIFO is one FIFO in front of all banks. Its head waits for room in
  its own bank's port-1 queue, and a full port-1 queue in one bank holds the direct messages to
  every other bank behind it. The specification speaks of the direct channel's own queues and
  credits and does not state this head-of-line effect.
* Guard condition. The CSR guard also needs the bank's response buffer to be empty, and the 32
  cycles count every cycle the operation waits, including cycles in which the buffer makes it
  ineligible.
* Row events. The specification says that every read-modify-write and every rescan read "of an
  eip row" produces an event, and lists the event fields without ``csr``. The RTL produces an
  event for every operation, including CSR operations on eie rows and CSR Reads. The event
  carries the ``csr`` field, which the specification's next sentence does describe. An event
  always reports ``eip & eie`` of the row after the operation.
* RAMs. The specification gives each bank an eip RAM and an eie RAM; the RTL spreads both
  arrays of a bank over three RAMs at tensor-array (section "RAM layout"), read and written as
  one eip and one eie array.
* Rescan ready. The ready is a register (the skid register is empty), not the target bank's
  holding register state; with the top-identity engine's rule the two are the same in every
  cycle with a read offered.
* Forwarding compare. The specification has S2 compare its row with S3's. The RTL makes the
  compare one stage earlier (S1's address against the write-back register's address of the next
  cycle) and registers it.
* Write-back. The specification has S3 write every update back in the slot its read reserved,
  so one bank sustains one update every two cycles. The RTL combines successive updates of one
  row in the write-back register and writes it back on a row change or an idle cycle (section
  "Bank slots"); the completion rule is kept with the register as the committed copy.

No difference was found in the set round-robin, the latency figures
(port-0 set S1 in the cycle it arrives, port-1 set S1 one cycle after the push, CSR and rescan
S1 one cycle after capture), the banking functions, the sweep or the completion rule.

First-set stage
===============

The S2 path (RAM output, forwarding multiplexer, AND-OR, the 64-bit first-set tree, register) is
unchanged by the claim; the claim's clear mask is a decode of a registered bit index that settles
while the RAMs are read. It has not been split into a stage of its own: ``make synth
CONFIG=bringup`` on this version reports it as the unit's worst register-to-register path, with
+1251.8 ps of slack at the slow corner before placement (into S3's first-set register), on the
version before the RAM layout of section "RAM layout", which adds the read data's AND-OR of the
RAM outputs (three at tensor-array, two at bring-up) in front of the forwarding multiplexer. On
the present version the bring-up netlist of the layout flow's synthesis step (the step ``make
synth`` runs), with the unit's module timed alone by OpenSTA with ``syn/esk_aia.sdc`` at the slow
corner before placement, gives +1236.1 ps into S3's first-set register; the unit's worst
register-to-register path there, +1211.0 ps, runs from the rescan skid register's valid through
the scheduler to a RAM write enable (the RAMs are flops at bring-up). ``make synth`` itself and
the tensor-array configuration, with its macros, have not been run on this version. Splitting it
would add one cycle to the MSI budget (5 F + 2 H measured against 6 F + 3 H) and one to the
next-top figure.

Verification status
===================

``dv/unit/file_bank/tb_esk_file_bank.sv`` (test list lines ``tb_esk_file_bank`` and
``tb_esk_file_bank_tensor``) is a unit testbench written from the specification. It drives one
CSR stream, which its hookup routes to the per-bank CSR ports; it does not drive the claim port
(claims are CSR Clears of one bit there), so the claim port, the claim's issue and the set guard are
exercised only by the top-level tests. The timing statements on this page come from the
logic's structure.

The testbench judges ``rescan_ready_o`` against the rescan skid register rebuilt from the ports
(ready exactly when the reset sweep is over and the skid register is empty) and the reset sweep
against ``bank_ram_rows`` cycles (128 at tensor-array, section "RAM layout"), and fails a run in
which no rescan read waited in the skid register.
