============
Architecture
============

Cycle c is the clock period that ends with a rising edge. A value "in
cycle c" is a register's output during c, or a combinational function of
such outputs and of the inputs sampled at the edge that ends c. A
register "written at the end of c" shows its new value in cycle c + 1.
Primed names below (``x'``) are the value of ``x`` in the next cycle.

Block diagram
=============

::

                 reg_req_i ──► pwm_regs ──► reg_rsp_o, irq_o
                                 │  config, shadows' writes, status
   sync_i ─► cmn_sync ─► edge ─┐ ▼
                          pwm_timebase ── cnt, dir, entry, zero, period ──┐
                               │ sync_o                                   │
                               ▼                                          ▼
          per channel ch: pwm_compare (A, B: shadow ─► active, events)  pwm_event
                               │ CAU CAD CBU CBD                          │ soc_o
                               ▼                                          ▼
                          pwm_action (A, B) ── aq_a, aq_b
                               ▼
                          pwm_deadband ── db_hi, db_lo
                               ▼
   trip_i ─► pwm_trip ── trip ─► output select (OE, trip action)
     │      (cmn_sync, filter,        ▼ req_hi, req_lo
     │       one-shot, CBC)      pwm_interlock ── hi_q, lo_q (output registers)
     │                                ▼
     └──────── async gate (AND) ─────►●──────────────► pwm_hi_o, pwm_lo_o

Every box is a register stage or ends in one; the only combinational path
from a pin to a pin is the asynchronous trip gate at the very end.

Units
=====

================ ========== ================================================
unit             copies     job
================ ========== ================================================
pwm_pkg          package    widths, register offsets and fields, the CFG
                            struct and its default, action and mode codes
pwm_regs         1          bus decode, configuration registers, status
                            (write one to clear), interrupt, read mux,
                            bus errors
pwm_timebase     1          prescaler, counter and direction, period shadow
                            and active period, phase load, sync in and out,
                            zero and period events
pwm_compare      NUM_CH     compare A and B shadows and active registers,
                            load modes, global lock, compare events
pwm_action       NUM_CH     action qualifier of outputs A and B
pwm_deadband     NUM_CH     polarity selection and rising-edge delays
pwm_trip         1          trip synchronizers, filters, one-shot and
                            cycle-by-cycle latches, software force
pwm_interlock    NUM_CH     the last stage of each pair: the output
                            registers, the shoot-through rule, the error
pwm_event        1          two ADC start-of-conversion outputs
pwm              top        wiring, output select, reset synchronizer, the
                            asynchronous trip gate
================ ========== ================================================

Time base
=========

The counter ``cnt`` (16 bits) moves only on a *tick* of the prescaler,
or when a phase load replaces it. Each value the counter takes is held
for ``PRESCALE + 1`` clocks. The cycle in which the counter shows a value
it was just given (by a tick or a phase load) is that value's *entry*
cycle; ``entry`` is a flop set by every tick and every phase load. Every
event of the block (zero, period, compare, SOC) happens only in an entry
cycle, so one counter value makes at most one event of each kind however
large the prescaler.

Prescaler (``presc``, 8 bits)::

  tick   = CTRL.EN and presc >= CTRL.PRESCALE
  load   = CTRL.PHSEN and sync_evt
  presc' = 0            if not CTRL.EN or tick or load
           presc + 1    otherwise
  entry' = tick or load

Counter and direction. ``dir`` is the direction of the counter's next
step: UP (0) or DOWN (1). In up mode every tick and phase load sets it UP;
a change of CTRL.MODE alone leaves dir as it is until then. In up-down
mode the value 0 counts as UP and a value at or above the period as
DOWN. ``prd`` is the active period.

Up mode (edge-aligned), on a tick without load::

  cnt' = 0 if cnt >= prd, else cnt + 1          dir' = UP

  sequence (prd = 4): 0 1 2 3 4 0 1 ...          period = prd + 1 ticks

Up-down mode (centre-aligned), on a tick without load::

  v    = 0        if prd = 0
         1        else if cnt = 0
         cnt - 1  else if cnt >= prd
         cnt - 1  else if dir = DOWN
         cnt + 1  otherwise
  cnt' = v
  dir' = UP if v = 0; else DOWN if v >= prd; else DOWN if v < cnt; else UP

  sequence (prd = 4): 0 1 2 3 4 3 2 1 0 1 ...    period = 2 prd ticks
  dir:                U U U U D D D D U U

With ``prd = 0`` the counter stays at 0 and every tick is an entry of 0
(zero and period events together). A counter above the period (after a
phase load or a period lowered immediately) returns: in up mode to 0 at
the next tick, in up-down mode by counting down.

Phase load. With ``CTRL.PHSEN`` set, a sync event loads the counter::

  cnt' = PHASE
  dir' = UP                        in up mode
         UP if PHASE = 0; DOWN if PHASE >= prd; else CTRL.PHSDIR   up-down

and restarts the prescaler. A phase load wins over a tick in the same
cycle and also works with ``CTRL.EN`` clear (the counter then holds the
loaded value; its entry events happen once). When no tick and no load
happen, ``cnt`` and ``dir`` hold.

Sync events. ``sync_evt`` is a rising edge of ``sync_i`` after its
two-flop synchronizer and an edge flop, or the one-cycle pulse of a
``CMD.SWSYNC`` write (registered: a write in cycle c makes ``sync_evt``
in c + 1). ``sync_i`` first sampled high at the end of cycle c gives
``sync_evt`` in cycle c + 2 and the phase value in the counter in c + 3.

Events of the time base (in an entry cycle)::

  zero   = entry and cnt = 0
  period = entry and cnt = prd

``sync_o`` is a registered one-cycle pulse, one cycle after its source,
selected by ``CTRL.SYNCO_SEL``: 0 never, 1 ``sync_evt`` (pass-through
for a chain of modules), 2 zero, 3 compare B of channel 0 (either
direction). A module chained on the same clock loads its phase 4 clocks
after the master's source event (1 for ``sync_o``, 3 for its sync input);
its ``PHASE`` register compensates.

Active period. ``PERIOD`` writes its shadow. The shadow moves to ``prd``
at the end of a zero-event cycle, or, with ``CTRL.PRD_IMM``, at every
edge (``prd' = shadow'``, so a write lands in both at once), and never
while ``CTRL.LOCK`` is set::

  prd' = shadow'     if CTRL.PRD_IMM and not CTRL.LOCK
         shadow      if not CTRL.PRD_IMM and not CTRL.LOCK and zero
         prd         otherwise

Compares and shadows
====================

Each channel has compare A and B, each a shadow (written by the bus) and
an active register (used by the events). The load mode of each
(``CH_CTRL.LOADA``, ``LOADB``) chooses when the shadow moves to the
active register:

====== =========== =====================================================
code   name        the active register loads
====== =========== =====================================================
0      ZERO        the shadow, at the end of a zero-event cycle
1      PERIOD      the shadow, at the end of a period-event cycle
2      BOTH        the shadow, at the end of either
3      IMMEDIATE   at every edge, the shadow's next value (a write lands
                   in the shadow and the active register at once)
====== =========== =====================================================

``CTRL.LOCK`` is the global update lock: while it is set no active
register of any channel (and not the period) loads, whatever the mode.
Software sets LOCK, writes every channel's shadows, then clears LOCK; all
channels with the same load mode then change at one boundary. Exact
rule, per compare X of a channel::

  act' = shadow'   if mode = IMMEDIATE and not LOCK
         shadow    if not LOCK and (mode in {ZERO, BOTH} and zero
                                    or mode in {PERIOD, BOTH} and period)
         act       otherwise

The transfer copies the shadow as it is *before* the edge, so a write in a
boundary cycle lands in the shadow and moves at the next boundary. The
boundary event itself still uses the old active values; the new ones
apply from the next cycle on.

Compare events (in an entry cycle), with ``cmpa`` and ``cmpb`` the active
registers::

  CAU = entry and cnt = cmpa and dir = UP      CAD = ... and dir = DOWN
  CBU = entry and cnt = cmpb and dir = UP      CBD = ... and dir = DOWN

There is no period term: a compare above the period matches only if the
counter itself is above the period (after a phase load above it, or a
period lowered immediately); in normal counting it never matches. In
up-down mode a compare of 0 matches as CAU (0 counts as up) and a compare
equal to the period as CAD.

Action qualifier
================

Outputs A and B of each channel are flops (``aq_a``, ``aq_b``, reset 0)
driven by six events, each with a 2-bit action in ``AQ_A`` or ``AQ_B``:

====== ========= =====
code   action    next
====== ========= =====
0      none      hold
1      clear     0
2      set       1
3      toggle    not aq
====== ========= =====

Only one action applies per cycle: that of the highest-priority event
present in the cycle whose action is not *none*. Priority, highest first:
CBD, CBU, CAD, CAU, period, zero. An event with action *none* does not
mask a lower one.

0% and 100% duty. A single action per cycle means no one-cycle pulse at
the coinciding events. Up mode with zero = set and CAU = clear: duty is
``cmpa / (prd + 1)``; ``cmpa = 0`` gives 0% (the clear wins over the set
at zero), ``cmpa > prd`` gives 100% (no clear). Up-down mode with
CAU = set and CAD = clear: duty is ``(prd - cmpa) / prd``; ``cmpa = 0``
gives 100%, ``cmpa >= prd`` gives 0%.

Dead band
=========

Each channel turns ``aq_a`` and ``aq_b`` into the commands of its two
sides and delays each side's turn-on. ``CH_CTRL`` selects the source
``S = aq_b if DB_SRC else aq_a`` and the mode:

========= ======= ========== ========== ========== ========== =========================
DB_DUAL   DB_INV  cmd_hi     cmd_lo     delay hi   delay lo   use
========= ======= ========== ========== ========== ========== =========================
0         0       S          not S      RED        FED        active-high complementary:
                                                              S high is high side on
0         1       not S      S          FED        RED        inverted complementary:
                                                              S high is low side on
1         any     aq_a       aq_b       RED        FED        independent sides, each
                                                              delayed on turn-on
========= ======= ========== ========== ========== ========== =========================

RED is the delay after S rises, FED after S falls (``DB_DELAY``, 10 bits
each, in clocks). Each side is a rising-edge delay on its command: a flop
``db`` and a 10-bit counter ``dcnt``::

  db'   = cmd and (db or dcnt >= delay)
  dcnt' = 0           if not cmd
          dcnt        if db or dcnt >= delay
          dcnt + 1    otherwise

So the side turns on after its command has been high for ``delay + 1``
consecutive cycles and turns off in the cycle after the command falls. A
command pulse shorter than ``delay + 1`` cycles never turns its side on.
In a complementary mode the falling side goes off at once and the other
side comes on ``delay`` clocks later: both are off for exactly ``delay``
clocks. ``DB_DELAY`` clamps each field: a written value below
``CFG.min_dead`` is stored as ``CFG.min_dead`` (reads return the stored
value), so the dead band never asks the interlock for less than its
minimum. Lowering a delay while a side is on never turns it off.

Output select
=============

Between the dead band and the interlock, per side::

  req = 0              if not CTRL.OE
        action(trip)   if trip
        db             otherwise

  trip action (CH_CTRL.TZ_HI, TZ_LO): 0 off, 1 on, 2 hold (req = the
  side's own output register), 3 off

``CTRL.OE`` resets to 0: after reset every side stays off until software
enables the outputs. A trip forcing a side on still passes through the
interlock.

Interlock
=========

``pwm_interlock`` is the final stage of each pair and holds its two
output registers ``hi`` and ``lo`` (reset 0) and two off-time counters
``hi_gap`` and ``lo_gap`` (reset 0, saturating at ``M = CFG.min_dead``).
Its rule depends on ``M`` only, never on a register::

  hi_ok  = not lo and lo_gap >= M
  lo_ok  = not hi and hi_gap >= M
  hi'    = req_hi and hi_ok and not (req_lo and lo_ok)
  lo'    = req_lo and lo_ok and not (req_hi and hi_ok)
  hi_gap' = 0 if hi' else min(hi_gap + 1, M)
  lo_gap' = 0 if lo' else min(lo_gap + 1, M)
  suppress = (req_hi and not hi') or (req_lo and not lo')

- Never both on: ``hi'`` needs ``not (req_lo and lo_ok)`` and ``lo'``
  needs exactly that.
- After a side turns off (on in cycle c - 1, off in c), the other side is
  off in cycles c to c + M - 1 at least: ``M`` clocks with both off.
- A side already on stays on while requested; a request for both sides
  at once from both off turns neither on.
- Reset counts as both sides turning off: after reset neither side turns
  on for at least ``M`` clocks.
- ``suppress`` is a one-cycle pulse whenever a request did not reach its
  register; it sets the sticky ``STATUS.ILK[ch]``. With complementary
  dead band and no trip it never fires (the clamp guarantees the gap);
  independent sides that overlap, a trip forcing a side on, or ``OE``
  and mode changes in mid-period can fire it.

Trip zones
==========

Trip inputs ``trip_i[i]`` are active high and asynchronous. Each has two
paths.

Synchronized and filtered path (``pwm_trip``)::

  s[i]     = trip_i[i] through the two-flop synchronizer (value sampled
             at the end of cycle c - 2)
  run[i]'  = 0 if not s[i], else min(run[i] + 1, 255)
  hit[i]   = s[i] and run[i] >= TZ_FILT.F
  ost_hit  = OR over i of hit[i] and TZ_SEL.OST_EN[i]
  cbc_hit  = OR over i of hit[i] and TZ_SEL.CBC_EN[i]
  ost'     = ost_hit or FRC_OST or (ost and not CLR_OST)
  cbc'     = cbc_hit or FRC_CBC or (cbc and not zero)
  trip     = ost or cbc or ost_hit or cbc_hit

A trip pulse shorter than ``F + 1`` clocks (at the synchronizer's
output) never trips. One-shot (``ost``) stays latched until software
writes 1 to ``STATUS.OST`` (``CLR_OST``); a trip still present then sets
it again. Cycle-by-cycle (``cbc``) is released at the end of a
zero-event cycle (the start of a period) if no CBC hit is present in that
cycle. ``FRC_OST`` and ``FRC_CBC`` are the software force: writes of 1 to
``CMD`` bits that set the latch at the end of the write cycle. Set wins
over clear.

Latency, synchronized path: ``trip_i`` first sampled high at the end of
cycle c gives ``s`` in c + 2, ``hit`` in c + 2 + F, the request change in
the same cycle and the pins off in c + 3 + F. With ``F = 0``: 3 clocks.
Software force written in cycle c: pins off in c + 2.

Asynchronous path. Each pin with ``TZ_SEL.ASYNC_EN[i]`` set gates every
output directly, after the output registers::

  pwm_hi_o[ch] = hi[ch] and not async_trip
  pwm_lo_o[ch] = lo[ch] and not async_trip
  async_trip   = OR over i of trip_i[i] and ASYNC_EN[i]

This is a deliberate combinational path from pin to pin. It needs no
clock (the clock may be what failed) and can only force the outputs off:
the gate is an AND of each output register with the inverted trip. It is
level-sensitive and unfiltered: while the pin is high the outputs are off;
once it falls, the outputs show their registers again, which by then
(after 3 + F clocks, if the clock runs and the pin was high long enough)
the synchronized path has turned off. A glitch on an async-enabled trip
pin can blank the outputs for its duration, never turn one on. The
timing constraint of the path is in Interfaces, Timing.

What software can and cannot change
-----------------------------------

The floors that protect the bridge whatever software does are in
hardware: the interlock's rule uses only ``CFG.min_dead``, and the dead
band clamps to it. A trip input that must always act, such as an
over-current comparator, is named in ``CFG.trip_lock``: its one-shot and
asynchronous enables are set out of reset and the register keeps them
set, so while that pin is high every output is off whatever software
wrote, and once it has tripped the one-shot latch holds until a clear.
Everything else about trips is a board setting that software chooses:
which other pins trip and how, and each side's trip action (a board may
brake with a side forced on after the pin falls; the interlock still
applies). Out of reset the block is safe before software acts: with the
default CFG every trip input is a one-shot and asynchronous trip, every
action is off and ``CTRL.OE`` is 0.

ADC start-of-conversion events
==============================

``pwm_event`` has two outputs, ``soc_o[0]`` (SOCA) and ``soc_o[1]``
(SOCB). Each has a register with a counter value ``VAL``, a direction
select ``DIR`` (0 off, 1 up, 2 down, 3 either) and a prescale ``N``::

  match  = entry and cnt = VAL and (DIR = 3 or DIR = 1 and dir = UP
                                    or DIR = 2 and dir = DOWN)
  ecnt'  = 0 if a write to the SOC register, else
           0 if match and ecnt >= N, else ecnt + 1 if match, else ecnt
  soc_o' = match and ecnt >= N

``soc_o`` is a registered one-cycle pulse on every (N + 1)-th match, one
cycle after the matching entry cycle; the same edge sets ``STATUS.SOCx``.

Status and interrupt
====================

``STATUS`` bits are sticky and cleared by writing 1 (set wins over a
clear in the same cycle). They are set at the end of the cycle of their
event: zero, period, the one-shot latch itself (``OST`` *is* the
latch), a CBC hit or force, SOCA and SOCB pulses, an interlock
suppression per channel, a filtered hit per trip input (whatever its
enables). ``irq_o' = OR (STATUS and IRQ_EN)``: one cycle after a status
bit shows, the interrupt rises.

Latencies
=========

======================================================= =====================================
from                                                    to
======================================================= =====================================
register write request in cycle c                       register holds the new value in
                                                        c + 1; response in c + 1
counter entry cycle t with an action                    ``aq`` in t + 1, dead band in t + 2
                                                        (turn-off) or t + 2 + delay (turn-on),
                                                        pins in t + 3 (off) or t + 3 + delay
                                                        (on), unless the interlock holds
counter entry cycle t                                   ``sync_o``, ``soc_o`` in t + 1;
                                                        ``STATUS`` in t + 1; ``irq_o`` t + 2
``trip_i`` first sampled high at the end of cycle c     pins off in c + 3 + F
``trip_i`` high, async-enabled                          pins off, no clock needed
``CMD.FRC_OST`` or ``FRC_CBC`` written in c             pins off in c + 2
``CTRL.OE`` cleared, or a trip action written, in c     requests change in c + 1, pins in c + 2
zero-event cycle t releasing a cycle-by-cycle trip      requests follow the dead band from
                                                        t + 1, pins from t + 2
``STATUS.OST`` written 1 in c (no one-shot hit)         requests follow the dead band from
                                                        c + 1, pins from c + 2
``sync_i`` first sampled high at the end of c           counter holds ``PHASE`` in c + 3
``CMD.SWSYNC`` written in c                             counter holds ``PHASE`` in c + 2
``CTRL.EN`` set in c (``PRESCALE`` = P)                 first tick in c + 1 + P, its entry in
                                                        c + 2 + P
======================================================= =====================================

The cycle model
===============

A cycle-accurate model evaluates, in every cycle, from the current
register values and the inputs:

1. bus decode of the request (write strobes, read data, error);
2. synchronizer outputs ``s``, sync edge, ``sync_evt``;
3. time base events ``zero``, ``period`` and the compare events of every
   channel (from ``cnt``, ``dir``, ``entry`` and the active registers);
4. trip ``hit``, ``ost_hit``, ``cbc_hit``, ``trip``;
5. the next values of every register by the rules above: prescaler,
   counter, direction, entry, period shadow and active, compare shadows and
   active, ``aq``, dead band, requests, interlock, trip latches, SOC
   counters, ``sync_o``, status, configuration registers, ``irq_o``, bus
   response;

and then updates them all at once. Every register listed is reset to 0
by the reset, except ``DB_DELAY`` (``CFG.min_dead`` in each field) and
``TZ_SEL`` (from CFG, see Registers). The pins are ``hi`` and ``lo``
gated by the asynchronous trip.
