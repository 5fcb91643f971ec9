=========
Registers
=========

The companion blocks' register bus (``cmn_pkg``): byte addresses of 12
bits, 32-bit words, bits 1:0 of the address ignored; always ready; the
response (valid, read data, error) comes in the cycle after its request,
from the bus domain. Byte strobes merge into the register's current value
(``cmn_pkg::apply_strobes``) before the write mask and any clamp; for KEY
and CAUSE they merge into 0. Reserved bits read 0 and ignore writes. Read
data is 0 for writes and errors.

Access: RW read and write; RO read only; W write only, reads 0; W1C
sticky, writing 1 clears (a set in the same cycle wins); K keyed.

Where the registers live
========================

The watchdog-domain registers (CTRL, RELOAD, WINDOW, WARN, RESP, COUNT,
CAUSE and the snapshot bits of STATE) are read from the **mirror**, the
bus side's copy of the last snapshot (Architecture, Snapshot channel).
A write to CTRL, RELOAD, WINDOW, WARN, RESP, KEY or CAUSE is a
**command**: it is taken in its request cycle, crosses to the watchdog
domain and acts there 3 to 5 watchdog clocks later. Until the mirror
carries its effect, ``STATE.BUSY`` is 1 and a read returns the old value.
Software writes a watchdog-domain register, waits for BUSY = 0, then
writes the next one. CLKMON, STATUS and IRQ_EN are bus-domain registers
and act at once.

Mirror values read 0 from power-on until the first snapshot arrives
(``STATE.SNAP_VALID`` = 0, a few clocks of each domain); the mirror is
not cleared by the system reset.

Register map
============

====== ======== ====== ================================================================
offset name     access fields (bits: name, value after reset; the reset that sets it)
====== ======== ====== ================================================================
0x000  ID       RO     31:16 ``0x5744``; 15:8 0; 7:0 version ``0x01``
0x004  CTRL     RW,    0 EN: 1 enables the watchdog; it then stays 1 and locks the
                lock   configuration until power-on reset (0; POR). Writing 0 does
                       nothing
0x008  RELOAD   RW,    23:0 R, the counter's reload value (``CFG.reload_reset``; POR);
                lock   no floor: R = 0 keeps the reset request high until power-on
                       reset once enabled
0x00C  WINDOW   RW,    23:0 W: a service is valid only while the counter is at or
                lock   below W and above 0 (``CFG.window_reset``; POR)
0x010  WARN     RW,    23:0 A: early warning when the counter shows A; 0 = none
                lock   (``CFG.warn_reset``; POR)
0x014  RESP     RW,    15:0 L, the reset-request length in watchdog clocks, stored
                lock   as max(written, ``CFG.resp_len_min``) (``CFG.resp_len_reset``;
                       POR)
0x018  CLKMON   RW,    15:0 M, the watchdog-clock monitor's limit in bus clocks
                lock   (``CFG.clkmon_reset``; system reset)
0x01C  KEY      W      15:0 service key: ``0xC35A`` first key, ``0x5AC3`` second key;
                       31:16 ignored
0x020  COUNT    RO     23:0 the counter (first copy) as of the snapshot (reads 0
                       until the first snapshot; the counter itself resets to
                       ``CFG.reload_reset``; POR)
0x024  CAUSE    RO, K  reset cause, sticky, watchdog domain (0; POR): 0 EXPIRE
                       (counter reached 0); 1 EARLY (second key above W); 2 BADKEY
                       (wrong key value, wrong order or a repeated first key);
                       3 CMP (the two counter copies or the two enable copies
                       differed); 4 BCLK (bus clock
                       lost). Writing ``0xC1EA`` to bits 15:0 clears every bit
0x028  STATE    RO     0 EN; 1 BUSY; 2 SNAP_VALID; 3 WCLK_STOP; 4 RST_REQ;
                       5 KEY_FIRST; 6 BCLK_LOST (below)
0x02C  STATUS   W1C    0 WARN (early warning); 1 VIOL (violation); 2 WCLK
                       (watchdog-clock monitor fired); all 0; system reset
0x030  IRQ_EN   RW     same bits as STATUS (0; system reset)
====== ======== ====== ================================================================

Addresses 0x034 to 0xFFC are unmapped.

STATE bits:

============ ===================================================================
bit          meaning
============ ===================================================================
EN           ``mirror.en``: the watchdog is enabled, and therefore locked
BUSY         no snapshot since power-on, or a command not yet in the mirror, or
             the first two bus cycles after the system reset
SNAP_VALID   a snapshot arrived since power-on
WCLK_STOP    the watchdog-clock monitor's level: no snapshot for M bus clocks
RST_REQ      ``rst_req_o`` as of the snapshot
KEY_FIRST    the first key is accepted and the second awaited, as of the snapshot
BCLK_LOST    the watchdog side saw no bus acknowledge for ``CFG.bclk_timeout``
             watchdog clocks, as of the snapshot
============ ===================================================================

STATUS.WCLK is only a status bit and an interrupt: a stopped watchdog
clock resets nothing by itself. A system that must be reset when the
watchdog oscillator fails routes ``irq_o`` (with IRQ_EN.WCLK set) or a
poll of STATE.WCLK_STOP to a hardware reaction of its own.

The reset cause survives the system reset, and so does the configuration
in force (the watchdog keeps running, locked, through a system reset it
requested). After the system reset software reads CAUSE, then clears it
with the keyed write.

A request while the system reset (or the power-on reset) holds the bus
registers gets no response and changes no bus register. It sends no
command either, except in the first two bus cycles of a system reset
(Architecture, Resets: the command channel sees the system reset through
a synchronizer); in the first two cycles after the registers leave the
system reset, BUSY reads 1.

Bus errors
==========

The response carries ``error`` when any of these holds; the first four
also mean nothing changes and nothing is sent:

1. the address is unmapped (0x034 and above);
2. a write to a read-only register (ID, COUNT, STATE), whatever its
   strobes;
3. a write to a locked register (CTRL, RELOAD, WINDOW, WARN, RESP,
   CLKMON) while locked (``mirror.en`` = 1, or no snapshot yet) or while
   ``STATE.BUSY`` = 1 (a command in flight may be the one that locks);
4. a write to a watchdog-domain register (CTRL, RELOAD, WINDOW, WARN,
   RESP, KEY, CAUSE) while ``STATE.BUSY`` = 1;

otherwise a write with no strobe set changes nothing, sends nothing and is
not an error; and else:

5. KEY: a merged value (bits 15:0) other than the two service keys is a
   bad key: the response is an error **and the command is sent**, so the
   watchdog, if enabled, judges it a violation (BADKEY);
6. CAUSE: a merged value other than ``0xC1EA`` in bits 15:0 (bits 31:16
   are ignored) is an error and nothing is sent.

The order of the keys is judged in the watchdog domain, later than the
response can tell: a wrong order or a repeated first key answers without
error and shows as the violation (CAUSE.BADKEY, STATUS.VIOL,
``rst_req_o``). Keys written while disabled are taken and ignored.

Side effects
============

- CTRL, RELOAD, WINDOW, WARN, RESP: a command with the merged value
  (current mirror value, strobes, write mask); it applies in the watchdog
  domain only while disabled.
- KEY: a command with the merged key (strobes over 0).
- CAUSE: with the clear key, a command that clears every cause bit in the
  watchdog domain (a violation in the same watchdog cycle still sets its
  bit).
- STATUS: the bits cleared are the written ones under their strobes
  (strobes over 0: ``wdata`` AND the strobed bytes, bits 2:0); a bit set
  again in the same cycle stays set. A write without the byte 0 strobe
  clears nothing.
- A CTRL write of EN = 0 while unlocked is sent like any other command
  (BUSY rises, the done toggle turns) and leaves ``en_q`` at 0.
- Reads return the state of the request cycle (the mirror, CLKMON,
  STATUS, IRQ_EN as registered then; STATE's BUSY and WCLK_STOP as the
  levels of that cycle), answered in the next cycle.
- CLKMON: a new M applies from the next cycle; M below the monitor's
  current count sets WCLK_STOP at once; M = 0 keeps WCLK_STOP high.
