=========
Registers
=========

The companion blocks' register bus (``cmn_pkg``): byte addresses of 12
bits, 32-bit words, bits 1:0 of the address ignored; always ready; the
response comes in the cycle after its request. A write changes its
register at the end of the request cycle; byte strobes merge into the
current value (``cmn_pkg::apply_strobes``) before any clamp. Reserved
bits read 0 and ignore writes. Read data is 0 for writes and errors.

Access: RW read and write; RO read only; W write only, reads 0; W1C
sticky, writing 1 clears (a set in the same cycle wins).

Bus errors
==========

The response carries ``error`` and nothing changes when:

- the address is unmapped: 0x038 to 0x0FC, a channel block of a channel
  at or above ``CFG.num_ch``, 0x200 and above;
- a write goes to a read-only register (ID, COUNT, PERIOD_ACT, TZ_STATE,
  CMP_ACT, OUT_STATE), whatever its strobes.

The block has no key and no locked field: the global update lock
(``CTRL.LOCK``) holds the active registers, not the bus. A write with no
strobe set to a writable register changes nothing (but the SOCA and SOCB
counter clear) and is not an error.

Global registers
================

====== ========== ====== ==========================================================
offset name       access fields (bits: name, reset)
====== ========== ====== ==========================================================
0x000  ID         RO     31:16 ``0x5057``; 15:12 ``CFG.num_trip``; 11:8 ``CFG.num_ch``;
                         7:0 version ``0x01``
0x004  CTRL       RW     0 EN (0); 1 MODE: 0 up, 1 up-down (0); 2 LOCK (0);
                         3 PRD_IMM (0); 4 PHSEN (0); 5 PHSDIR: 0 up, 1 down (0);
                         6 OE (0); 9:8 SYNCO_SEL (0); 23:16 PRESCALE (0)
0x008  PERIOD     RW     15:0 period shadow (0)
0x00C  PHASE      RW     15:0 phase load value (0)
0x010  COUNT      RO     15:0 ``cnt``; 16 ``dir`` (1 = down)
0x014  PERIOD_ACT RO     15:0 active period ``prd``
0x018  CMD        W      0 SWSYNC; 1 FRC_OST; 2 FRC_CBC
0x01C  STATUS     W1C    0 ZERO; 1 PERIOD; 2 OST (the one-shot trip latch); 3 CBC;
                         4 SOCA; 5 SOCB; 8+ch ILK (interlock suppressed a request);
                         16+i TRIP (filtered hit on trip input i); all 0
0x020  IRQ_EN     RW     same bits as STATUS (0)
0x024  TZ_SEL     RW     7:0 OST_EN (``CFG.trip_ost_en``); 15:8 CBC_EN
                         (``CFG.trip_cbc_en``); 23:16 ASYNC_EN (``CFG.trip_async_en``);
                         bit i of each for trip input i; the OST_EN and ASYNC_EN
                         bits of ``CFG.trip_lock`` inputs read 1 from reset on
0x028  TZ_FILT    RW     7:0 F, the filter length in clocks (0)
0x02C  TZ_STATE   RO     0 ``ost``; 1 ``cbc``; 2 ``trip``; 15:8 ``s`` (synchronized
                         inputs); 23:16 ``hit``
0x030  SOCA       RW     15:0 VAL (0); 17:16 DIR: 0 off, 1 up, 2 down, 3 either (0);
                         23:20 N, a pulse every N + 1 matches (0)
0x034  SOCB       RW     as SOCA
====== ========== ====== ==========================================================

Fields and bits of channels at or above ``CFG.num_ch`` and of trip inputs
at or above ``CFG.num_trip`` are reserved: they read 0, whatever their
reset value.

Side effects:

- CMD: SWSYNC makes a sync event in the next cycle; FRC_OST and FRC_CBC
  set the one-shot or cycle-by-cycle latch at the end of the write cycle
  (and ``STATUS.CBC`` for FRC_CBC).
- STATUS: writing 1 to OST releases the one-shot trip (unless a one-shot
  hit is present in that cycle).
- SOCA, SOCB: any write, even one with no strobe set, clears that
  output's event counter.
- TZ_SEL: a write is stored OR ``CFG.trip_lock`` in the OST_EN and
  ASYNC_EN fields, so a locked input's enables never clear (no error: the
  register clamps to its floor, as DB_DELAY does).
- PERIOD, CMPA, CMPB: write the shadow; with the immediate mode and LOCK
  clear the active register loads at the same edge.

Channel registers
=================

Channel ch (0 to ``CFG.num_ch`` - 1) at base ``0x100 + 0x20 * ch``.

====== ========== ====== ==========================================================
offset name       access fields (bits: name, reset)
====== ========== ====== ==========================================================
+0x00  CMPA       RW     15:0 compare A shadow (0)
+0x04  CMPB       RW     15:0 compare B shadow (0)
+0x08  CH_CTRL    RW     1:0 LOADA; 3:2 LOADB: 0 zero, 1 period, 2 both, 3 immediate;
                         4 DB_DUAL; 5 DB_INV; 6 DB_SRC: 0 A, 1 B; 9:8 TZ_HI;
                         11:10 TZ_LO: 0 off, 1 on, 2 hold, 3 off; all 0
+0x0C  AQ_A       RW     actions of output A, 2 bits each (0 none, 1 clear, 2 set,
                         3 toggle): 1:0 zero; 3:2 period; 5:4 CAU; 7:6 CAD;
                         9:8 CBU; 11:10 CBD; all 0
+0x10  AQ_B       RW     as AQ_A, for output B
+0x14  DB_DELAY   RW     9:0 RED; 25:16 FED; each stored as
                         max(written, ``CFG.min_dead``); reset ``CFG.min_dead``
+0x18  CMP_ACT    RO     15:0 active compare A; 31:16 active compare B
+0x1C  OUT_STATE  RO     0 ``aq_a``; 1 ``aq_b``; 2 dead band high; 3 dead band low;
                         4 ``hi`` output register; 5 ``lo`` output register
====== ========== ====== ==========================================================
