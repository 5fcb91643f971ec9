============
Architecture
============

Cycle c is the clock period that ends with rising edge c. An input "in
cycle c" is sampled at edge c; a register written at edge c shows its new
value in cycle c + 1. An "event in cycle c" is a one-cycle condition that
is computed from the registers of cycle c and acts at edge c.

Block diagram
=============

::

                 +------------------------------------------------------------+
   enc_a_i --+   | qei_input_cond       qei_filter x3       qei_decoder       |
   enc_b_i --+-->| cmn_sync (2 flops) -> A -> [N x P] -> Af -+-> count_up    |
   enc_z_i --+   | invert, swap A/B       B -> [N x P] -> Bf -+   count_dn    |
                 |                        Z -> [N x P] -> Zf -+   phase_err   |
                 |                                            |      |        |
                 |                        qei_index <---------+      v        |
                 |                        idx_evt, idx_reset --> qei_counter  |
                 |                        IDX_POS, IDX_INFO  <-- pos_through  |
                 |                                               pos, dir     |
                 |                                                 |          |
                 |           qei_compare <-------------------------+          |
   cmp_o  <------|           CMP, shadow, pulse                    |          |
                 |           qei_unit_timer <----------------------+ counts   |
                 |           UT_POS, UT_DELTA                      |          |
                 |           qei_capture <-------------------------+          |
                 |           CAP period, flags                                |
                 |                                                            |
   reg_req_i --->| qei_regs: decode, registers, STATUS (W1C), IRQ_EN, read    |
   reg_rsp_o <---|           mux, registered response                         |
   irq_o     <---|                                                            |
                 | cmn_rst_sync: rst_ni -> block reset                        |
                 +------------------------------------------------------------+

Units
=====

One module a file, in ``rtl/qei/``; ``qei.f`` lists the ``rtl/common/``
files first, then the package, the units and the top.

================ ==================================================================
unit             function
================ ==================================================================
qei_pkg          widths, register offsets and fields, decoder and reset-mode codes,
                 status bits, the CFG struct and its default
qei_input_cond   the two-flop synchronizer (``cmn_sync``) of A, B, Z, inversion of
                 each line and the A/B swap
qei_filter       glitch filter of one line: prescaler and depth; three instances
qei_decoder      quadrature x1/x2/x4, direction-count, up, down; phase error;
                 registered count pulses
qei_index        index qualification (gating), edge detect, index count, capture of
                 position and direction, index-position error, reset request
qei_counter      32-bit position: load, count, wrap, index reset; direction; overflow,
                 underflow and direction-change events
qei_compare      active compare register and shadow, match event, output pulse
qei_unit_timer   unit timer: period, position latch, position delta
qei_capture      edge-period capture timer: clock prescaler, edge prescaler,
                 saturation, flags
qei_regs         register bus decode, control registers, status and interrupt,
                 read mux, response
qei              top: reset synchronizer and wiring; parameters CFG, reg_req_t,
                 reg_rsp_t
================ ==================================================================

The pipeline from a pin to the position is fixed: two synchronizer flops,
the filter's output flop, the decoder's output flop and the position
flop. Every observable below is counted from it.

Input path
==========

Each line goes through the synchronizer first; inversion and swap are
applied to the synchronized levels (combinational, between the
synchronizer and the filter)::

   a_cond = (SWAP ? sync_b ^ INV_B : sync_a ^ INV_A)
   b_cond = (SWAP ? sync_a ^ INV_A : sync_b ^ INV_B)
   z_cond = sync_z ^ INV_Z

The inversion and swap bits are taken from CTRL of the same cycle. A
change of them is a step on the conditioned line and goes through the
filter like a pin edge: change them while CTRL.EN is 0.

The synchronizer resets to ``CFG.pin_idle`` (bit 0 A, bit 1 B, bit 2 Z)
and each filter output resets to the same bit of ``CFG.pin_idle``, so a
line that idles at its reset level produces no edge when reset ends.

Glitch filter
-------------

Parameters from FILT: the prescaler field PRESC gives P = PRESC + 1
clocks (1 to 256), the depth field DEPTH gives N = DEPTH + 1 samples (2
to 16; a write below ``CFG.filt_depth_min`` is clamped to it).

The filter of a line holds its output level ``out`` and two counters:
``pre`` (the clocks since the last sample) and ``smp`` (the samples that
differed from ``out``). It samples the conditioned level every P clocks,
with the sample clock restarted whenever the line returns to ``out``; a
new level passes after N samples in a row that differ from ``out``. Each
cycle, with ``x`` the conditioned level of the cycle::

   if x == out:           pre <= 0; smp <= 0
   else if pre >= PRESC:  pre <= 0
                          if smp >= DEPTH: out <= x; smp <= 0
                          else:            smp <= smp + 1
   else:                  pre <= pre + 1

So the output follows a level that has stood for exactly N x P cycles:
if ``x`` differs from ``out`` in cycles t to t + N x P - 1, ``out``
changes at edge t + N x P - 1 and shows the new level in cycle t + N x P.
A level that stands fewer than N x P cycles leaves ``out`` unchanged.
This is what lets the targets hold for every P: sampling on a free-running
prescaler would let a glitch of N x P - 1 clocks meet N sample points.
The ``>=`` compares keep the filter well defined when PRESC or DEPTH is
lowered while a counter is above the new value: the next cycle takes the
sample or passes the level.

With the synchronizer's two cycles, a pin level first sampled at edge c
(changed in cycle c) is on ``out`` from cycle c + 2 + N x P, as long as
it holds for N x P cycles. A, B and Z have equal delays, so their
relative timing is kept to the cycle. In the hardware a pin edge close
to a clock edge may be seen one cycle earlier or later (metastability
settles either way); the target's N x P + 2 allows for that.

Decoder
=======

The decoder compares the filtered A and B of cycle t with its own copy of
cycle t - 1 (``a_prev``, ``b_prev``, reset to ``CFG.pin_idle``) and
registers the result at edge t: ``count_up``, ``count_dn`` and
``phase_err`` are high in cycle t + 1. Each is forced low when CTRL.EN is
0 in cycle t; the copy of the previous levels is updated in every cycle,
so enabling never makes a count. At most one of the three is high.

Forward (up) is A leading B. In {A,B} the forward sequence is
00 -> 10 -> 11 -> 01 -> 00.

Quadrature modes (MODE = X4, X2, X1)
------------------------------------

========== ========== ========== ========== ========== ==========
{A,B} was  {A,B} is   X4         X2         X1         note
========== ========== ========== ========== ========== ==========
00         10         up         up         up         A rises, B 0
10         11         up         --         --         B rises, A 1
11         01         up         up         --         A falls, B 1
01         00         up         --         --         B falls, A 0
10         00         down       down       down       A falls, B 0
11         10         down       --         --         B falls, A 1
01         11         down       down       --         A rises, B 1
00         01         down       --         --         B rises, A 0
00 <-> 11  (any)      phase err  phase err  phase err  both changed
01 <-> 10  (any)      phase err  phase err  phase err  both changed
same       same       --         --         --
========== ========== ========== ========== ========== ==========

X1 counts only between states 00 and 10, in both directions, so a line
that chatters across that one edge counts up and down in turn and never
drifts. A phase error (both lines changed in one filtered cycle) makes
no count, leaves the direction as it was, sets STATUS.PHASE_ERR and
counts in none of the velocity units.

Counting modes (MODE = DIRCNT, UP, DOWN)
----------------------------------------

========== ================== ==========================================
mode       counts on          direction
========== ================== ==========================================
DIRCNT     A rising (0 -> 1)  up when B (of the same cycle) is 1, down
                              when 0
UP         A rising           up; B ignored
DOWN       A rising           down; B ignored
========== ================== ==========================================

These modes never report a phase error.

MODE codes 6 and 7 are reserved: a CTRL write that sets one is refused
with a bus error and changes nothing (Registers).

Position counter
================

The position ``pos`` is 32 bits, reset to 0. Its wrap point ``top`` is
MAX in the reset modes INDEX, FIRST_INDEX and MAX_WRAP, and 2^32 - 1 in
NEVER. In cycle t, with ``load_pend`` and ``load_value`` the registered
load of a POS write of cycle t - 1 (below), ``up`` and ``dn`` the
decoder's ``count_up`` and ``count_dn``::

   base    = load_pend ? load_value : pos
   through = up ? (base == top ? 0   : base + 1) :
             dn ? (base == 0   ? top : base - 1) : base
   pos    <= (idx_reset && !load_pend) ? 0 : through

``through`` is the position the counter would take without an index
reset; the index capture and the index-position error use it.

Events of cycle t (each sets its STATUS bit at edge t):

=========== ========================================================
event       condition in cycle t
=========== ========================================================
OVF         up and base == top (the count wrapped to 0)
UNF         dn and base == 0 (the count wrapped to top)
DIR_CHG     (up or dn) and the count's direction differs from ``dir``
=========== ========================================================

``dir`` (1 up, 0 down; reset 1) takes the direction of every count at
edge t. ``dir_next`` is the count's direction in a cycle with a count and
``dir`` otherwise.

The compare against ``top`` is an equality: if software sets MAX below
the current position, up-counts continue past MAX to 2^32 - 1 and wrap
to 0 with no OVF event; down-counts come back into range normally.

Reset modes (CTRL.RMODE)
------------------------

============ ==== ================================================================
mode         code ``idx_reset`` in a cycle with a qualified index event
============ ==== ================================================================
NEVER        0    never; the counter wraps at 2^32 - 1 (MAX is not used)
INDEX        1    always
FIRST_INDEX  2    only if no qualified index has been seen since reset or the
                  last CMD.ARM (``seen`` is 0)
MAX_WRAP     3    never; the counter wraps at MAX
============ ==== ================================================================

An index reset takes the position to 0 whatever the direction: moving
forward into the gating state the counter reaches 0, moving backward into
it from position 1 it reaches 0 as well, so a gated index marks one
position in both directions. A count of the same cycle is absorbed by the
reset (it is still seen by ``through``, by DIR_CHG, OVF and UNF, and by
the velocity units).

Software load
-------------

A write of POS in cycle r merges the written bytes into the position of
cycle r (``cmn_pkg::apply_strobes``) and registers the result as
``load_value``, with ``load_pend`` set, at edge r. In cycle r + 1 the
load is the ``base`` of the counter, so a count in cycle r + 1 applies on
top of the loaded value and is never lost; the position shows the loaded
value (plus that count) in cycle r + 2. A load wins over an index reset
in the same cycle. A count in cycle r (the write cycle) moves the old
position and is overwritten by the load. A read of POS in cycle r + 1
returns the old position.

Index
=====

The qualified index level in cycle t::

   qual = Zf && (!GATE_EN || (Af == GATE_A && Bf == GATE_B))

with the filtered lines and the CTRL bits of cycle t. ``qual`` is
registered every cycle (``qual_prev``, reset 0). The index event is the
rising edge of ``qual``, gated by CTRL.EN of cycle t and registered at
edge t: ``idx_evt`` is high in cycle t + 1, the same cycle as a count
made by the A/B edge that opened the gate. In cycle t + 1 (``idx_evt``
high):

=============== ================================================================
register        update at edge t + 1
=============== ================================================================
IDX_POS         ``through`` (the position reached at the index, before an index
                reset)
IDX_INFO.DIR    ``dir_next``
IDX_INFO.COUNT  + 1, modulo 2^16
IDX_INFO.SEEN   1
STATUS.IDX      1
STATUS.IDX_ERR  1 if SEEN was already 1, RMODE is not NEVER and ``through`` is
                neither 0 nor MAX
=============== ================================================================

``idx_reset`` (to the counter) is ``idx_evt`` and the reset-mode rule of
the table above, with RMODE and ``seen`` of cycle t + 1 (before this
index sets it); IDX_ERR uses RMODE and MAX of cycle t + 1 as well.

CMD.ARM written in cycle r clears COUNT and SEEN at edge r. An index
event of cycle r is processed with the old SEEN (its reset decision and
its IDX_ERR check) and takes its captures, but ARM wins for COUNT and
SEEN: both are 0 in cycle r + 1.

Compare
=======

Two 32-bit registers: the active compare value ``cmp`` (register CMP,
read-only) and the shadow (register CMP_SHADOW), both reset to 0, and a
pending flag (STATE.CMP_PEND, reset 0).

Match: ``eq = (pos == cmp)`` in cycle t, with ``eq_prev`` its registered
value (reset 0, held 0 while CTRL.CMP_EN is 0). The match event is
``CMP_EN && eq && !eq_prev``: the cycle in which the position (counted,
loaded or reset) or the compare value becomes equal, or the first enabled
cycle if they are already equal. A position that stays equal matches once.

A write of CMP_SHADOW in cycle r (bytes merged into the shadow) updates
the shadow at edge r, and:

* with CTRL.CMP_SHD 0, also ``cmp`` at edge r, and clears the pending
  flag;
* with CTRL.CMP_SHD 1, sets the pending flag; ``cmp`` keeps its value.

At a match event in cycle t with the pending flag set, ``cmp`` takes the
shadow of cycle t at edge t and the flag clears, unless a shadow write in
the same cycle sets it again (the new written value waits in the shadow
for the next match; with CMP_SHD 0 the write goes to ``cmp`` and wins).

Output pulse: a match event in cycle t sets STATUS.CMP and starts the
pulse: ``cmp_o`` is high from cycle t + 1 for CMP_PW.WIDTH + 1 cycles. A
match while the pulse runs restarts it with the full width. The width is
the WIDTH of the match cycle t; a later CMP_PW write acts from the next
match. While
CMP_EN is 0 the pulse is off (``cmp_o`` low from the cycle after CMP_EN
falls). ``cmp_o`` is a flop, reset 0.

With the counter's latency, a pin edge in cycle c that brings the
position to ``cmp`` matches in cycle c + N x P + 4; ``cmp_o`` rises in
cycle c + N x P + 5. The match works on value equality, so a match at the
wrap point (MAX to 0 with ``cmp`` 0, or 0 to MAX with ``cmp`` = MAX) is
an ordinary match.

Velocity
========

Unit timer
----------

A 32-bit counter ``ut_cnt`` (reset 1) and a signed 32-bit delta
accumulator ``acc`` (reset 0). With ``c(t)`` = +1 for ``count_up``, -1
for ``count_dn``, 0 otherwise, each cycle t:

================================ ===============================================
condition in cycle t             update at edge t
================================ ===============================================
CTRL.UT_EN 0                     ``ut_cnt`` <= 1, ``acc`` <= 0
UT_EN 1, ``ut_cnt`` < UT_PERIOD  ``ut_cnt`` <= ``ut_cnt`` + 1,
                                 ``acc`` <= ``acc`` + c(t)
UT_EN 1, ``ut_cnt`` >= UT_PERIOD unit timeout: UT_POS <= ``pos``, UT_DELTA <=
                                 ``acc``, ``ut_cnt`` <= 1, ``acc`` <= c(t),
                                 STATUS.UTO <= 1
================================ ===============================================

So with period T >= 1 the timeouts come every T cycles (a period of 0
acts as 1: a timeout every cycle), the first T cycles after UT_EN rises
(UT_EN high from cycle e: the first timeout is in cycle e + T - 1).
UT_POS is the position of the timeout cycle, before that cycle's count,
and UT_DELTA is the net count (up minus down, modulo 2^32) applied between
two timeouts, that is UT_POS(k) - UT_POS(k-1) counted without wrap, loads
or index resets. UT_POS and UT_DELTA reset to 0.

Edge-period capture
-------------------

A 16-bit timer ``tmr`` measures the time between every 2^m-th count, in
units of 2^k clocks, with k = CAP_CTRL.CLK_PS (0 to 7) and m =
CAP_CTRL.EDGE_PS (0 to 15). State: ``tmr``, the clock prescaler ``pre``
(7 bits), the edge counter ``edges`` (15 bits), the per-measurement flags
``ovf`` and ``dchg``; all reset 0 and held 0 while CTRL.CAP_EN is 0
(then there is no tick, no capture and no capture event; CAP keeps its
value). With
``kmask = 2^k - 1`` and ``mmask = 2^m - 1``, in cycle t::

   tick    = (pre & kmask) == kmask
   sat     = tick && tmr == 16'hFFFF
   capture = (up || dn) && (edges & mmask) == mmask

========================= =====================================================
condition in cycle t      update at edge t
========================= =====================================================
capture                   CAP.PERIOD <= ``tick && !sat ? tmr + 1 : tmr``,
                          CAP.OVF <= ``ovf || sat``, CAP.DIR_CHG <= ``dchg ||
                          DIR_CHG event``; ``tmr``, ``pre``, ``edges``, ``ovf``,
                          ``dchg`` <= 0; STATUS.CAP <= 1
otherwise, tick           ``pre`` <= 0; ``tmr`` <= ``sat ? tmr : tmr + 1``;
                          ``ovf`` <= ``ovf || sat``
otherwise, no tick        ``pre`` <= ``pre`` + 1
(and, without capture)    ``edges`` <= ``edges`` + 1 on a count; ``dchg`` <=
                          ``dchg ||`` DIR_CHG event
any cycle                 STATUS.CAP_OVF <= 1 when ``sat && !ovf``
========================= =====================================================

With k = 0 two captures d cycles apart give PERIOD = d (up to 65,535);
in general PERIOD = floor(d / 2^k) for the cycles since the previous
capture, or since CAP_EN rose for the first one. A measurement that
reaches 65,535 ticks saturates, sets STATUS.CAP_OVF once and is captured
as 65,535 with CAP.OVF set. CAP.DIR_CHG says the direction changed within
the measurement (including at its closing count). CAP resets to 0.

Events and interrupt
====================

STATUS bits are sticky: set by their event at edge t (the event of cycle
t), cleared by writing 1 (W1C). An event in the cycle of a W1C write of
its bit wins (the bit stays 1). IRQ_EN has the same bit layout.
``irq_o`` is a flop: high in cycle t + 1 when any STATUS AND IRQ_EN bit
is 1 in cycle t.

===== ========== =============================================================
bit   name       event
===== ========== =============================================================
0     IDX        qualified index event
1     IDX_ERR    index-position error
2     PHASE_ERR  phase error (quadrature modes)
3     OVF        position overflow (up-count wrap)
4     UNF        position underflow (down-count wrap)
5     CMP        compare match
6     UTO        unit timeout
7     CAP        edge-period capture taken
8     CAP_OVF    capture timer saturated
9     DIR_CHG    a count with the opposite direction of the previous one
===== ========== =============================================================

Latency
=======

A pin level first sampled at edge c (a pin edge in cycle c), standing at
least N x P cycles; a bus request in cycle r:

============================================ =====================================
observable                                   first cycle with the new value
============================================ =====================================
STATE.A/B/Z (filtered level)                 c + 2 + N x P
``count_up``, ``count_dn``, ``phase_err``,   c + 3 + N x P
``idx_evt``
POS, IDX_POS, IDX_INFO, ``dir``              c + 4 + N x P
STATUS IDX, IDX_ERR, PHASE_ERR, OVF, UNF,    c + 4 + N x P
DIR_CHG, CAP; CAP register
compare match event                          c + 4 + N x P
STATUS.CMP, ``cmp_o`` rising                 c + 5 + N x P
``irq_o`` for a bit set in cycle s           s + 1
bus response (``valid``, ``rdata``,          r + 1 (``rdata`` is the register of
``error``)                                   cycle r)
a register written in cycle r, as seen by    r + 1
the block (CTRL, FILT, MAX, ...)
POS after a POS write in cycle r             r + 2
============================================ =====================================

A read in cycle r of POS (or any register) returns its value in cycle r,
so a read issued in cycle c + 4 + N x P returns the new position, in the
response of cycle c + 5 + N x P.

Simultaneous events
===================

======================================== ========================================================
case (same cycle t)                      result
======================================== ========================================================
index event and a count wrapping at MAX  ``through`` = 0 (or MAX down); OVF (or UNF) set, IDX
                                         set; IDX_POS = ``through``; with an index reset the
                                         position is 0
index reset and a count                  position 0; the count is seen by ``through``, the
                                         events and the velocity units
load (``load_pend``) and a count         position = load value moved by the count
load and index reset                     load wins; ``through`` = load value moved by the count
                                         is captured
POS write in cycle r and a count in r    the count moves the old position; the load of r + 1
                                         overwrites it
compare match at the wrap point          an ordinary match (equality of the new position)
match and shadow write                   see Compare
unit timeout and a count                 the count goes into the next period's ``acc``
capture and overflow                     captured with OVF; CAP_OVF status set if first
event and W1C of its STATUS bit          the bit stays 1
CMD.ARM and an index event               see Index
phase error                              no count, no direction change; decoder outputs
                                         only ``phase_err``
======================================== ========================================================

Timing structure
================

Every stage is one register to the next with at most one 32-bit adder or
comparator and a few muxes between them: the counter (mux of load,
increment or decrement with an equality compare against ``top``, mux of
the index reset), the compare equality, the unit timer's increment and
``>=`` compare, the read mux after the address decode. The bus request
reaches only the address decode, the byte merge and the write enables of
registers; no input reaches an output without a flop.
