============
Verification
============

The benches and the proof are written from this specification
(Architecture, Registers, Interfaces), not from the RTL. Expected values
come from independent cycle models in ``tests/pwm/top/pwm_model_pkg.sv``;
the RTL is only instantiated (its port lists give the connections). Every bench is self-checking, runs on fixed
seeds from ``tests/cases/``, starts from a random initial state
(``--x-initial unique``, ``+verilator+rand+reset+2``) with assertions on
(the RTL's own and the shoot-through checker), has a cycle watchdog, and
fails on any miss. ``make test`` builds and runs them; ``make formal``
runs the proofs.

Plan
====

::

            spec (cycle rules, register map, latencies)
                 │
       ┌─────────┼───────────────────────────┬────────────────────┐
       ▼         ▼                           ▼                    ▼
  timebase_   deadband_model            interlock_model      block_model
  model       (delay_side_model x 2)    (M = CFG.min_dead)   (registers, bus,
       │         │                           │                trip, SOC, status,
       ▼         ▼                           ▼                the units above)
  pwm_timebase pwm_deadband            pwm_interlock x 4          ▼
  bench        bench                   bench (M = 1,2,8,13)    pwm_top bench
                                             │                    │
                     pwm_shoot_through_check ┴── on every cycle ──┘
                                             │
                            the same checker in the proofs (make formal)

============== =============== ==================================================
bench          unit            compared in every cycle
============== =============== ==================================================
pwm_timebase   pwm_timebase    ``cnt``, ``dir``, active period, period shadow,
                               events (entry, zero, period), ``sync_o``
pwm_deadband   pwm_deadband    ``db_hi``, ``db_lo``; in a complementary mode
                               (for two cycles) never both on
pwm_interlock  pwm_interlock   ``hi``, ``lo``, ``suppress`` of four instances
                               (``MIN_DEAD`` 1, 2, 8, 13); shoot-through checker
                               on each
pwm_top        pwm (default    every output: ``pwm_hi_o``, ``pwm_lo_o`` (after
               CFG)            the asynchronous gate), ``sync_o``, ``soc_o``,
                               ``irq_o``, and the bus response (valid, error,
                               read data); shoot-through checker on the pins
============== =============== ==================================================

Models
======

Each model class holds the registers of its unit; ``eval()`` forms the
values of the current cycle from the registers and the inputs, ``step()``
(``edge_step()`` for the block) makes the edge that ends the cycle, in the
order of the specification's cycle model: bus decode, synchronizers and
sync event, time-base and compare events, trip hits, output select and
interlock, then every register at once.

- ``timebase_model``: prescaler, counter and direction in both modes, the
  entry flop, period shadow with zero, immediate and locked loads, phase
  load from the pin (two-flop synchronizer and edge flop) and from the
  software sync (registered once), ``sync_o`` select.
- ``delay_side_model`` and ``deadband_model``: the rising-edge delay of
  one side (``db``, ``dcnt``) and the source, polarity and delay selection
  of the dead-band table.
- ``interlock_model``: output registers, off-time counters saturating at
  ``M``, the suppression pulse; reset counts as both sides turning off.
- ``block_model``: the whole block with ``CFG``: register map with masks,
  byte-strobe merge, the dead-band clamp, write-one-to-clear status, bus
  errors, the reset synchronizer (two edges), compares with their four load
  modes and the global lock, action qualifier priority, output select with
  the trip actions, trip synchronizers, filter, one-shot and cycle-by-cycle
  latches and forces, SOC matches and prescale, status and interrupt, and
  the asynchronous gate at the pins.

The top bench compares in the middle of each cycle and then steps the
model with the inputs of that cycle. Asynchronous inputs (``trip_i``,
``sync_i``, ``rst_ni``) change only in the first half of a cycle, so the
model sees what the block samples at the edge; the asynchronous gate and
the asynchronous reset act on the model at once.

The shoot-through checker
=========================

``formal/pwm/pwm_shoot_through_check.sv`` watches the high and low side of
every pair and asserts, at every clock edge:

- never both sides on;
- a side is on only if the other side was off for at least ``M`` clocks
  before (a reset holds its off-time counters at 0, so a reset counts as
  both sides turning off).

It is instantiated on the pins of the pwm_top bench, on each instance of
the pwm_interlock bench, and in both proof harnesses, with no
``disable iff``: it checks in reset too. In simulation it starts after the
first clock edge, because a reset whose level was already low at time 0
gives some simulators no reset edge and the flops keep their random
initial values until that edge. The benches print its counts as TARGET
lines.

Top-level stimulus
==================

``pwm_tb_program_pkg::pwm_program`` is one register program: mode,
prescaler and period (weighted to 0, 1, short and long periods), phase
load, sync-out select, trip enables (half the programs without one-shot
trips), filter, interrupt enables, SOC registers; per channel compares
near 0 and the period, load modes, dead-band mode and delays (below the
floor, at it, above it, or longer than the pulse), trip actions, and
action-qualifier templates (edge-aligned, centre-aligned, asymmetric,
toggle, random). Scalars are randomized with ``randomize()``; per-channel
fields are filled in ``post_randomize``.

Between programs the bench runs random operations at random cycles: idle
stretches, shadow writes of CMPA, CMPB and PERIOD (also in boundary
cycles), lock sequences (set LOCK, write every channel, clear LOCK), reads
of any register, status read and clear with random strobes, one-shot
clears, software forces and syncs, trip pulses of 1 to 40 cycles on
either pin (in the background, during bus traffic), sync pin pulses,
channel and global register changes in mid-period (CH_CTRL, AQ, DB_DELAY,
mode, immediate period, OE, TZ_SEL, TZ_FILT), writes with partial or no
strobes, bad accesses, back-to-back reads, and resets in operation (held
across one to three edges, then the program reloaded).

Each run must reach its coverage counts, or it fails: zero and period
events, interlock suppressions, trip cycles, a cycle-by-cycle release,
shadow writes in a boundary cycle, a trip during a dead time, interrupts,
both sides on, resets in operation, bad accesses, a trip-latency
measurement; in the random runs also SOC pulses, ``sync_o`` pulses and
the asynchronous gate blanking an output.

Directed corners
================

In the runs with ``+directed`` (pwm_top, before the random programs):

======================================= =====================================================
corner                                  how it is checked
======================================= =====================================================
0% and 100% duty, up mode               zero set, CAU clear; compare 0 gives 0%, compare
                                        above the period 100%: over six periods the pins
                                        do not change once, the right side is on
0% and 100% duty, up-down mode          CAU set, CAD clear; compare 0 gives 100%, compare
                                        at the period 0%: as above
compare equal to the period             up mode: the high side drops for one tick a period
                                        and the low side never turns on (its command is
                                        shorter than its delay); up-down: 0%
compare written in the boundary cycle   the bench writes CMPA in the cycle the model shows
                                        as a zero or period event, in the zero, period and
                                        both load modes; the model places the new value
dead time longer than the pulse         RED 40 against a 10-clock pulse: the high side
                                        never turns on, the low side switches
minimum-dead-time clamp                 DB_DELAY written 0 to ``M`` + 1 reads back
                                        max(value, ``M``); a low-byte write merges before
                                        the clamp; the pins' shortest both-off gap
trip during the dead time               trips raised while both sides of pair 0 are off
                                        after a turn-off
cycle-by-cycle trip released at the     CBC trips of 4 to 15 cycles; the model holds the
period start                            release at the next zero event
trip latency, synchronized path         filter 0 and 3, one-shot and cycle-by-cycle;
                                        measured at the pins (TARGET line)
software forces                         FRC_CBC, FRC_OST, then the one-shot clear
asynchronous trip, clock stopped        the clock is stopped low with an output on; trip 1
                                        (asynchronous gate enabled) rises: every pin is off
                                        1 time unit later with no clock edge, and no pin is
                                        on at any change of the pins while the trip pin is
                                        high; in two of the four repeats the pin falls with
                                        the clock still stopped and the pins show their
                                        registers again
every bad bus access                    reads of every unmapped word 0x038 to 0x0FC, reads
                                        and writes of every register of channels 3 to 7,
                                        0x200 and above, writes to every read-only register
                                        (with full, partial and no strobes); then a write
                                        with no strobe (no error, no change) and every
                                        register read back against the model; the block
                                        has no key and no locked field (Registers), so
                                        there is no bad-key or locked-field case
reset in operation                      then the duty corners again
======================================= =====================================================

Run lists
=========

============================== ========================================================
run list                       runs
============================== ========================================================
``pwm_timebase.runs``          3 seeds x 300,000 cycles; directed windows in every run
                               (period 0 in both modes, a phase load above the period
                               in both modes, prescaler 256)
``pwm_deadband.runs``          3 seeds x 300,000 cycles
``pwm_interlock.runs``         3 seeds x 300,000 cycles, four instances each
``pwm_top.runs``               2 seeds with the directed corners and 10 random programs;
                               6 seeds of 60 random programs of 500 operations
============================== ========================================================

Measured figures
================

From ``make test`` (``make BUILD=... test-<bench>`` for one bench), on the
run lists above. A figure is printed by the bench as a TARGET line.

================================== =============================== ==========================================
figure                             required                        measured (``make test``)
================================== =============================== ==========================================
duty and dead time exact to one    the model in every cycle        pwm_top: every output equal to the model
clock                                                              in 1,403,582 of 1,403,582 cycles (8 runs);
                                                                   unit benches: 900,000 of 900,000 cycles
                                                                   each (time base, dead band, interlock
                                                                   with 4 instances)
shadow values only at the selected the model in every cycle        in the cycle counts above; shadow writes
boundary                                                           in a boundary cycle and write-then-read of
                                                                   CMP_ACT and PERIOD_ACT in every run
trip to outputs off, synchronized  at most 3 clocks (plus the      worst 3 clocks beyond the filter, over 79
path                               filter length)                  measured trips (one-shot and
                                                                   cycle-by-cycle; filter 0 and 3 in the
                                                                   directed runs, 0 to 30 in the random)
trip to outputs off, asynchronous  no clock edge                   every pin off 1 time unit after the trip
path                                                               pin rises with the clock stopped, 4 of 4
                                                                   in each of the 2 directed runs, no edge
high and low side on together      never                           0 cycles in every run of pwm_top and
                                                                   pwm_interlock (1,199,996 pair-cycles a
                                                                   run there)
side on within the minimum dead    never                           0 cycles in the same runs; shortest
time after the other turned off                                    both-off gap at the pins 8 clocks
                                                                   (CFG.min_dead 8) over 18,333 changes of
                                                                   side
================================== =============================== ==========================================

The benches print these as TARGET lines, for example::

  TARGET pwm outputs equal to the model: 223079 of 223079 cycles (make test, pwm_top random)
  TARGET pwm high and low side on together: 0 cycles; side on within the minimum dead time: 0 cycles (make test, pwm_top)
  TARGET pwm trip to outputs off (synchronized path): worst 3 clocks beyond the filter, required at most 3 (make test, pwm_top)
  TARGET pwm asynchronous trip with the clock stopped: outputs off with no edge: yes in 4 of 4 (make test, pwm_top directed)
  TARGET pwm shortest both-off gap at the pins: 8 clocks, minimum dead time 8 (make test, pwm_top)
  TARGET pwm interlock outputs equal to the model: 300000 of 300000 cycles, 4 minimum dead times (make test, pwm_interlock)
  TARGET pwm high and low side on together: 0 of 1199996 pair-cycles; dead time short: 0 (make test, pwm_interlock)
  TARGET pwm time base equal to the model: 300000 of 300000 cycles (make test, pwm_timebase)
  TARGET pwm dead band equal to the model: 300000 of 300000 cycles; complementary overlaps 0 (make test, pwm_deadband)

The 17 runs of the four run lists take about 25 s of CPU together (the
builds apart; the pwm_top build takes about a minute).

Proofs
======

Run by ``make formal`` (every ``formal/*/*.sby``); each is a SymbiYosys
run through ``read_slang`` with the checker's immediate-form clocked
assertions.

================================= ================================ ======= ===== ================ ====== =========
proof                             scope                            mode    depth engine           result time
================================= ================================ ======= ===== ================ ====== =========
``pwm_interlock_prove``           pwm_interlock alone, M = 8, free prove   24    smtbmc bitwuzla  PASS   1-2 s
                                  requests and resets
``pwm_interlock_min1_prove``      pwm_interlock alone, M = 1       prove   4     smtbmc bitwuzla  PASS   1 s
``pwm_shoot_through_prove``       whole block, default CFG         prove   12    smtbmc bitwuzla  PASS   4-13 s
                                  (3 pairs, 2 trips, M = 8)
``pwm_shoot_through_wide_prove``  whole block, 8 pairs, 8 trips,   prove   12    smtbmc bitwuzla  PASS   8-23 s
                                  M = 2
``pwm_interlock_cover``           6 covers on the interlock        cover   30    smtbmc bitwuzla  PASS   2 s
                                  harness
``pwm_top_cover``                 5 covers on the block harness    cover   40    smtbmc bitwuzla  PASS   79-230 s
================================= ================================ ======= ===== ================ ====== =========

The proves are k-induction proofs (``successful proof by k-induction``):
the assertions hold in every reachable state, not only up to the depth.
The covers are reached from reset with the assertions on: on the
interlock, both sides on, a turn-on exactly 8 clocks after the other side
turned off, a side turning off, a suppression with a side on, a
suppression of a request for both sides at once; on the block, through
bus writes alone, each side of pair 0 turning on and off, and a
suppression on pair 0 shown by the interrupt (the cover run restricts
IRQ_EN writes to that bit). Times are wall-clock on a shared machine.

The block proof has free bus requests in every cycle, so it covers every
register content the bus can reach (any mode, any delay, any trip action,
OE, forces), and free trip and sync inputs and resets. It does not model
metastability (the synchronizers are two ideal flops) and checks the pins
at clock edges; the asynchronous gate can only turn outputs off, which
the clock-stopped test checks between edges.

Deliberate test bugs
====================

These are deliberate test bugs, each a one-line change applied to a copy
of the RTL outside the repository, never to the design; each row shows
what the benches and the proofs did with that copy.

=== ============== ================================ ============================== ======================
id  unit           deliberate test bug              benches (runs failing)         proofs
=== ============== ================================ ============================== ======================
M1  pwm_interlock  high side on one clock early     pwm_interlock 3 of 3,          interlock FAIL
                   after the low side               pwm_top 8 of 8                 (counterexample);
                                                                                   block not proved
                                                                                   (induction fails)
M2  pwm_interlock  a request for both sides turns   pwm_interlock 3 of 3,          both PASS: one side
                   the low side on                  pwm_top 8 of 8                 on is no shoot-through
M3  pwm_deadband   turn-on one clock later          pwm_deadband 3 of 3,           block PASS (a longer
                                                    pwm_top 8 of 8                 dead time is safe)
M4  pwm_trip       cycle-by-cycle trip never        pwm_top 8 of 8                 not run
                   released
M5  pwm_timebase   up mode counts to period + 1     pwm_timebase 3 of 3,           not run
                                                    pwm_top 8 of 8
M6  pwm_compare    immediate load one cycle late    pwm_top 8 of 8                 not run
M7  pwm_regs       no clamp on RED                  pwm_top 8 of 8 (first the      block PASS (the
                                                    RTL's own a_db_floor; with it  interlock holds the
                                                    also removed on the copy, the  floor whatever the
                                                    model compare, 8 of 8)         register says)
M8  pwm            no asynchronous gate on the      pwm_top 8 of 8 (clock-stopped  block PASS (the gate
                   high side                        trip, model compare)           only turns pins off)
M9  pwm_action     zero wins over period            pwm_top 8 of 8                 not run
M10 pwm_regs       TZ_STATE writable (no error)     pwm_top 8 of 8                 not run
M11 pwm_interlock  high side ignores the off-time   pwm_interlock 3 of 3,          interlock FAIL,
                   check                            pwm_top 8 of 8                 block FAIL (both with
                                                                                   counterexamples)
=== ============== ================================ ============================== ======================

The one-line changes, old text then new text::

  M1  assign hi_ok = !lo_q && (lo_gap_q >= GAP_FULL);
      assign hi_ok = !lo_q && (lo_gap_q + GAP_ONE >= GAP_FULL);
  M2  assign lo_d = req_lo_i && lo_ok && !(req_hi_i && hi_ok);
      assign lo_d = req_lo_i && lo_ok;
  M3  assign served = out_q[side] || (count_q[side] >= delay[side]);
      assign served = out_q[side] || (count_q[side] > delay[side]);
  M4  assign cbc_d   = cbc_hit || frc_cbc_i || (cbc_q && !zero_i);
      assign cbc_d   = cbc_hit || frc_cbc_i || cbc_q;
  M5  step_value = (cnt_q >= prd_q) ? CNT_ZERO : cnt_q + CNT_ONE;
      step_value = (cnt_q > prd_q) ? CNT_ZERO : cnt_q + CNT_ONE;
  M6  pwm_pkg::LOAD_IMM:    result = shadow_next;
      pwm_pkg::LOAD_IMM:    result = shadow;
  M7  red: pwm_pkg::clamp_dead(db_merged.red, MIN_DEAD)
      red: db_merged.red
  M8  assign pwm_hi_o   = hi_q & ~{NUM_CH{async_trip}};
      assign pwm_hi_o   = hi_q;
  M9  if (period && aq_cfg.prd != pwm_pkg::AQ_NONE) result = aq_cfg.prd;
      if (period && !zero && aq_cfg.prd != pwm_pkg::AQ_NONE) result = aq_cfg.prd;
  M10 assign read_only = sel_id || sel_count || sel_period_act || sel_tz_state || ...
      assign read_only = sel_id || sel_count || sel_period_act || ...
  M11 assign hi_d = req_hi_i && hi_ok && !(req_lo_i && lo_ok);
      assign hi_d = req_hi_i && !(req_lo_i && lo_ok);

A row's benches ran their whole run lists against the copy (one build per
bench). Two of these rows made the benches stronger: M6 failed only 2 of
8 top-level runs until the bench read an active register in the cycle
right after its shadow write, and M1 and M9 each passed one top-level run
until the program weights (periods, prescalers) were corrected. The proofs ran with the same ``.sby`` files, pointed at the copy;
"not run" means the change is outside what the shoot-through proof speaks
about.

Findings
========

- No disagreement between the RTL and this specification was found by
  the benches or the proofs on the run lists above.
- The RTL's own never-both-on and off-in-reset assertions fired at the
  very first clock edge under a random initial state (a reset level low
  from time 0 gives no reset edge, so the flops keep random values until
  that edge); they now start after the reset, and the shoot-through
  checker skips that one edge for the same reason.
- Points the specification left open and now states: the software sync
  is registered inside the time base; a compare above the period matches
  only a counter above the period; any write to SOCx clears its event
  counter; TZ_SEL's reset values are masked to ``CFG.num_trip``; W1C and
  CMD act on the written bits under the byte strobes; reset counts as both
  sides turning off.

Not covered
===========

- Only the default CFG is simulated at the top level and proved at the
  block level; the interlock alone is simulated with four minimum dead
  times and proved with two.
- Reset pulses that end between two clock edges are exercised only in the
  pwm_interlock bench: at the top level the reset synchronizer's own
  assertion sees a reset only at edges.
- The asynchronous path is checked for logic, not for delay: its timing
  is the SDC's maximum delay, measured by the flow, not by a test.
- The trip latency figure is measured on the trips that meet its
  conditions (synchronized-only pin, every trip action off, some pin on,
  no bus write meanwhile); every other trip is still checked cycle by
  cycle against the model.
- Coverage is counted by the benches themselves; no coverage tool run
  (``make coverage``) has been made for pwm.
