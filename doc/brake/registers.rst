=========
Registers
=========

The companion blocks' register bus (``cmn_pkg``): byte addresses of 12
bits, 32-bit words, bits 1:0 of the address ignored; always ready; the
response comes in the cycle after its request. A write changes its
register at the end of the request cycle; byte strobes merge into the
current value (``cmn_pkg::apply_strobes``) before any clamp. Reserved
bits read 0 and ignore writes. Read data is the register's value in the
request cycle, and 0 for writes and errors.

Access: RW read and write; RO read only; W write only, reads 0; W1C
sticky, writing 1 clears (a set in the same cycle wins); L locked: a
write while ``CTRL.LOCK`` is 1 is an error and changes nothing.

Register map
============

====== =========== ====== ==========================================================
offset name        access fields (bits: name, reset)
====== =========== ====== ==========================================================
0x000  ID          RO     31:16 ``0x4252``; 7:0 version ``0x01``
0x004  CTRL        RW, L  0 LOCK (0): writing 1 sets it; it clears only by reset
0x008  STATUS      W1C    9:0 the cause record's bits (``cause_t``), each set in
                          every cycle its detection is 1; bit 0 POR set by reset
                          (reset ``0x001``)
0x00C  IRQ_EN      RW     9:0 as STATUS (0)
0x010  CAUSE       RO     9:0 ``cause_t`` of the first detection cycle since the
                          last clear (reset ``0x001``, POR)
0x014  STATE       RO     1:0 state of sequencer A; 3:2 state of sequencer B;
                          4 ``sw_a_o``; 5 ``sw_b_o``; 6 latch A; 7 latch B;
                          8 A's view of command A; 9 A's view of command B;
                          10 B's view of command A; 11 B's view of command B;
                          12 filtered feedback A; 13 filtered feedback B;
                          14 synchronized heartbeat; 15 LOCK
0x018  CLEAR       W      31:0 the key: a write of ``0x5AFE_B4A7`` with all four
                          strobes clears the fault latches (Restart interlock)
0x020  DISC_TIME   RW, L  27:0 discrepancy time tolerated, clocks
                          (``CFG.disc_reset``)
0x024  SETTLE_TIME RW, L  27:0 settle time of the feedback, clocks
                          (``CFG.settle_reset``)
0x028  PULLIN_TIME RW, L  27:0 pull-in time, clocks (``CFG.pullin_reset``)
0x02C  HOLD_STEP   RW, L  15:0 clocks per chop step; the chop period is 32 steps
                          (``CFG.step_reset``)
0x030  HOLD_DUTY   RW, L  5:0 on-steps per chop period (``CFG.duty_reset``)
0x034  TP_PERIOD   RW, L  27:0 test-pulse period, clocks (``CFG.tp_period_reset``)
0x038  TP_WIDTH    RW, L  27:0 test-pulse width, clocks (``CFG.tp_width_reset``)
0x03C  HB_TIMEOUT  RW, L  27:0 heartbeat time without a toggle tolerated, clocks
                          (``CFG.hb_reset``)
====== =========== ====== ==========================================================

Timing registers and clamps
===========================

The seven registers DISC_TIME to TP_WIDTH are held twice, one copy per
channel (``timing_t``). A write computes, for each copy separately,
``merge = apply_strobes(copy, wdata, wstrb)`` masked to the field's width
(bits above it are dropped), then ``copy' = clamp(merge, floor,
ceiling)`` with the CFG floor and ceiling of that field. A read returns
channel A's copy. The two copies are compared in every cycle; a
difference is the ``cfg`` detection. HB_TIMEOUT is held once (it feeds
only the heartbeat monitor) and is clamped the same way.

=========== ================== ===================
register    floor              ceiling
=========== ================== ===================
DISC_TIME   ``disc_min``       ``disc_max``
SETTLE_TIME ``settle_min``     ``settle_max``
PULLIN_TIME ``pullin_min``     ``pullin_max``
HOLD_STEP   ``step_min``       ``step_max``
HOLD_DUTY   ``duty_min``       ``duty_max``
TP_PERIOD   ``tp_period_min``  ``tp_period_max``
TP_WIDTH    ``tp_width_min``   ``tp_width_max``
HB_TIMEOUT  ``hb_min``         ``hb_max``
=========== ================== ===================

A write with no strobe set to an unlocked writable register stores the
clamped current value (no change) and is not an error.

Restart interlock
=================

A write to CLEAR is accepted when, in the request cycle, ``wdata`` is
``CLEAR_KEY``, ``wstrb`` is ``0xF`` and both channels' views show both
commands at engage (Architecture, rule 14). Then both latches and CAUSE
are 0 in the next cycle, unless a detection in the same cycle keeps them
set (and CAUSE then takes that cycle's detections). The clear is
accepted also with no fault latched. A switch turns on again only after
its channel's view next shows both commands at release.

Lock
====

Writing CTRL with bit 0 set sets LOCK; from the next cycle every write to
CTRL, DISC_TIME to TP_WIDTH and HB_TIMEOUT is an error and changes
nothing, until reset. STATUS, IRQ_EN and CLEAR stay writable. Writing
CTRL with bit 0 clear while unlocked changes nothing and is not an error.

Bus errors
==========

The response carries ``error`` (and rdata 0) and nothing changes when:

- the address is unmapped: 0x01C, 0x040 and above;
- a write goes to a read-only register (ID, CAUSE, STATE), whatever its
  strobes;
- a write goes to a locked register while LOCK is 1 (CTRL, DISC_TIME to
  TP_WIDTH, HB_TIMEOUT), whatever its strobes;
- a write to CLEAR has a value other than ``CLEAR_KEY`` or strobes other
  than ``0xF`` (bad key);
- a write to CLEAR with the right key while either view of either command
  is at release (clear refused by the interlock).

A read of CLEAR returns 0 and is not an error.

Status and interrupt
====================

``status' = (status and not w1c) or det``, where ``w1c`` is the bits
written as 1 under their byte strobes in an accepted STATUS write, and
``det`` the detections of the cycle (``brake_fault``'s ``det_o``, with
``latch``). Reset sets bit 0 (POR). The interrupt register is
``irq' = OR(status and IRQ_EN)`` and drives ``irq_o``.
