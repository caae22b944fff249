================================
Esker-AIA register specification
================================

This page specifies every register that software and the bus see: the IMSIC aperture, the hart
CSR port (the indirect registers behind miselect, siselect and vsiselect, the topei registers,
hgeip and hgeie) and the APLIC domain registers, with their reset values, WARL rules and the
answer to every bad access. The programming model is that of "The RISC-V Advanced Interrupt
Architecture", Version 1.0 (ratified), chapters "Control and Status Registers (CSRs) Added to
Harts", "Incoming MSI Controller (IMSIC)" and "Advanced Platform-Level Interrupt Controller
(APLIC)". Bus terms are those of "AMBA AXI and ACE Protocol Specification". The architecture
specification gives the units, the message path and its commit point.

Where the AIA leaves a choice to the implementation, or where a detail is not certain, the choice
made here is written in section "Interpretations" at the end. The interpretations are binding on
the RTL, the reference model and the tests.

Names of configuration fields (``NumHarts``, ``NumGuests``, ``NumIds``, ``NumSources``,
``NumDomains``, ``DomainHarts``, ``HartIdxBits``, ``GroupBits``, ``GroupShift``, ``ImsicMBase``,
``ImsicSBase``, ``AplicBase``, ``HartXlen``) are those of ``esk_pkg::esk_cfg_t``; derived values
(``guest_sel_w``, ``id_w``) are the functions of ``esk_pkg`` with those names.

.. contents::
   :local:

IMSIC aperture
==============

Region layout
-------------

The aperture slave serves two regions, one 4 KiB page per interrupt file, laid out as the AIA's
MSI address formula expects (section "MSI address" below), so that the block's own APLIC and any
external APLIC reach the files by hart index. A hart number h is the hart index
``{group, hart_in_group}``: ``hart_in_group = h[HartIdxBits-1:0]`` and ``group`` the next
``GroupBits`` bits.

* Machine region, base ``ImsicMBase``: the machine file of hart h is the page at
  ``ImsicMBase + (group << (GroupShift + 24)) + (hart_in_group << 12)``.
* Supervisor region, base ``ImsicSBase``: the page at ``ImsicSBase + (group << (GroupShift + 24))
  + (hart_in_group << (guest_sel_w + 12)) + (k << 12)`` is the supervisor file of hart h for
  k = 0 and guest file k of hart h for k = 1..NumGuests. ``guest_sel_w`` is the number of bits
  needed for 0..NumGuests.
* Region span (``esk_pkg::imsic_region_span``): ``1 << (HartIdxBits + s + 12)`` when
  ``GroupBits`` is 0, else ``1 << (GroupShift + 24 + GroupBits)``, where s is 0 for the machine
  region and ``guest_sel_w`` for the supervisor region.
* Holes: an address inside a region that maps to no file, that is a hart number ``NumHarts`` or
  above, a page index k above ``NumGuests``, or a non-zero bit between the hart field and the
  group field; and every address outside both regions.

Shipped configurations, concrete ranges:

==============  =========================  =================================================
configuration   region                     pages
==============  =========================  =================================================
tensor-array    M 0x2000_0000-0x23FF_FFFF  hart h = {g = h[4:3], j = h[2:0]}:
                                           ``0x2000_0000 + g * 0x0100_0000 + j * 0x1000``;
                                           hart 0 at 0x2000_0000, hart 7 at 0x2000_7000,
                                           hart 8 at 0x2100_0000, hart 31 at 0x2300_7000.
                                           Holes: offsets 0x8000-0xFF_FFFF of each group.
tensor-array    S 0x2400_0000-0x27FF_FFFF  ``0x2400_0000 + g * 0x0100_0000 + j * 0x8000 +
                                           k * 0x1000``, k = 0 (S file) .. 4 (guest 4);
                                           hart 0 S at 0x2400_0000, hart 0 guest 4 at
                                           0x2400_4000, hart 7 S at 0x2403_8000, hart 31 guest
                                           4 at 0x2703_C000. Holes: k = 5..7 and offsets
                                           0x4_0000-0xFF_FFFF of each group.
bring-up        M 0x2000_0000-0x2000_1FFF  hart 0 at 0x2000_0000, hart 1 at 0x2000_1000.
bring-up        S 0x2400_0000-0x2400_3FFF  hart 0 S 0x2400_0000, hart 0 guest 1 0x2400_1000,
                                           hart 1 S 0x2400_2000, hart 1 guest 1 0x2400_3000.
                                           No hole inside the regions.
both            anything else              hole (DECERR)
==============  =========================  =================================================

The root domain's msiaddrcfg values that make the APLIC address the block's own files (section
"MSI address"): tensor-array mmsiaddrcfg 0x0002_0000, mmsiaddrcfgh 0x0002_3000 (HHXS 0, LHXS 0,
HHXW 2, LHXW 3), smsiaddrcfg 0x0002_4000, smsiaddrcfgh 0x0030_0000 (LHXS 3); bring-up
mmsiaddrcfg 0x0002_0000, mmsiaddrcfgh 0x0000_1000 (LHXW 1), smsiaddrcfg 0x0002_4000,
smsiaddrcfgh 0x0010_0000 (LHXS 1).

Page registers
--------------

========  ================  ====  =======================================================
offset    register          rd    write
========  ================  ====  =======================================================
0x000     seteipnum_le      0     the 32-bit value is an identity i; 1 <= i <= NumIds sets
                                  eip bit i of the page's file
0x004     seteipnum_be      0     the same with the value byte-swapped (big-endian): the
                                  identity is ``{b4, b5, b6, b7}`` of the beat's bytes 4..7
other     reserved          0     ignored
========  ================  ====  =======================================================

Beats and strobes. Each beat is decoded by its own address: the beat's 8-byte-aligned word is at
offset ``addr[11:3] * 8`` of its page. In the word at offset 0, byte lanes 0..3 are seteipnum_le
and lanes 4..7 seteipnum_be. A write beat applies seteipnum_le when strobes 0..3 are all set and
seteipnum_be when strobes 4..7 are all set, both (little-endian first) when all eight are set;
any other strobe pattern changes nothing and answers OKAY. The strobes are used as given.

Identity range. A value of 0 or above NumIds (the whole 32-bit value is compared) changes nothing
and answers OKAY.

Reads. Every read beat of a page that maps to a file returns zero with OKAY.

Bursts. INCR bursts are taken beat by beat: beat 0 at the start address, beat n at the start
address aligned to the beat size plus ``n << AxSIZE``. WRAP and FIXED bursts to a page that maps
to a file answer SLVERR (B, or every R beat) and change nothing, whatever their length. A hole
answers DECERR whatever the burst type (B, or every R beat) and changes nothing.

Response ordering. The B response of a write goes out only after every file update of that write
has committed (the file bank's done; a later CSR read of eip sees the bit). B responses of one
AXI ID leave in the order of their AW; R data of one ID in the order of their AR. There is no
order between IDs.

Hart CSR port
=============

Port encoding
-------------

One access per hart at a time: ``esk_pkg::csr_req_t`` in, ``esk_pkg::csr_rsp_t`` out.

============  =============================================================================
field         meaning
============  =============================================================================
``op``        Read (csrr: no side effect), Write (csrrw), Set (csrrs with a nonzero operand),
              Clear (csrrc with a nonzero operand). The new value is ``wdata``,
              ``old | wdata`` or ``old & ~wdata``, then the register's WARL rules apply.
``csr``       Ireg (mireg, sireg, vsireg: the register named by ``isel``), Topei (mtopei,
              stopei, vstopei), Hgeip, Hgeie
``priv``      M, S or VS: selects the machine file, the supervisor file, or guest file
              ``vgein`` (Ireg and Topei only). The ``priv`` encoding 3 answers ``error``
              for Ireg and Topei.
``vgein``     hstatus.VGEIN of a VS access; 0 or above NumGuests answers ``error``
``isel``      the value of miselect, siselect or vsiselect (Ireg only)
``wdata``     the operand; with HartXlen 32 its upper 32 bits are ignored
``rdata``     the register's value before the access (for a write too); with HartXlen 32 the
              upper 32 bits are zero; zero when ``error`` is set
``error``     the access is illegal or not implemented: nothing changes, the core raises the
              exception the privileged specification names
============  =============================================================================

Indirect registers (csr = Ireg)
-------------------------------

==========  ==============  =====  =============================================================
isel        register        reset  rules
==========  ==============  =====  =============================================================
0x70        eidelivery      0      values 0 and 1; 0x40000000 in the M and S files of harts
                                   0..NumIdcHarts-1 (line from the IDC; reset 0 there too,
                                   "Interpretations"); any other written
                                   value is stored as its bit 0; with HartXlen
                                   64, bits 63:32 of a written value or of a
                                   Set or Clear operand are ignored
0x72        eithreshold     0      ``id_w`` bits (tensor-array 9: 0..511, bring-up 6: 0..63);
                                   higher written bits are dropped
0x80+k      eip k, k=0..63  0      pending bits, see below
0xC0+k      eie k, k=0..63  0      enable bits, see below
0x71,       reserved        -      ``error``
0x73-0x7F,
<0x70,
>0xFF
==========  ==============  =====  =============================================================

eip and eie, HartXlen 32: register k holds identities 32k..32k+31 (bit j is identity 32k+j).
HartXlen 64: even k holds identities 32k..32k+63; an odd k answers ``error``. The bit of identity
0 and every bit of an identity above NumIds are read-only zero (such a register reads zero and
ignores writes; it is not an error). A write to eip sets and clears pending bits like any other
source of pending state; a write to eie changes the enables.

topei (csr = Topei)
-------------------

topei of a file is its lowest identity i that is pending and enabled, provided that eithreshold is
0 or ``i < eithreshold``; otherwise 0. eidelivery does not affect topei.

* Read value: ``{5'b0, i[10:0], 5'b0, i[10:0]}``, the identity in bits 26:16 and again, as its
  priority, in bits 10:0; 0 when there is none.
* Read (op Read): no side effect.
* Write, Set or Clear (any write, whatever ``wdata``): a claim. ``rdata`` is the value above and
  the eip bit of that identity is cleared in the same atomic step; when topei is 0 nothing
  changes.

hgeip and hgeie
---------------

``priv`` and ``vgein`` are not used for these two (the core checks the access level).

* hgeip (csr = Hgeip): read only. Bit g (1..NumGuests) is the line of guest file g of the hart;
  all other bits read zero. Op Write, Set or Clear answers ``error``.
* hgeie (csr = Hgeie), reset 0: WARL, bits 1..NumGuests are writable, bit 0 and bits above
  NumGuests are read-only zero.

Interrupt outputs
-----------------

* The line of an interrupt file is ``eidelivery == 1 && topei != 0``; it stays asserted across
  the engine's rescans while a deliverable identity remains (architecture specification, section
  "Top identity"). With eidelivery 0x40000000, meip (M file) or seip (S file) of an IDC hart is
  the OR of the IDC lines of that hart's machine-level or supervisor-level direct-mode domains.
* ``meip[h]`` is the line of hart h's machine file, ``seip[h]`` the line of its supervisor file,
  ``geip[h][g-1]`` the line of its guest file g (hgeip bit g), and
  ``sgeip[h] = |(hgeip & hgeie)`` of hart h.

APLIC domain registers
======================

Regions
-------

Domain d (0 = root, 1..NumDomains-1 the children) occupies ``AplicBase + d * 0x8000`` to
``+ 0x7FFF``. Shipped configurations: tensor-array domains 0..3 at 0x0C00_0000, 0x0C00_8000,
0x0C01_0000, 0x0C01_8000; bring-up domains 0 and 1 at 0x0C00_0000 and 0x0C00_8000. Domain 0 is
machine level and has every other domain as a child; the children are supervisor level
(``DomainIsMachine``, ``DomainParent``).

Register map
------------

Offsets are within one domain region; every register is 32 bits. "Owned" means the source's
owner domain is this domain (section "Interpretations", item 1). A source number above
NumSources behaves as a source owned by no domain.

===============  =======================  =========  ==============================================
offset           register                 reset      summary
===============  =======================  =========  ==============================================
0x0000           domaincfg                see below  bits 31:24 read 0x80; IE bit 8; DM bit 2;
                                                     BE bit 0
0x0004 + 4(i-1)  sourcecfg[i], i=1..1023  0          D bit 10; D = 1: child index 9:0; D = 0: SM 2:0
0x1BC0           mmsiaddrcfg              0          root: machine base PPN[31:0]
0x1BC4           mmsiaddrcfgh             0          root: L 31, HHXS 28:24, LHXS 22:20, HHXW 18:16,
                                                     LHXW 15:12, PPN[43:32] 11:0
0x1BC8           smsiaddrcfg              0          root: supervisor base PPN[31:0]
0x1BCC           smsiaddrcfgh             0          root: LHXS 22:20, PPN[43:32] 11:0
0x1C00 + 4k      setip[k], k=0..31        0          pending bits of sources 32k..32k+31
0x1CDC           setipnum                 0          write: set pending of one source
0x1D00 + 4k      in_clrip[k], k=0..31     -          read: rectified inputs; write: clear pending
0x1DDC           clripnum                 0          write: clear pending of one source
0x1E00 + 4k      setie[k], k=0..31        0          enable bits of sources 32k..32k+31
0x1EDC           setienum                 0          write: enable one source
0x1F00 + 4k      clrie[k], k=0..31        0          write: clear enables
0x1FDC           clrienum                 0          write: disable one source
0x2000           setipnum_le              0          as setipnum
0x2004           setipnum_be              0          as setipnum, value byte-swapped
0x3000           genmsi                   0          Hart Index 31:18, Busy 12, EIID 10:0
0x3004 + 4(i-1)  target[i], i=1..1023     0          MSI: Hart Index 31:18, Guest Index 17:12,
                                                     EIID 10:0; direct: Hart Index 31:18, IPRIO 7:0
0x4000 + 32h     IDC of hart index h      0          idelivery, iforce, ithreshold, topi, claimi
                                                     (IDC harts of the domain's hart set only)
other            reserved                 0          reads zero, writes ignored, OKAY
===============  =======================  =========  ==============================================

domaincfg
---------

========  =====  ====  ===================================================================
bits      name   rw    rule
========  =====  ====  ===================================================================
31:24     -      RO    read 0x80
8         IE     RW    1: the domain's sources may signal (MSIs sent, or IDC lines)
2         DM     RW    0: direct delivery mode, 1: MSI delivery mode. Writable in a domain
                       that can run in direct mode (its hart set holds one of the IDC harts
                       0..NumIdcHarts-1); read-only 1 in every other domain
0         BE     RO 0  read-only zero in this implementation: the domain's registers and its
                       MSIs are little-endian (big-endian software uses setipnum_be)
others    -      RO 0
========  =====  ====  ===================================================================

Reset value: 0x8000_0000 in a domain that can run in direct mode (IE 0, DM 0), 0x8000_0004 in
the others (DM read-only 1). Shipped: at tensor-array the root and S1 can run in direct mode
(IDC harts 0..3 are in both hart sets), S2 and S3 cannot; at bring-up both domains can (hart 0).

A write (taken, all four strobes set) lifts the route-check mask of every source of the domain.
A write that changes DM switches the domain's delivery mode at the end of the write's cycle; the
section "Interpretations" (item "Delivery-mode switch") gives what happens to pending sources,
messages in flight and the IDCs' topi.

sourcecfg[i]
------------

* Owned source, or the domain is the root of a source it has not delegated: D = 0, bits 2:0 SM
  (0 Inactive, 1 Detached, 4 Edge1, 5 Edge0, 6 Level1, 7 Level0), other bits zero.
* A source this domain has delegated (it is on the delegation chain above the owner): reads D = 1
  (bit 10) and in bits 9:0 the child index of the child it was delegated to.
* Any other domain, and i above NumSources: reads zero, writes ignored.
* Writes: by the rules of section "Interpretations", items 1 to 3. Reserved SM values 2 and 3 are
  written as 0 (Inactive). A domain with no child (a leaf domain) has D read-only zero: a write
  with D = 1 leaves the register 0 (the source becomes Inactive, with the rules of a change to
  Inactive), a write with D = 0 is taken with SM = bits 2:0. In a domain with children, a write
  with D = 1 whose child index names no child is ignored.
* A taken write lifts the route-check mask of the source.

msiaddrcfg registers
--------------------

The root holds the four registers (reset zero, unlocked). Fields:

==============  ==========  ======================================================
register        bits        field
==============  ==========  ======================================================
mmsiaddrcfg     31:0        machine base PPN[31:0]
mmsiaddrcfgh    31          L: lock. Once set, all four registers are read-only until
                            reset (a write that sets L also stores its other fields)
mmsiaddrcfgh    28:24       HHXS
mmsiaddrcfgh    22:20       LHXS (machine)
mmsiaddrcfgh    18:16       HHXW
mmsiaddrcfgh    15:12       LHXW
mmsiaddrcfgh    11:0        machine base PPN[43:32]
smsiaddrcfg     31:0        supervisor base PPN[31:0]
smsiaddrcfgh    22:20       LHXS (supervisor)
smsiaddrcfgh    11:0        supervisor base PPN[43:32]
==============  ==========  ======================================================

Other bits read zero. The four registers exist in the root only, whatever its delivery mode (the
child domains' MSIs are formed from them even while the root runs in direct mode). A
supervisor-level child domain has none of them: all four read zero and ignore writes. A
machine-level child domain (no shipped configuration has one) reads the root's values with L
read as 1 and ignores writes. A taken write to one of the root's four registers lifts the
route-check mask of every source of every domain.

MSI address
-----------

The address of an MSI of domain d to hart index h and guest index g is formed by the AIA formula
over the root's fields: with ``hh = h[LHXW-1:0]`` and ``gg = (h >> LHXW)[HHXW-1:0]``, a
machine-level domain sends to ``(mPPN | gg << (HHXS + 12) | hh << mLHXS) << 12`` and a
supervisor-level domain to ``(sPPN | gg << (HHXS + 12) | hh << sLHXS | g) << 12``, the PPN taken
modulo 2^44. HHXS, HHXW and LHXW always come from mmsiaddrcfgh. The data of the MSI is the EIID.
The MSI notifier forms the address itself from a registered copy of the fields (its unit page).

The formula is applied only to a target that fits it (section "Interpretations", item 9): every
set bit of the hart index lies in its low LHXW + HHXW bits, and, for a supervisor-level domain,
the guest index is below 2^sLHXS. A target that does not fit is refused like a route-check
failure (item 10), for external addresses too, since its address would name another hart or
another guest's file. A target that fits and whose address falls in the block's aperture must also
name, by that address, the file of its own Hart Index and Guest Index in the block's layout;
with an msiaddrcfg that differs from the block's layout the formula can name another file,
and the message is then refused too (item 10). For example at bring-up with sLHXS 0, hart
index 1 and guest index 0 form the address of hart 0's guest file, and are refused.

Shipped configurations with the msiaddrcfg values of section "IMSIC aperture": at bring-up
(LHXW 1, HHXW 0, sLHXS 1) hart indices 0 and 1 and, in the supervisor domain, guest indices 0
and 1 fit; hart index 2 or guest index 2 is refused. At tensor-array (LHXW 3, HHXW 2, sLHXS 3)
hart indices 0..31 and guest indices 0..7 fit; guest indices 5..7 fit the formula but name holes
of the aperture, so the route check refuses them.

setip, setipnum, in_clrip, clripnum
-----------------------------------

* setip[k] reads the pending bits of sources 32k..32k+31 (bit j is source 32k+j); bit 0 of
  setip[0] (source 0) and the bit of every source that is not owned, inactive or above
  NumSources read zero. A write of 1 to bit j requests "set pending" for that source, a 0 does
  nothing.
* setipnum, setipnum_le: a write of i requests "set pending" for source i; setipnum_be the same
  with the value byte-swapped (source ``{b0, b1, b2, b3}`` of the register's bytes, b0 the byte
  at the lowest address). The whole 32-bit value is compared: 0 and values above NumSources are
  ignored. They read zero.
* setipnum_le and setipnum_be under the slave's sizes and strobes (offsets 0x2000 and 0x2004
  share one 8-byte word): a 64-bit beat at 0x2000 writes setipnum_le when strobes 0..3 are all
  set and setipnum_be when strobes 4..7 are all set, both (setipnum_le first) when all eight
  are; a 32-bit beat at 0x2000 writes setipnum_le with strobes 0..3 all set, a 32-bit beat or
  an unaligned 64-bit beat at 0x2004 (lanes 4..7 active) setipnum_be with strobes 4..7 all set;
  any other strobe pattern, every 8-bit and 16-bit beat, and strobes outside the beat's active
  lanes write nothing and answer OKAY. INCR bursts apply the same per beat.
* in_clrip[k] reads the rectified inputs of the domain's owned active sources 32k..32k+31 (others
  zero); a write of 1 to bit j requests "clear pending". clripnum: a write of i requests "clear
  pending" for source i; reads zero.
* Whether a request changes the pending bit depends on the source mode and delivery mode
  (section "Interpretations", item 5). Requests for a source not owned, inactive or above
  NumSources are ignored.

setie, setienum, clrie, clrienum
--------------------------------

* setie[k] reads the enable bits (zero for sources not owned, inactive or above NumSources); a
  write of 1 to bit j enables that source. clrie[k] reads zero; a write of 1 to bit j disables it.
* setienum / clrienum: a write of i enables / disables source i (0 and values above NumSources
  ignored); they read zero.
* Enables of sources not owned or inactive ignore writes.

genmsi
------

========  ==========  ====  ================================================================
bits      field       rw    rule
========  ==========  ====  ================================================================
31:18     Hart Index  RW    written with the request
12        Busy        RO    1 from the write until the MSI has committed
10:0      EIID        RW    written with the request
others    -           RO 0
========  ==========  ====  ================================================================

genmsi belongs to MSI delivery mode: while the domain's DM is 0 it reads zero and ignores writes.
With DM = 1 a write is ignored while Busy is set. Otherwise it stores Hart Index and EIID, sets
Busy and sends one MSI to that hart index with guest index 0, through the domain's address
formation and the route check. Busy clears when that MSI and every MSI of the domain issued
before it have committed (architecture specification, section "APLIC-to-file message path").
Reads (DM = 1) return Hart Index, Busy and EIID. A message in flight when DM is written to 0 is
still delivered and still clears Busy; the fields read again when DM returns to 1.

target[i]
---------

Stored for owned, active sources only; a source that is not owned, inactive or above NumSources
reads zero and ignores writes. The register has the format of the domain's current delivery
mode, for reads and for writes:

==========  ============  ================================================================
DM          bits          field
==========  ============  ================================================================
1 (MSI)     31:18         Hart Index, 14 bits stored
1 (MSI)     17:12         Guest Index, 6 bits stored in a supervisor-level domain; read-only
                          zero in a machine-level domain
1 (MSI)     10:0          EIID, 11 bits stored
1 (MSI)     11            read-only zero
0 (direct)  31:18         Hart Index, 14 bits stored
0 (direct)  7:0           IPRIO, WARL: IprioBits bits implemented (tensor-array 4, bring-up
                          3), the bits above read zero; a value whose implemented bits are 0
                          reads and is used as 1; bits 7:0 are stored as written (0x00 as
                          0x01)
0 (direct)  17:8          read-only zero
==========  ============  ================================================================

One 32-bit value is stored per source, written under the format of the DM at the time of the
write (in direct mode Hart Index, zeros in 17:8 and bits 7:0 as written, 0 stored as 1); a DM
change leaves it as it is, and reads show it in the format of the current DM: in MSI mode the
stored bits, in direct mode Hart Index, zeros in 17:8 and the IPRIO that the IDCs use (the
stored bits 7:0 under the IPRIO rule above). So in direct mode only the implemented IPRIO bits
are ever seen; a target written in MSI mode reads in direct mode with IPRIO taken from the low
EIID bits (1 when they are 0 in the implemented bits), and a target written in direct mode
reads in MSI mode with Guest Index 0 and EIID equal to the bits 7:0 written (1 for 0). A
target that has not been written since the source became active holds zero: it reads 0 in MSI
mode and 0x0000_0001 (hart index 0, IPRIO 1) in direct mode.

In direct mode the source is delivered only to an IDC of the owner domain: a Hart Index that
is not one of the domain's IDC harts (below NumIdcHarts and in the domain's hart set) is stored
and read back, but the source is then never eligible for an IDC; it stays pending.

A taken write lifts the route-check mask of the source.

Interrupt delivery controllers (IDC)
------------------------------------

One 32-byte structure per hart index h at ``0x4000 + 32 * h`` for the hart indices
0..NumIdcHarts-1 that are in the domain's hart set (shipped: hart indices 0..3 in the root and
S1 at tensor-array, hart index 0 in both domains at bring-up; S2 and S3 have none). The APLIC
slave passes accesses to the five registers below of those structures to the IDC unit; the
reserved words 0x0C to 0x14 of a structure, every other structure and the rest of the area
read zero and ignore writes (OKAY). The structures exist whatever the domain's DM; in MSI mode
no source is eligible for them, so topi reads 0 there. A 64-bit read at offset 0x18 reads topi,
then claimi (the lower register first). The register rules are the IDC unit's; their summary:

========  ===========  =====  ==============================================================
offset    register     reset  rule
========  ===========  =====  ==============================================================
0x00      idelivery    0      bit 0: 1 delivers the domain's interrupts to the hart
0x04      iforce       0      bit 0: 1 forces the interrupt line (a spurious interrupt, topi
                              0) while idelivery is 1 and IE is 1
0x08      ithreshold   0      bits 7:0: 0 = no threshold; else only priorities p < ithreshold
                              are delivered; the low IprioBits bits are implemented (WARL),
                              the others read zero
0x18      topi         -      read only: bits 25:16 the source number and bits 7:0 the IPRIO
                              of the highest-priority (lowest IPRIO, then lowest source
                              number) pending, enabled, active source targeting this hart
                              that passes ithreshold; 0 if none
0x1C      claimi       -      reads as topi and claims: clears the pending bit of that source
                              (edge and detached modes; a level source's pending follows its
                              input); a read returning 0 clears iforce; writes ignored
========  ===========  =====  ==============================================================

The IDC lines reach the hart through its interrupt files: with eidelivery 0x40000000 in the
hart's machine file, meip is the OR of the IDC lines of the hart's machine-level direct-mode
domains, and with it in the supervisor file, seip that of its supervisor-level direct-mode
domains (section "Interrupt outputs"); with eidelivery 1 the file's own line drives them.

Bus rules of the APLIC slave
----------------------------

* 32-bit registers on the 64-bit bus: the beat's 8-byte-aligned word holds the register at the
  word's address in byte lanes 0..3 and the register 4 bytes above in lanes 4..7.
* A register is written only when all four of its byte strobes are set; any other pattern leaves
  it unchanged and answers OKAY.
* A 64-bit beat covering two registers accesses both, the lower address first (its effects,
  including MSIs it makes eligible, are complete before the upper register is accessed).
* A read beat accesses the registers whose byte lanes are active (address and size); the data of
  inactive lanes is not specified (the reference model returns zero there; the scoreboard
  compares active lanes only).
* INCR bursts are taken beat by beat, as in the IMSIC aperture. A beat that would lie past the
  4 KiB page of the burst's start address (a burst the AXI protocol forbids) answers SLVERR and
  has no effect, and so do the later beats of that burst.
* WRAP and FIXED bursts to a configured domain region answer SLVERR (B, or every R beat) and have
  no effect.
* Reserved offsets inside a configured domain region read zero and ignore writes (OKAY).
* Addresses outside every configured domain region and the control and status page answer
  DECERR whatever the burst type.

Control and status page
=======================

An implementation-defined page of 32-bit registers at ``AplicBase + 0x2_0000`` (4 KiB, behind
the four possible domain regions; ``esk_pkg::CspOffset``), served by the APLIC slave under its
bus rules (WRAP and FIXED bursts SLVERR, 32-bit registers, all four strobes to write). Reserved
words read zero and ignore writes (OKAY). Offsets are the ``esk_pkg::Csp*`` constants.

=======================  =============  ======  ==================================================
offset                   register       access  fields
=======================  =============  ======  ==================================================
0x000                    blkid          RO      0xE5A1_0100: part 0xE5A1 (31:16), version 1.0
                                                (major 15:8, minor 7:0)
0x004                    hwcfg0         RO      NumHarts 7:0, NumGuests 15:8, NumDomains 19:16,
                                                NumIdcHarts 23:20 (saturates at 15),
                                                NumClusters 31:24
0x008                    hwcfg1         RO      NumIds 10:0, NumSources 25:16, IprioBits 31:28
0x00C                    hwcfg2         RO      HartsPerCluster 7:0, HartXlen 15:8
0x010                    pwrstatus      RO      Q-channel state 2:0 (``esk_qstate_e``) as the
                                                fabric last saw it, light idle active 4, last
                                                quiesce request denied 8, denial cause 15:12
                                                (power controller unit page)
0x014                    pwrctrl        RW      light-idle enable 0 (reset 1): 0 keeps every
                                                clock gate open
0x020                    msierrstatus   RW1C    V 0 (a record is held), OVF 1 (another error
                                                came while V was set; not recorded), TO 2 (the
                                                record is a timeout), GENMSI 3, RESP 5:4 (2
                                                SLVERR, 3 DECERR, 0 for a timeout), DOM 9:8,
                                                SRC 26:16 (0 for a genmsi). Writing 1 to V
                                                clears V, OVF and the record.
0x024                    msierraddrlo   RO      address 31:0 of the recorded write
0x028                    msierraddrhi   RO      address 63:32
0x02C                    msierrcount    RO      errors and timeouts since reset, saturating at
                                                0xFFFF_FFFF
0x030                    msitimeout     RW      23:0: fabric cycles a B may take before the
                                                write is retired and recorded as a timeout; 0
                                                (reset) off
0x034                    msiaxattr      RW      AWPROT 2:0, AWCACHE 7:4, AWQOS 11:8 of every MSI
                                                write; reset MsiAwProt, MsiAwCache, MsiAwQos
                                                (shipped: 0b010 non-secure unprivileged data,
                                                0b0000 device non-bufferable, QoS 0)
0x040                    routeerrcount  RO      messages refused at the route check since reset,
                                                saturating
0x044                    routeerrlast   RO      V 0, GENMSI 3, DOM 9:8, SRC 26:16 of the last
                                                refused message
0x100 + 8c               clctrl[c]      RW      SLEEP 0: the cluster is about to power down
                                                (held in the always-on domain; reset only by
                                                the always-on reset)
0x104 + 8c               clstatus[c]    RO      ASLEEP 0 (crossings drained and held in reset),
                                                WAKE 1 (wake_req_o[c]), PENDING 2 (an interrupt
                                                is deliverable to a hart of the cluster);
                                                ASLEEP and WAKE from the always-on domain
=======================  =============  ======  ==================================================

pwrstatus in detail (every field a flop of the power controller's fabric half, which takes the
always-on state only when it has been the same in two consecutive fabric cycles; while the
fabric clock is stopped it keeps the last value, so software never reads Q_STOPPED or Q_EXIT
unless it reads during the handshake):

* Q-channel state 2:0: ``esk_qstate_e``: 0 Q_RUN, 1 Q_REQUEST, 2 Q_STOPPED, 3 Q_EXIT, 4
  Q_DENIED, 5 Q_CONTINUE.
* light idle active 4: in the previous fabric cycle at least one light-idle clock gate was
  closed.
* last quiesce request denied 8: the most recent quiesce request that was answered was denied
  (0 after reset and after an accept).
* denial cause 15:12 (``esk_qdeny_e``), the cause of the most recent deny, kept after a later
  accept, 0 after the always-on reset (held in the always-on domain, so a fabric reset alone
  keeps it, and it reads the same after that reset once the fabric has synchronized it):

  =====  ===================  ================================================================
  value  name                 the request was denied because
  =====  ===================  ================================================================
  0      QDenyNone            no request has been denied since reset
  1      QDenyEdge            a transition of a wired source in an edge or level mode was seen
                              by the armed always-on detection
  2      QDenyAxiImsic        an AW or AR waited at the IMSIC aperture port
  3      QDenyAxiAplic        an AW or AR waited at the APLIC port
  4      QDenyCsr             a CSR request waited at a hart port
  5      QDenyWake            a cluster wake request was in progress
  6      QDenyBusy            the units did not become idle within 1024 fabric cycles, or the
                              fabric was reset during the request or had not finished its
                              recovery from a fabric reset (power controller unit page, section
                              "Fabric reset during a handshake")
  7      QDenyLate            a unit became busy after the fabric had accepted
  8-15   reserved             not produced
  =====  ===================  ================================================================

clctrl[c] in detail: SLEEP is a flop of the power controller's always-on half, reset to 0 by
the always-on reset only; a fabric reset (which resets the page) keeps it. A write reaches it
through a request/acknowledge crossing (power controller unit page, "Cluster sleep and wake"):
a read returns the last written value from the cycle after the write on, and the always-on value
otherwise, also after a fabric reset. Writes that follow each other take effect in order; while
one is on its way a later one replaces it (the last write wins). A write within a few cycles
before a fabric reset either takes effect or not. Bits 31:1 read zero and ignore writes.

clstatus[c] in detail: ASLEEP is 1 from the cluster quiesce acknowledge after SLEEP = 1 until the
acknowledge falls after SLEEP = 0 (both halves of the cluster's crossings have left reset), held
in the always-on domain like SLEEP, so that a fabric reset does not clear it; WAKE is
``wake_req_o[c]``. Both are read through a synchronizer (two fabric cycles after they change).
PENDING is, registered in the fabric, the OR over the cluster's harts of meip, seip and the guest
lines whose hgeie bit is set, whether or not the cluster sleeps; after a fabric reset it reads 0
until an interrupt is deliverable again. clctrl and clstatus of a cluster at or above
NumClusters are reserved.

msierrstatus: a write of 1 to V in the same cycle as a new error record is applied first; the
new error is then recorded with V = 1 and OVF = 0.

Cluster sleep, in the style of a redistributor's processor-sleep handshake: software (or the
cluster's power controller) writes SLEEP = 1 before the cluster powers down and waits for ASLEEP
= 1; it may then stop the cluster's clock and power. While ASLEEP, an interrupt deliverable to
any of the cluster's harts (meip, seip, or a guest line whose hgeie bit is set) raises
``wake_req_o[c]``; an interrupt already deliverable when ASLEEP rises raises it at once. After each completed four-phase
handshake a new request follows while the condition holds, so an interrupt after a wake whose
cluster went down again is signalled too. After power-up, software writes SLEEP = 0; ASLEEP falls
when the crossings have left reset, which needs the cluster's hart clock: a cluster whose SLEEP is
cleared while it is still down stays ASLEEP, and its first deliverable interrupt wakes it. A
fabric reset keeps SLEEP, ASLEEP and the wake state: after it and software's re-initialisation,
the first interrupt deliverable to a hart of a sleeping cluster wakes it. The wake pair's
four-phase rule, the repeated-wake rule and the latency budget are in the power controller's unit
page.

Interpretations
===============

Decided for this project; binding on the RTL, the reference model and the tests. Items 1 to 13
were decided with the architecture; items marked "(added)" were added with this register
specification.

#. Ownership. Every source has exactly one owner domain, the end of its delegation chain; at
   reset all sources belong to the root, inactive. In any non-owning domain the source's
   sourcecfg reads zero except in the domains that delegated it on the chain (which read D = 1
   and the child index); its setip, setie and in_clrip bits read zero and ignore writes, its
   target reads zero and ignores writes, and its setipnum, clripnum, setienum and clrienum writes
   are ignored.
#. Child index. In a domain with children, child index 0..(number of children - 1) names the
   children in increasing domain index. A write with D = 1 and a child index that names no child
   is ignored (the ratified text leaves an invalid child index to the implementation). In a
   domain with no children (a leaf domain) D is read-only zero and, as the ratified APLIC
   chapter says, a write with D = 1 leaves the whole register 0: the source becomes Inactive
   there (item 16: pending, enable and target cleared); a write with D = 0 is taken with SM =
   bits 2:0. Reserved SM values 2 and 3 are written as Inactive (0).
#. Delegation and mode changes. A delegation change (D set or cleared, or a different child)
   resets the source in its new owner: SM Inactive (or, when the delegating domain takes the
   source back with D = 0, the SM written), pending 0, enable 0, target 0. An SM change of an
   owned source clears its pending bit; the source's edge detector restarts from the current
   input (no edge is seen from the mode change itself); for level modes the pending rules apply
   from the new mode on.
#. Rectified input: the synchronized input, inverted for Edge0 and Level0, zero for Inactive and
   Detached. in_clrip reads return the rectified inputs of the domain's active sources.
#. Pending rules. Detached: set by setip/setipnum writes; cleared by in_clrip/clripnum writes or
   by sending (MSI mode) or claiming (direct mode). Edge1/Edge0: set by a rising rectified edge
   or by setip/setipnum writes; cleared by in_clrip/clripnum writes or by sending or claiming.
   Level1/Level0 in MSI mode: set when the rectified input rises from 0 to 1; also set by a
   setip/setipnum write, but only while the rectified input is high; cleared when the rectified
   input falls to 0, when the MSI is sent, or by an in_clrip/clripnum write. After sending, a
   still-high level source does not become pending again by itself: software re-pends it with
   setipnum (the AIA's recommended handling of level-sensitive sources in MSI mode).
   Level1/Level0 in direct mode, as the ratified APLIC chapter gives it: the pending bit is the
   rectified input; setip/setipnum writes, in_clrip/clripnum writes and claims do not change
   it (a claimed level source whose input is still high stays pending and is claimed again).
   A set, an edge or a re-pend in the same cycle as a clear, a claim or a send wins (the event
   is the newer one).
#. Inactive sources: pending and enable read zero and ignore writes; target reads zero and
   ignores writes.
#. Target. MSI mode: Guest Index read-only zero in machine-level domains, 6 bits stored in
   supervisor-level domains; EIID 11 bits stored. Direct mode: IPRIO WARL with IprioBits bits
   implemented (the higher bits read zero), a value whose implemented bits are 0 read and used
   as 1. One value is stored, under the format of the DM at the time of the write (in direct
   mode bits 7:0 as written, 0 as 1); reads show it in the format of the current DM (section
   "target[i]"), and in direct mode the IDCs use the IPRIO that a read shows. The ratified text
   does not say what a target holds after DM changes; this is the choice made here.
#. msiaddrcfg: only the root holds the four registers (reset zero, unlocked), in either
   delivery mode. When L (mmsiaddrcfgh bit 31) is set, all four are read-only until reset.
   Supervisor-level child domains do not have them: all four read zero and ignore writes.
#. MSI address: the AIA formula (section "MSI address") with the root's fields; a
   machine-level domain uses the machine PPN and LHXS, a supervisor-level domain the supervisor
   PPN and LHXS with the guest index; HHXS, HHXW and LHXW always come from mmsiaddrcfgh. The
   target register's Hart Index and Guest Index are WARL and stored as written (items 7 and 18);
   the restriction to the values the formula can carry is applied when the MSI is formed, not
   when the register is written: a hart index with a set bit at or above LHXW + HHXW, or, in a
   supervisor-level domain, a guest index not below 2^sLHXS, is refused (item 10), never masked.
   Masking would turn guest 5 into guest 1 or hart 2 into hart 0, a misroute. Fields that overlap
   one another or the base PPN (for example sLHXS smaller than the guest field the platform
   needs) are software's configuration: the address is the OR of the formula, decoded as any
   address, so the route check still confines it to files the domain may reach.
#. Route check and masking. An MSI is sent only if its target fits the address formula (item 9)
   and, when its address falls in the block's IMSIC aperture (either region, holes included),
   it names a file the domain may reach: a hart in the domain's hart set (``DomainHarts``), a
   machine file for a machine-level domain, a supervisor or guest file for a supervisor-level
   domain, not a hole, and EIID 1..NumIds, and that file is the one the target register names
   in the block's own layout: the hart whose hart number equals the target's Hart Index, and its
   machine file (machine-level domain) or the file of the target's Guest Index, 0 being the
   supervisor file (supervisor-level domain). The block's own layout is its aperture's (section
   "IMSIC aperture": LHXW = HartIdxBits, HHXW = GroupBits, HHXS = GroupShift, mLHXS 0, sLHXS =
   the guest bits of a page); a domain's msiaddrcfg that differs from it (for example sLHXS 0,
   or an sLHXS above the guest bits, or another LHXW) can make the formula's address name
   another hart's or guest's file, and such a message is refused, never delivered there.
   External addresses keep the formula. An aperture address is never sent to another file
   and never leaves through the AXI MSI master. Otherwise the source stays pending and is masked
   from delivery until its sourcecfg or target, or its domain's domaincfg or msiaddrcfg, is
   written, and the refusal is counted in routeerrcount and recorded in routeerrlast of the
   control and status page. Addresses outside the aperture go to the AXI MSI master (external),
   with data = EIID, whatever the hart index and guest index (they may name harts and guests
   beyond the block's own files).
#. Commit point, in-flight rules and genmsi: as the architecture specification's section
   "APLIC-to-file message path" says. genmsi is a register of MSI delivery mode: while DM = 0 it
   reads zero and ignores writes (the ratified text places genmsi with MSI delivery; a domain
   in direct mode is treated as one without it). With DM = 1, writes are ignored while Busy is
   set; a write sets Busy and sends one MSI with the written hart index and EIID (guest index
   0) through the domain's address formation; Busy clears when that MSI and every MSI of the
   domain issued before it have committed, also if DM was written to 0 in between. genmsi
   reads return hart index, Busy and EIID.
#. setipnum_be and domaincfg.BE: setipnum_be takes the byte-swapped value (big-endian), under
   the sizes and strobes of section "setip, setipnum, in_clrip, clripnum". domaincfg.BE is
   read-only zero, which the ratified text permits: the domain's registers and its MSIs are
   little-endian.
#. After reset every interrupt file and every target reads zero; eidelivery 0, eithreshold 0,
   hgeie 0 (eidelivery 0 also in the M and S files of the IDC harts: the ratified IMSIC chapter
   makes 0x40000000 an optional value and, as read here, requires no file to start in it, so a
   direct-mode domain reaches a hart only after software writes 0x40000000 into that hart's M
   or S file; the integration guide, section "Direct-mode hand-off", names the step); domaincfg 0x8000_0000 in a domain that can run in direct mode and 0x8000_0004 in one
   that cannot (DM read-only 1).
#. (added) Burst type and holes. Decoding comes first: a hole of the aperture or an address
   outside every configured APLIC domain and the control and status page answers DECERR
   whatever the burst type. SLVERR answers WRAP and FIXED bursts (of any length, a single beat
   too) and the reserved burst encoding 3 to addresses that map to registers. Each beat of a burst is decoded by its own address and the
   write response is the most severe over the beats (DECERR over SLVERR over OKAY); beats that
   map to registers take effect. AXI keeps a burst inside one 4 KiB page, so in practice all
   beats agree; at the APLIC slave an INCR beat past the start address's 4 KiB page answers
   SLVERR and has no effect, whatever its address (the slave adds beat offsets within the
   page). AxLOCK, AxCACHE, AxPROT and AxQOS are ignored; an exclusive access is handled as
   a normal one and answers OKAY (exclusive failure), never EXOKAY.
#. (added) A sourcecfg write that changes neither the delegation nor the SM (the same value
   again, after the rules of items 2 and 3) changes no state; only the route-check mask of the
   source is lifted. A write with D = 1 naming the child the source is already delegated to is
   no delegation change.
#. (added) A source that becomes Inactive by an SM change has its pending bit, its enable bit and
   its target cleared (item 6: they read zero; they do not reappear when the source is made
   active again). Other SM changes keep the enable bit and the target.
#. (added) A write with D = 1 stores only D and the child index; the delegating domain's
   sourcecfg then reads ``0x400 | child index``. Bits of sourcecfg other than D, the child index
   and SM read zero.
#. (added) Target Hart Index: all 14 bits are stored as written; the register does not restrict
   it to the domain's harts. In MSI mode the route check rejects a hart outside the domain's
   hart set; in direct mode a source whose Hart Index is not one of the domain's IDC harts is
   never eligible for an IDC and stays pending.
#. (added) genmsi and the route check: a genmsi MSI that fails the route check (or does not fit
   the formula) is dropped (it has no pending bit to hold) and counted as a refusal; Busy then
   clears as for a sent MSI. genmsi does not depend on IE.
   External MSIs (address outside the aperture) are sent whatever their EIID, with the data
   equal to the EIID zero-extended to 32 bits. In the untimed reference model Busy reads zero,
   since every MSI is committed at once; tests write genmsi only after reading Busy = 0.
#. (added) An internal MSI is applied to the file as a seteipnum_le write of the EIID would be.
#. (added) In direct mode the pending bit of a level source follows the rectified input at all
   times, including right after DM is written to 0 or the source's mode is changed. When DM is
   written to 1 the pending bit keeps its value and the MSI-mode rules apply from then on.
#. (added) A machine-level child domain (no shipped configuration has one) reads the root's four
   msiaddrcfg registers with L read as 1 and ignores writes to them.
#. (added) CSR port. hgeip and hgeie ignore ``priv`` and ``vgein``; the ``priv`` encoding 3
   answers ``error`` for Ireg and Topei. An access that answers ``error`` returns ``rdata`` 0. eidelivery and
   eithreshold are zero-extended to XLEN. With HartXlen 32, hgeie and hgeip hold guests 1..31
   at most.
#. (added) IDC area. The structures of the domain's IDC harts are the IDC unit's registers, in
   either delivery mode (section "Interrupt delivery controllers (IDC)"); every other word of
   the area reads zero and ignores writes (OKAY). A domain without IDC harts has DM read-only
   1 and no IDC structure.
#. (added) Delivery-mode switch (a domaincfg write that changes DM, taken at the end of its
   cycle, with the ``dom_cfg_wr`` pulse of the architecture specification). MSI to direct: a
   message between the notifier's scan and its commit is cancelled (the source stays pending);
   a message already committed is delivered and its pending bit was cleared at the commit;
   no message is sent after the switch. Edge and detached sources keep their pending bits; level
   sources follow their rectified inputs from the switch on; every pending, enabled source whose
   target names an IDC hart of the domain becomes eligible for that IDC, whose topi takes it
   into account after the IDC's rescan (the IDC unit page gives the latency). Direct to MSI:
   the sources leave the IDCs' eligibility at the switch, so each IDC's topi falls to 0 (or to
   another domain's source) after its rescan; every pending bit is kept, and pending, enabled
   sources are sent as MSIs by the MSI-mode rules with their targets read in the MSI format. A
   claimi read answered before the switch has cleared its edge or detached source, so that
   source is not also sent as an MSI. Enables, targets and source modes are not changed by a
   switch.
#. (added) IDC claims. A claim (a claimi read that returned source i) clears the pending bit of
   an edge or detached source i as in_clrip would; for a level source in direct mode it has no
   effect on the pending bit, which follows the input. A claim is applied in the cycle of the
   claimi response, whatever the domain's DM is in that cycle: a claim in the cycle of a switch
   to MSI mode clears a level source as in_clrip would.
#. (added) Re-pend. An external message of source i sent by domain d that ends undelivered
   (answered SLVERR or DECERR, or retired after a B time-out, item on msitimeout) re-pends
   source i only if neither source i nor domain d was configured after the message was issued:
   no sourcecfg or target write of i and no domaincfg or msiaddrcfg write of d whose
   configuration pulse (architecture specification, section "APLIC to notifier") comes after
   the issue cycle and up to the cycle in which the notifier learns of the end (one cycle after
   the B handshake, or the time-out report), the cycle before the re-pend (the notifier keeps a
   stale flag per external entry). The re-pend names the source and d, and the APLIC applies it only while d
   still owns source i and is in MSI delivery mode, by the rule of a setipnum write of d: edge
   and detached sources become pending; a level source only while its rectified input is high;
   an inactive source is not changed. A re-pend therefore never reaches a source owned by
   another domain, and never turns one domain's failed message into another domain's (or
   another privilege level's) interrupt: a source re-delegated, switched to direct mode or
   reconfigured while its write was outstanding is left as the new configuration made it. A
   configuration write whose pulse comes in the cycle of the re-pend is ordered after it (an SM
   or delegation change then clears the pending bit again).
#. (added) External MSI write errors. An external MSI write answered SLVERR or DECERR is not
   lost: the block records it in the control and status page (msierrstatus with V, RESP, SRC,
   DOM, GENMSI; msierraddrlo/hi; msierrcount) and, under the re-pend rule above, sets the
   source's pending bit again and masks the source from delivery until its sourcecfg or
   target, or the domaincfg or msiaddrcfg of any domain, is written. A stale end (the source or
   its domain configured after the issue) is recorded only: it neither re-pends nor masks, so
   the new owner's or the new configuration's interrupts are delivered at once. Software sees
   the record and the pending bit in setip; it recovers by correcting the target (or the
   external target's state) and writing the source's target or sourcecfg, after which the MSI
   is sent again once; clearing V in msierrstatus re-arms the record. A failed genmsi is
   recorded (GENMSI set) and not retried; Busy clears as for a sent MSI.
#. (added) The AXI MSI master sends every MSI write with the AWPROT, AWCACHE and AWQOS of
   msiaxattr as they were when it took the message. The reset values (MsiAwProt 0b010:
   unprivileged, non-secure, data; MsiAwCache 0b0000: device non-bufferable, so the B comes from
   the endpoint; MsiAwQos 0) are safe for a non-secure interrupt target; a secure target needs
   software to write AWPROT[1] = 0.
#. (added) Route refusals are counted whatever their kind: a target that does not fit the address
   formula (item 9), an aperture hole, a hart outside the domain's hart set, a file of the other
   level, an EIID 0 or above NumIds for an aperture address, an aperture address that names
   another file than the target's Hart Index and Guest Index (item 10). Each adds one to
   routeerrcount and is recorded in routeerrlast; a genmsi refusal records SRC 0 with GENMSI 1.
   A refused source is held (item 10) and not checked again until a write releases it, so one
   refusal of a held source counts once.
#. (added) An IDC of a domain in MSI delivery mode (DM = 1) has no eligible source: topi and
   claimi read 0, and the IDC adds nothing to its hart's line, with iforce 1 too. Its registers
   still read and write, and take effect when DM returns to 0.
#. (added) msitimeout counts fabric cycles from the AXI MSI master's acceptance of the message
   (at or before its AW valid). A write whose B has not come by then is retired: it is recorded
   (TO 1, RESP 0, counted in msierrcount), its source is re-pended and masked by the rules of
   the two items above (not when stale), and its write slot is free again, so external delivery
   goes on without a reset. The write's AXI ID stays out of use until its late B arrives; the
   late B is consumed without a record, whatever its response, and never completes a later
   write. Each write slot has two AXI IDs (the AXI MSI master unit page), so a slot whose two
   IDs are both held by retired writes takes no message until one of their late Bs arrives;
   while every slot is so blocked (at most 2 * AxiMstOutstanding retired writes whose B never
   comes: 16 at tensor-array, 4 at bring-up) the master starts no new write, external messages
   wait (their sources stay pending and deferred, and a genmsi waits in its domain's register),
   and internal delivery is not affected. Each retired write was recorded when it retired.
#. (added) msierrstatus: only a write with bit 0 (V) set clears the record (V, OVF and the
   fields); other written bits are ignored. msierrcount counts every recorded error and timeout,
   also one that came while V was set (which sets OVF and is not recorded).
