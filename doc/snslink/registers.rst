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
sticky, writing 1 clears (a set in the same cycle wins); L locked while a
frame owns the configuration.

Byte strobes apply to commands and clears as to data: a bit of CMD or
STATUS acts only when its byte's strobe is set and the bit is written 1
(the acting bits are ``apply_strobes(0, wdata, wstrb)``); so CMD.START
needs ``wstrb[0]``, the LINK_FAULT clear ``wstrb[0]`` and ``wdata[7]``,
the TRIG_MISS clear ``wstrb[1]`` and ``wdata[8]``.

Bus errors
==========

The response carries ``error`` and nothing changes (no register, no
command, no snapshot) when:

- the address is unmapped: 0x068, 0x06C, and 0x080 and above;
- a write goes to a read-only register (ID, STATE, RES_STAT, RES_DATA_LO,
  RES_DATA_HI, RES_CRC), whatever its strobes;
- a write goes to a locked register (access L) in a cycle with
  ``STATE.BUSY = 1`` or in the cycle a trigger is accepted, whatever its
  strobes.

There is no key. A write with no strobe set to a writable, unlocked
register changes nothing and is not an error. Reads are never locked.

Map
===

====== ============== ====== ===============================================================
offset name           access fields (bits: name, reset)
====== ============== ====== ===============================================================
0x000  ID             RO     31:16 ``0x534C``; 15:8 0; 7:0 version ``0x01``
0x004  CTRL           RW     0 EN (0); 2:1 TRIG_SRC: 0 single shot only, 1 periodic,
                             2 external, 3 single shot only (0)
0x008  CMD            W      0 START: a single-shot trigger in the next cycle
0x00C  STATUS         W1C    0 DONE; 1 OK; 2 CRC_ERR; 3 TIMEOUT; 4 STUCK; 5 SENS_ERR;
                             6 SENS_WARN; 7 LINK_FAULT (the link-fault flop); 8 TRIG_MISS;
                             all 0
0x010  IRQ_EN         RW     same bits as STATUS (0)
0x014  STATE          RO     0 BUSY (not ready); 1 LINK_FAULT; 15:8 ERR_CNT, the
                             consecutive bad frames
0x018  PERIOD         RW     23:0 periodic trigger period: a tick every PERIOD + 1 clocks (0)
0x01C  MISS_CNT       RW     15:0 missed triggers, saturating; a write with a strobe loads
                             the merged value (a miss in that cycle is not counted); a
                             write with no strobe changes nothing (0)
0x020  FORMAT         RW L   0 CPOL; 1 CPHA; 2 START_EN; 3 START_POL; 4 CRC_EN;
                             5 TXCRC_EN; 6 STUCK_EN; 7 ERR_POL; 8 WARN_POL; all 0
0x024  SCK            RW L   7:0 SCK_DIV: H = SCK_DIV + 2; stored as at least
                             ``CFG.sck_div_min`` (``CFG.sck_div_reset``)
0x028  CS_TIME        RW L   7:0 SETUP (SU = SETUP + 1); 15:8 HOLD (HO = HOLD + 1);
                             23:16 GAP (GP = GAP + 1); all 0
0x02C  FRAME          RW L   6:0 RX_LEN N, stored clamped to 8 .. 64 (32); 13:8 TX_LEN NT,
                             stored as at most 32 (0); 23:16 START_TMO (WS = START_TMO + 1)
                             (0); 28:24 COMP D (0)
0x030  TX_CMD         RW     31:0 command word, sent from bit TX_LEN - 1 down (0)
0x034  CRC_CFG        RW L   4:0 WIDTH W, stored clamped to 3 .. 16 (6); 8 REFOUT (0);
                             9 FIELD_LSB (0); 21:16 CRC_POS (0); 29:24 CRC_SKIP (0)
0x038  CRC_POLY       RW L   15:0 polynomial without the x^W term (``0x0003``)
0x03C  CRC_INIT       RW L   15:0 initial value (0)
0x040  CRC_XOROUT     RW L   15:0 final XOR (``0x003F``)
0x044  TXCRC_CFG      RW L   4:0 WIDTH WT, clamped to 3 .. 16 (4); 8 REFOUT (0);
                             9 FIELD_LSB: sent LSB first (0)
0x048  TXCRC_POLY     RW L   15:0 (``0x0003``)
0x04C  TXCRC_INIT     RW L   15:0 (0)
0x050  TXCRC_XOROUT   RW L   15:0 (0)
0x054  ERR_MASK_LO    RW L   31:0 sensor error bits, ``DATA[31:0]`` positions (0)
0x058  ERR_MASK_HI    RW L   31:0 ``DATA[63:32]`` positions (0)
0x05C  WARN_MASK_LO   RW L   31:0 sensor warning bits (0)
0x060  WARN_MASK_HI   RW L   31:0 (0)
0x064  ERR_THR        RW L   7:0 consecutive bad frames that raise the link fault; stored
                             clamped to 1 .. ``CFG.err_thr_max`` (``CFG.err_thr_reset``)
0x070  RES_STAT       RO     15:0 COUNT; 16 NEW; 17 OK; 18 CRC_ERR; 19 TIMEOUT;
                             20 STUCK_HI; 21 STUCK_LO; 22 SENS_ERR; 23 SENS_WARN: the
                             latest result; a read also copies it to the snapshot
0x074  RES_DATA_LO    RO     31:0 snapshot ``DATA[31:0]``
0x078  RES_DATA_HI    RO     31:0 snapshot ``DATA[63:32]``
0x07C  RES_CRC        RO     15:0 snapshot computed CRC; 31:16 snapshot COUNT (the frame
                             the snapshot belongs to)
====== ============== ====== ===============================================================

Before any frame the latest result and the snapshot are 0.

Side effects
============

- CMD: START makes a trigger event in the next cycle (accepted or missed
  there, dropped if ``CTRL.EN`` is 0 then).
- STATUS: writing 1 to LINK_FAULT clears the link fault and the
  consecutive-error counter (Architecture, Consecutive errors).
- RES_STAT: a read (not an error) copies the latest result to the
  snapshot at the end of the cycle and clears NEW (Architecture,
  Results).
- CTRL: setting EN with TRIG_SRC = 1 starts the periodic timer from 0 in
  the next cycle; clearing EN or changing TRIG_SRC away from 1 holds it
  at 0. A running frame is never cut.
- Clamped fields read back the stored value.
- FORMAT.CPOL: the SCK pin follows it one cycle after the register, also
  when a trigger is accepted in the next cycle, so the idle level could
  change at the very edge at which CS falls. Change CPOL (and CPHA) with
  ``CTRL.EN`` = 0 and let at least SU clocks pass before the next
  trigger: sensors that take their mode or count an edge at the CS fall
  then see a clean idle level.
- FRAME.START_TMO: in start-bit mode the start bit can be in samples 1 to
  START_TMO (an acknowledge must come first); START_TMO = 0 leaves no
  such sample, so every frame times out. Program it to at least 1 in
  start-bit mode.

Reading a multi-word result
===========================

::

  read RES_STAT      -> count, NEW, flags of the latest frame; snapshot taken
  read RES_DATA_LO   -> DATA[31:0]  of that frame
  read RES_DATA_HI   -> DATA[63:32] of that frame
  read RES_CRC       -> its computed CRC and, in 31:16, the snapshot's COUNT

The words always belong to the frame whose count RES_STAT returned, so a
frame ending between the reads never tears the value. A second reader
that reads RES_STAT between one reader's RES_STAT and its data words
(an interrupt handler, a second bus master) moves the snapshot; the COUNT
in RES_CRC, read last, shows it: equal to RES_STAT's COUNT, the words are
one frame's. Best, one software context owns the sequence. COUNT wraps
from 0xFFFF to 0; RES_STAT.NEW, not COUNT = 0, tells whether a result has
come since the last snapshot. Logic beside the
block needs none of this: ``res_o`` changes in one edge.
