=========
Registers
=========

Bus
===

The register bus is ``cmn_pkg``'s: request ``{valid, write, addr[11:0],
wdata[31:0], wstrb[3:0]}``, response ``{valid, rdata[31:0], error}``.
The block is always ready. A request in cycle r is answered in cycle
r + 1 (``rsp.valid`` high for one cycle per request; back-to-back
requests get back-to-back responses). Address bits 1:0 are ignored; the
word offset is ``addr[11:2]``.

* Read: ``rdata`` is the register's value in cycle r (before any write of
  that cycle); ``error`` 0. A read has no side effect (STATUS is not
  cleared by a read).
* Write: the enabled bytes (``wstrb``) are merged into the register's
  value of cycle r and the result is written at edge r; ``rdata`` is 0.
  Bytes not enabled keep their value; ``wstrb`` 0 writes nothing, has no
  side effect (no POS load, no CMP_SHADOW write or transfer, no command,
  no status clear) and is not an error. Reserved bits read 0 and ignore
  writes.
* Error (``error`` 1, ``rdata`` 0, nothing written): an address outside
  the map (a read or a write), a write to a read-only register (whatever
  ``wstrb``), or a CTRL write whose merged MODE field is 6 or 7.

Map
===

====== ============ ====== =================================================
offset name         access content
====== ============ ====== =================================================
0x00   CTRL         RW     enables, modes, inversion, gating
0x04   FILT         RW     filter prescaler and depth
0x08   CMD          W      commands (reads 0)
0x0C   STATUS       W1C    sticky events
0x10   IRQ_EN       RW     interrupt enables, STATUS layout
0x14   POS          RW     position; a write loads it
0x18   MAX          RW     maximum position (wrap point)
0x1C   CMP          RO     active compare value
0x20   CMP_SHADOW   RW     compare shadow
0x24   CMP_PW       RW     compare pulse width
0x28   IDX_POS      RO     position at the last qualified index
0x2C   IDX_INFO     RO     index count, direction, seen
0x30   UT_PERIOD    RW     unit timer period
0x34   UT_POS       RO     position latched at the last unit timeout
0x38   UT_DELTA     RO     net counts of the last unit period
0x3C   CAP_CTRL     RW     capture prescalers
0x40   CAP          RO     captured edge period and its flags
0x44   STATE        RO     filtered levels, direction, compare pending
0x48   ID           RO     block identification, 0x5145_0100
====== ============ ====== =================================================

Offsets 0x4C to 0xFFC are unmapped.

Fields
======

CTRL (0x00), reset 0
--------------------

====== ========= ==============================================================
bits   field     meaning
====== ========= ==============================================================
0      EN        counting and index events on
3:1    MODE      decoder: 0 X4, 1 X2, 2 X1, 3 DIRCNT, 4 UP, 5 DOWN; 6, 7
                 reserved (the write is refused with an error)
5:4    RMODE     reset mode: 0 NEVER, 1 INDEX, 2 FIRST_INDEX, 3 MAX_WRAP
6      INV_A     invert A (before the swap)
7      INV_B     invert B
8      INV_Z     invert Z
9      SWAP      exchange A and B after inversion
10     GATE_EN   qualify the index with the A/B state
11     GATE_A    filtered A level of the qualifying state
12     GATE_B    filtered B level of the qualifying state
13     CMP_EN    compare on
14     CMP_SHD   compare writes go through the shadow (loaded at match)
15     UT_EN     unit timer on
16     CAP_EN    edge-period capture on
31:17  --        reserved
====== ========= ==============================================================

FILT (0x04)
-----------

====== ========= ============================ =====================================
bits   field     reset                        meaning
====== ========= ============================ =====================================
7:0    PRESC     ``CFG.filt_presc_reset``     P - 1: sample every PRESC + 1 clocks
11:8   DEPTH     ``CFG.filt_depth_reset`` - 1 N - 1: a level passes after DEPTH + 1
                                              samples; a write below
                                              ``CFG.filt_depth_min`` - 1 is stored
                                              as ``CFG.filt_depth_min`` - 1
31:12  --        0                            reserved
====== ========= ============================ =====================================

CMD (0x08), write-only, reads 0
-------------------------------

====== ========= ==============================================================
bits   field     effect of writing 1 (in an enabled byte)
====== ========= ==============================================================
0      ARM       clear IDX_INFO.COUNT and IDX_INFO.SEEN (re-arms FIRST_INDEX)
31:1   --        reserved, ignored
====== ========= ==============================================================

STATUS (0x0C), W1C, reset 0; IRQ_EN (0x10), RW, reset 0
-------------------------------------------------------

Bits 9:0: IDX, IDX_ERR, PHASE_ERR, OVF, UNF, CMP, UTO, CAP, CAP_OVF,
DIR_CHG (bit 0 first; events on the Architecture page). Bits 31:10
reserved. Writing 1 to a STATUS bit clears it, unless its event fires in
the same cycle.

POS (0x14), RW, reset 0
-----------------------

Read: the position. Write: a software load (Architecture, Software load);
the value shows in cycle r + 2, a read in cycle r + 1 still returns the
old position.

MAX (0x18), RW, reset ``CFG.max_reset``
---------------------------------------

The wrap point in the reset modes INDEX, FIRST_INDEX and MAX_WRAP.

CMP (0x1C), RO, reset 0; CMP_SHADOW (0x20), RW, reset 0
-------------------------------------------------------

CMP is the active compare value; CMP_SHADOW the shadow (Architecture,
Compare).

CMP_PW (0x24), RW, reset 0
--------------------------

Bits 15:0 WIDTH: ``cmp_o`` stays high WIDTH + 1 cycles. Bits 31:16
reserved.

IDX_POS (0x28), RO, reset 0
---------------------------

The position reached at the last qualified index (``through``).

IDX_INFO (0x2C), RO, reset 0
----------------------------

====== ========= ==============================================================
bits   field     meaning
====== ========= ==============================================================
15:0   COUNT     qualified indices since reset or CMD.ARM, modulo 2^16
16     DIR       direction at the last index (1 up)
17     SEEN      an index was seen since reset or CMD.ARM
31:18  --        reserved
====== ========= ==============================================================

UT_PERIOD (0x30), RW, reset ``CFG.ut_period_reset``
---------------------------------------------------

Unit timer period T in clocks (0 acts as 1).

UT_POS (0x34), UT_DELTA (0x38), RO, reset 0
-------------------------------------------

Latched at each unit timeout (Architecture, Unit timer). UT_DELTA is
two's complement.

CAP_CTRL (0x3C), RW, reset 0
----------------------------

====== ========= ==============================================================
bits   field     meaning
====== ========= ==============================================================
2:0    CLK_PS    k: the timer counts every 2^k clocks
7:3    --        reserved
11:8   EDGE_PS   m: a capture every 2^m counts
31:12  --        reserved
====== ========= ==============================================================

CAP (0x40), RO, reset 0
-----------------------

====== ========= ==============================================================
bits   field     meaning
====== ========= ==============================================================
15:0   PERIOD    ticks between the last two captures (saturates at 65,535)
16     OVF       the measurement saturated
17     DIR_CHG   the direction changed within the measurement
31:18  --        reserved
====== ========= ==============================================================

STATE (0x44), RO
----------------

====== ========= ==============================================================
bits   field     meaning
====== ========= ==============================================================
0      A         filtered A (after inversion and swap); reset ``CFG.pin_idle[0]``
1      B         filtered B; reset ``CFG.pin_idle[1]``
2      Z         filtered Z; reset ``CFG.pin_idle[2]``
3      DIR       direction of the last count (1 up); reset 1
4      CMP_PEND  a shadow value waits for the next match; reset 0
31:5   --        reserved
====== ========= ==============================================================

ID (0x48), RO
-------------

0x5145_0100: "QE" and version 1.0.
