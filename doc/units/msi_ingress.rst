===========
MSI ingress
===========

The MSI ingress is the AXI4 subordinate of the IMSIC aperture. It decodes every write beat to
hart, interrupt file and identity, puts one set request per register written into the queue of
its row's bank, from which it goes to that bank's port 0 of the interrupt file bank, holds
each write in a write-buffer entry until every set request of that write has committed, and
then answers B, in AW order per AXI ID. Reads return zero. The address
map and the register rules are those of the architecture specification (section "Address map")
and the register specification (section "IMSIC aperture"); this page describes how the unit
implements them.

.. contents::
   :local:

Overview
========

==============================  ==============================================================
module                          function
==============================  ==============================================================
``esk_msi_ingress``             top: AW and W queues, beat stage, set stage (decode register
                                and its internal set port), the set queues, outputs, idle
``esk_msi_ingress_addr_dec``    combinational decoder: beat address to hole, word 0, hart,
                                file
``esk_msi_ingress_wbuf``        write buffer: entries, per-ID dependency masks, set-request tag
                                pool, B arbitration and the B register
``esk_msi_ingress_rd``          read channel: one AR at a time, one R beat per cycle
``esk_msi_ingress_bank_q``      per-bank set queues between the set stage and the file bank's
                                per-bank port 0; instantiated inside ``esk_msi_ingress``
                                (``i_bank_q``), its push side on the set stage's registers
==============================  ==============================================================

File list: ``rtl/msi_ingress/msi_ingress.f``. It needs ``rtl/pkg`` and the common cells
``esk_fifo``, ``esk_first_set`` and ``esk_rr_arb``.

Parameters
==========

==================  ==========================  =================================================
parameter           default                     meaning
==================  ==========================  =================================================
``Cfg``             ``EskCfgTensorArray``       configuration; checked with ``esk_pkg::cfg_error``
``axi_req_t``       ``esk_pkg::axi_req_t``      AXI4 manager-to-subordinate struct
``axi_rsp_t``       ``esk_pkg::axi_rsp_t``      AXI4 subordinate-to-manager struct
``set_req_t``       ``logic``                   ``esk_set_req_t`` of ``ESK_TYPEDEF_ALL(Cfg)``;
                                                its width is checked at elaboration
==================  ==========================  =================================================

Configuration fields used: ``NumHarts``, ``NumGuests``, ``NumIds``, ``WriteBufDepth``,
``ImsicMBase``, ``ImsicSBase``, ``HartIdxBits``, ``GroupBits``, ``GroupShift``; derived values
``set_tags``, ``set_tag_w``, ``hart_w``, ``file_w``, ``id_w``, ``guest_sel_w`` and
``imsic_region_span``. The AW and W queues are two entries deep (a constant of the unit).

==============================  ==============  ==============
value                           tensor-array    bring-up
==============================  ==============  ==============
write-buffer entries            16              2
set-request tags (set_tags)     16              2
AW queue, W queue               2, 2            2, 2
set queues (BankQueueDepth)     8 x 2           2 x 2
==============================  ==============  ==============

The set queues use ``NumBanks`` and ``BankQueueDepth`` and the banking functions
``esk_pkg::row_key`` and ``esk_pkg::row_bank`` (file bank unit page, section "Banking").

Ports
=====

===============  =====  ===================================================================
port             dir    meaning
===============  =====  ===================================================================
``clk_i``        in     fabric clock
``rst_ni``       in     fabric reset, active low, asynchronous assertion
``axi_req_i``    in     AXI4 manager side of the aperture: AW, W, B ready, AR, R ready
``axi_rsp_o``    out    AXI4 subordinate side: AW and W ready, B, AR ready, R
``bank_req_o``   out    unpacked ``[NumBanks]``: head ``{hart, file, id, tag}`` of bank b's
                        set queue, to the file bank's ``set0_req_i[b]``
``bank_valid_o`` out    ``[NumBanks]``: bank b's head valid, held with a stable payload
                        until ``bank_ready_i[b]``
``bank_ready_i`` in     ``[NumBanks]``: the file bank's ``set0_ready_o`` (its port-0 queue of
                        bank b has room; registers there)
``set_done_i``   in     ``[set_tags-1:0]``: bit t high for one cycle when the request tagged
                        t has committed; several bits may be high in one cycle
``idle_o``       out    no write accepted and unanswered (AW or W beat taken, B not yet
                        taken) and no read in progress
===============  =====  ===================================================================

No input port reaches an output port without a flop (the unit-boundary rule of the
integration guide, section "Layout"): the bank ports are driven from the set stage's registers
(through an empty queue) and the queues' registers, and ``bank_ready_i`` only moves the
queues' pointers. The set queues were a unit of their own at the top level before; there the
fall-through path from the set stage's port through an empty queue to the bank port, and the
ready selected by the request's bank, ran from input to output ports of that unit. Inside the
ingress the same paths start at the ingress's own flops, and the MSI path keeps its cycles.

``esk_msi_ingress_bank_q`` (parameters ``Cfg``, ``set_req_t``):

==================  =====  ================================================================
port                dir    meaning
==================  =====  ================================================================
``push_req_i``      in     the set stage's request (internal ``set_req``, from registers)
``push_valid_i``    in     its valid (internal ``set_valid``)
``push_ready_o``    out    the queue of the request's bank has room (internal ``set_ready``):
                           a multiplexer of the queues' count registers, selected by the
                           request's bank (XORs of request bits)
``bank_req_o[b]``   out    head of bank b's queue (the ingress's ``bank_req_o[b]``)
``bank_valid_o``    out    ``[NumBanks]``: bank b's head valid, held with a stable payload
                           until ``bank_ready_i[b]``
``bank_ready_i``    in     ``[NumBanks]``: the ingress's ``bank_ready_i``
``empty_o``         out    every queue empty (registers)
==================  =====  ================================================================

``aw_ready``, ``w_ready`` and ``ar_ready`` come from registers (queue room, a free write-buffer
entry, the read channel idle); they do not depend on any valid input.

Pipeline
========

::

   cycle t: beat stage (combinational)                     t + 1: set stage (registers)

   AW --+-- allocate entry (lowest free, dependency mask)
        +-> AW queue, 2, fall-through --+
                                        +-> pair head AW with head W beat
   W -----> W queue, 2, fall-through ---+   beat address: start, or the burst's next address
                                            address decode   | strobes, le and be values,
                                            (hole, word 0,   | identity range 1..NumIds
                                            hart, file)      |
                                            next beat address (INCR), burst position
                                            lowest free tag from the pool
                                                      |
                                                      v
                                            decode register: entry, last, resp, hart,
                                            file, identity (and the second identity),
                                            tag  ----> set_req, set_valid -> set queues
                                                      |        |
                                                      |        v  bank = row_bank(request)
                                                      |   per-bank set queues (BankQueueDepth,
                                                      |   fall-through) --> file bank port 0[b]
                                                      | beat retires (resp, last) when its
                                                      v last request is taken
   set_done_i --------------------------->  write buffer: owned tags, last-beat flag, merged
                                            response, dependency mask
                                                      |
                                                      v  complete, no older same-ID entry
                                            round-robin B arbiter --> B register --> B

Stage by stage:

* Beat stage (cycle t, no register). The AW and W queues are fall-through: when empty, the
  handshaking AW and W pass straight to the beat stage. The head AW and the head W beat form one
  beat when both are present and the decode register can take a beat. The beat address is the
  AW's start address for beat 0 and the registered next address for later beats. The decoder,
  the strobe and identity checks and the next-address incrementer work in parallel on it. The
  head AW leaves its queue with its last beat (beat AxLEN).
* Set stage (cycle t + 1, the decode register). It holds one beat and presents its requests
  one at a time: seteipnum_le first, then seteipnum_be when the beat writes both. Each request
  gets a tag from the pool when it becomes the head (at load, or when the first request is
  taken); without a free tag it waits with ``set_valid`` low. The beat retires when its last
  request is taken, or in its first cycle when it has no request; retiring passes its response
  and last-beat flag to the write buffer. A new beat loads in the cycle the previous one
  retires, so beats without requests cost no cycle.
* Set queues (``esk_msi_ingress_bank_q``, same cycle as the set stage's handshake). The request
  goes into the queue of its row's bank. The queues are fall-through: a request reaching an
  empty queue is offered to its bank's port 0 in the same cycle, so the queue adds no cycle to
  the MSI path. A queue whose bank is not ready keeps its requests while the other queues
  offer theirs, so one busy bank holds up only the requests to it, until its queue is full.
* Write buffer. Described in "B ordering" below.

Address decode and timing
-------------------------

The decoder compares, in parallel: the bits above each region's span with the region's base (one
equality tree each), the bits between the hart field and the group field with zero, the hart
number ``{group, hart_in_group}`` with NumHarts, and the supervisor region's page index with
NumGuests. One AND level combines them into "maps to a file", and one 2:1 multiplexer level,
selected by the supervisor-region match, picks the hart and file fields (file 0 in the machine
region, 1 + page index in the supervisor region). ``addr[11:3] == 0`` marks word 0 of the page.
The identity check (the whole 32-bit value in 1..NumIds) is a zero test and a constant compare
on the W data, in parallel with the address. Ahead of all this sit the queue's bypass
multiplexer and the start/next address multiplexer. This is one comparator tree level, so the
decode fits one 2 ns stage and the request is registered after it, which gives the one-cycle
handshake-to-request latency that the MSI-to-meip budget needs (architecture specification,
section "Latency budgets").

At the top level the AXI register slice of the aperture port (``esk_axi_slice``) sits in front
of the unit, so the decode starts at flops: the slice's AW and W output registers, then the
queues' bypass multiplexers. ``make synth`` (slow corner, before placement, 2000 ps fabric
period) prints the unit's worst setup slack: +1003.4 ps at tensor-array and +1158.0 ps at
bring-up. The tensor-array path ends at the write buffer's tag masks and starts at the file
bank's initialization flag (port 0's ``set_ready``, through the set handshake to the tag take).
A path query on the same netlist and constraints (OpenSTA, from the slice's registers to the set
stage's registers and the write buffer's masks) gives, at tensor-array, +1446.9 ps into the
decoded hart and file registers and +1256.6 ps at worst (the tag masks, through the identity
and strobe checks); at bring-up +1492.8 ps and +1398.5 ps. The decode therefore stays in one
stage with more than half the period to spare: no stage was added, and the unit's
handshake-to-request latency is unchanged.

The next-beat address (INCR: the current beat address aligned to the beat size, plus
``1 << AxSIZE``) is one 64-bit increment from the same multiplexed address to a register. It is
in parallel with the decode and is needed only from beat 1 on.

Latency
=======

Cycles with the unit idle, counted from the later of the AW and W handshakes at the unit's port
(cycle t). At the block's port the register slice adds one cycle before the unit's handshake and
one after its B and R:

============================================  ==========================================
event                                         cycle
============================================  ==========================================
set request valid at port 0                   t + 1 (also when W came before AW, or AW
                                              before W: both wait in their queues)
second request of a beat writing both         one cycle after the first is taken
B valid, write with no set request            t + 3
B valid, write with set requests              two cycles after the done bit of its last
                                              request (t + 5 when the bank commits in S3
                                              two cycles after taking the request)
first R beat valid after the AR handshake     + 2
============================================  ==========================================

Ordering and stalls
===================

* The beat stage and the set stage are in order: set requests leave in AW order, beat order
  within a write, seteipnum_le before seteipnum_be within a beat. Each bank's queue is in order
  and the file bank applies the requests of one port to one bank in order; requests to
  different banks pass each other in the queues. B order per ID does not depend on it: the
  write buffer answers B only after every request of the write has committed, in AW order per
  ID.
* Throughput: one beat per cycle into the set stage and one set request per cycle. A
  single-beat write with one register written therefore takes one cycle; a beat writing both
  registers takes two cycles at the set port.
* The unit stalls only on: a full set queue of the head request's bank (``set_ready`` low;
  the payload is held, as the handshake rule requires); a full write buffer (``aw_ready`` low);
  an empty tag pool (the head request waits); a full AW or W queue (its ready low). A busy bank
  therefore stalls the aperture only when its own set queue (BankQueueDepth entries) and its
  port-0 queue in the file bank (BankQueueDepth entries) are both full; requests to other banks
  leave their queues meanwhile. Nothing in the unit depends on CSR traffic: the file bank's
  scheduler decides when each bank's port 0 is ready.
* AW and W are accepted independently. W beats may arrive before their AW and wait in the W
  queue; when it is full, ``w_ready`` stays low until the AW arrives, which the AXI rules allow.
* Reads and writes are independent: the read channel shares no state, queue or arbiter with the
  write channel.

B ordering
==========

Each write holds one write-buffer entry from its AW handshake to the cycle its response enters
the B register. An entry holds:

==============  ========================================================================
field           meaning
==============  ========================================================================
valid           the entry is in use
id              the AXI ID (datapath, written at allocation)
dep             ``[WriteBufDepth]`` mask: bit j set when entry j holds an older write of
                the same ID
last            the write's last beat has retired from the set stage
resp            the merged response of the retired beats
owned           ``[set_tags]`` mask: tags handed out for this write's requests whose done
                bit has not come
==============  ========================================================================

* Allocation (AW handshake): the lowest free entry. Its dependency mask is the set of valid
  entries with the same ID (an 8-bit compare per entry against the incoming AWID), leaving out
  an entry that leaves the buffer in the same cycle, whose bit would never be cleared.
* An entry is complete when ``last`` is set and ``owned`` is empty: every request of the write
  has been taken by the file bank and has committed. A write with no set request (hole, error,
  other offset, strobes or identity that write nothing) is complete when its last beat retires,
  without waiting for the bank.
* An entry is eligible for B when it is complete and its dependency mask is empty. A round-robin
  arbiter (``esk_rr_arb``) picks one eligible entry per cycle when the B register is empty or
  being emptied; its ID and response load the B register and the entry becomes free in the next
  cycle. The bit of the released entry is cleared in every dependency mask in the same cycle.
* Why this gives AW order per ID: a younger entry of an ID names every older entry of that ID
  still in the buffer, so it cannot become eligible before all of them have left; entries leave
  through the single B register one per cycle, in the order they were picked. Writes of
  different IDs have no dependency and complete out of order.
* At one write per cycle the lifetime of an entry is about five cycles (AW handshake, set
  request, three bank stages, B), so 16 entries hide the commit latency and queueing in the
  banks.

Tags
----

``set_req.tag`` names a request, not the entry: the tags are a pool of ``set_tags`` (16 at
tensor-array, 2 at bring-up), taken lowest first from a free mask. The entry that owns a tag
records it in its ``owned`` mask; the done bit clears the bit in every entry's mask and frees the
tag. A tag is never reused before its done bit. Counting completions per entry with the entry as
tag would be unsafe: the two requests of a beat writing both registers usually go to two rows,
hence two banks, and can commit in the same cycle, which the done mask shows as one bit. With
distinct tags any number of completions in one cycle is accounted for exactly, and a beat writing
both registers needs no extra wait.

Error handling
==============

=====================================================  ===================  ==============
case                                                   set requests         response
=====================================================  ===================  ==============
beat address in a hole (outside both regions, hart     none                 DECERR
number NumHarts or above, page index above NumGuests,
a non-zero gap bit), any burst type
WRAP, FIXED or reserved (3) burst to a page that maps  none                 SLVERR
to a file
INCR beat, word 0 of a file page                       le if strobes 0..3   OKAY
                                                       all set, be if 4..7
                                                       all set, each only
                                                       for identity
                                                       1..NumIds
INCR beat at any other offset of a file page           none                 OKAY
identity 0 or above NumIds (whole 32-bit value)        none for that        OKAY
                                                       register
=====================================================  ===================  ==============

* The write response is the most severe over the beats: DECERR over SLVERR over OKAY. The AXI
  encodings (OKAY 00, SLVERR 10, DECERR 11) make this order a bitwise OR, which the entry
  applies as each beat retires. Beats that map to a file take effect even when another beat of
  the burst is in a hole (possible only for a burst that crosses a 4 KiB boundary, which AXI
  forbids).
* Every INCR beat is decoded by its own address: beat 0 at the start address, beat n at the start
  address aligned to the beat size plus ``n << AxSIZE``. A burst that crosses into the next page
  reaches that page's file. WRAP, FIXED and reserved bursts are decoded at the start address for
  every beat: a legal WRAP or FIXED burst stays in the start address's page, and only the page
  decides between DECERR and SLVERR.
* The strobes are used as given: a narrow beat (AxSIZE below 3) writes what its strobes select.
* All W beats of a burst are consumed whatever the response.
* AxLOCK, AxCACHE, AxPROT and AxQOS are ignored; an exclusive write is a normal write with OKAY.

Reads
-----

One AR at a time (``ar_ready`` is low while a burst is answered), one R beat per cycle from the
R register, RLAST on beat AxLEN, RID the AR's ID. Each beat is decoded by its own address as for
writes; the data is zero; RRESP is DECERR for a hole, SLVERR for a WRAP, FIXED or reserved burst
to a file page, OKAY otherwise. The next AR is taken in the cycle after the last beat enters the
R register. Read throughput is not a target of the block.

Choices made in this unit
=========================

The register specification does not settle these cases; the unit does the following.

#. AxSIZE above 3 (wider than the 64-bit bus, a protocol error): an INCR burst still advances by
   ``1 << AxSIZE`` per beat, as the register specification's beat formula says, and the strobes
   decide what is written.
#. WLAST is not used: AxLEN decides where a burst ends. An assertion flags a manager whose WLAST
   disagrees with AxLEN.
#. Beats of a reserved burst (encoding 3) are decoded at the start address, like FIXED.

Assertions
==========

At the end of each module, under ``default disable iff (!rst_ni)``:

``esk_msi_ingress``
  B and R payload stable while valid and not ready, and AW, W and AR of the manager stable
  while valid and not ready (the AXI rule the unit relies on), both through the common AXI4
  handshake checker ``esk_axi_handshake_chk``; set request stable while valid and not ready;
  WLAST equal to "beat AxLEN"; a set request's tag not outstanding at the handshake, and a done
  bit only for a tag that is outstanding (a checker table built from the port's handshakes and
  done bits); second request only with a head request; burst position within AxLEN; a beat
  loaded with a request and a tag is at the port in the next cycle; queue bounds; outputs known
  after reset and payloads known while valid.

``esk_msi_ingress_wbuf``
  allocation only with a free entry; tag taken only while one is free, for a valid (or just
  allocated) entry; retire only to a valid entry that has not seen its last beat; done bits only
  for tags that are in use; the free-tag mask equal to the complement of all owned masks; each
  tag owned by at most one entry; owned tags only in valid entries; dependency bits only on
  valid, older entries of the same ID; one-hot allocation, B take and tag selects; B never
  before commit (a separate per-tag checker table, handed out to done, shows no outstanding tag
  of the entry that loads B); B in AW order per ID (a checker allocation sequence number shows no
  older valid entry of that ID); B only for a complete entry; B stable; outputs known after
  reset.

``esk_msi_ingress_rd``
  R stable while valid and not ready; R data zero; no AR while a burst is answered; beat count
  within AxLEN; outputs known after reset.

``esk_msi_ingress_bank_q``
  push payload stable while not ready; one-hot routing of a push to its bank's queue; each
  bank's head held with a stable payload while its bank is not ready; each head a row of its
  bank; queue counts within BankQueueDepth (the queues check their own pointers); outputs
  known after reset. In ``esk_msi_ingress``, ``a_queues_idle``: the queues are empty while
  the ingress is idle.

``esk_msi_ingress_addr_dec``
  (deferred immediate assertions) the regions never both match; the hart and file of a
  non-hole address are in range.

The elaboration checks call ``esk_pkg::cfg_error`` in every module, and check that
``set_req_t`` has the width of ``esk_set_req_t``, that the identities fit the request and that
there are at least as many set tags as write-buffer entries.
