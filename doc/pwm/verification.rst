============
Verification
============

The benches and the proof are written from this specification
(Architecture, Registers, Interfaces), not from the RTL. Expected values
come from independent cycle models in ``tests/pwm/top/pwm_model_pkg.sv``;
the RTL is only instantiated (its port lists give the connections).
Every bench is self-checking, runs on fixed seeds from ``tests/cases/``,
starts from a random initial state (``--x-initial unique``,
``+verilator+rand+reset+2``) with assertions on (the RTL's own and the
shoot-through checker), has a cycle watchdog, and fails on any miss.
``make test`` builds and runs them, the top bench in two configurations;
``make coverage`` measures them, ``make formal`` runs the proofs and
``make mutants`` the deliberate test bugs of the mutant table.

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
pwm_top_wide   pwm (widest     the same bench and tests built with the widest
               CFG)            CFG the block proof covers (below)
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

The test plan's cover points are covergroups of the top bench (Coverage,
below), sampled from the model's view of each cycle. Besides them, each
run must reach its own coverage counts, or it fails: zero and period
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
trip filter at its largest length       ``TZ_FILT`` 255 and a pin held 300 clocks: no trip
                                        after 240 clocks, a cycle-by-cycle trip after 270
                                        (``TZ_STATE`` read back); the filter's run counter
                                        saturates at 255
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
``pwm_top_wide.runs``          the lines of ``pwm_top.runs``, on the bench built with
                               the widest CFG
============================== ========================================================

Measured figures
================

From ``make test`` (``make BUILD=... test-<bench>`` for one bench), on the
run lists above. A figure is printed by the bench as a TARGET line.

================================== =============================== ==========================================
figure                             required                        measured (``make test``)
================================== =============================== ==========================================
duty and dead time exact to one    the model in every cycle        pwm_top: every output equal to the model
clock                                                              in 1,404,559 of 1,404,559 cycles (8 runs);
                                                                   pwm_top_wide: 1,626,587 of 1,626,587
                                                                   (8 runs); unit benches: 900,000 of
                                                                   900,000 cycles each (time base, dead
                                                                   band, interlock with 4 instances)
shadow values only at the selected the model in every cycle        in the cycle counts above; shadow writes
boundary                                                           in a boundary cycle and write-then-read of
                                                                   CMP_ACT and PERIOD_ACT in every run
trip to outputs off, synchronized  at most 3 clocks (plus the      worst 3 clocks beyond the filter, over 224
path                               filter length)                  measured trips in pwm_top and 318 in
                                                                   pwm_top_wide (one-shot and
                                                                   cycle-by-cycle; filter 0, 3 and 255 in
                                                                   the directed runs, 0 to 30 in the
                                                                   random)
trip to outputs off, asynchronous  no clock edge                   every pin off 1 time unit after the trip
path                                                               pin rises with the clock stopped, 4 of 4
                                                                   in each of the 2 directed runs of both
                                                                   top benches, no edge
high and low side on together      never                           0 cycles in every run of pwm_top,
                                                                   pwm_top_wide and pwm_interlock
                                                                   (1,199,996 pair-cycles a run there)
side on within the minimum dead    never                           0 cycles in the same runs; shortest
time after the other turned off                                    both-off gap at the pins 8 clocks
                                                                   (CFG.min_dead 8) over 18,480 changes of
                                                                   side in pwm_top, 2 clocks (CFG.min_dead
                                                                   2) over 153,109 in pwm_top_wide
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

The trip latency is measured on the pairs whose trip actions are both
off (a side held or forced on by its action stays on by design); every
other pair and every other trip is checked cycle by cycle against the
model.

The 17 runs of the four original run lists take about 25 s of CPU
together (the builds apart; the pwm_top build takes about a minute). The
eight pwm_top_wide runs add about 65 s of CPU and its build about a
minute.

Proofs
======

Run by ``make formal`` (every ``formal/*/*.sby``); each is a SymbiYosys
run through ``read_slang`` with the checker's immediate-form clocked
assertions. Each script reads the RTL from the block's file list
(``read_slang -f rtl/pwm/pwm.f``, with ``rtl/common`` and ``rtl/pwm``
copied whole into the run's folder), so a new RTL file is named once, in
``rtl/pwm/pwm.f``; the top benches read it the same way
(``-f rtl/pwm/pwm.f`` in ``tests/pwm/top/tb.f``).

================================= ================================ ======= ===== ================ ====== =========
proof                             scope                            mode    depth engine           result time
================================= ================================ ======= ===== ================ ====== =========
``pwm_interlock_prove``           pwm_interlock alone, M = 8, free prove   24    smtbmc bitwuzla  PASS   1 s
                                  requests and resets
``pwm_interlock_min1_prove``      pwm_interlock alone, M = 1       prove   4     smtbmc bitwuzla  PASS   1 s
``pwm_shoot_through_prove``       whole block, default CFG         prove   12    smtbmc bitwuzla  PASS   5-7 s
                                  (3 pairs, 2 trips, M = 8)
``pwm_shoot_through_wide_prove``  whole block, 8 pairs, 8 trips,   prove   12    smtbmc bitwuzla  PASS   10 s
                                  M = 2
``pwm_interlock_cover``           6 covers on the interlock        cover   30    smtbmc bitwuzla  PASS   1-2 s
                                  harness
``pwm_top_cover``                 5 covers on the block harness    cover   40    smtbmc bitwuzla  PASS   116-117 s
================================= ================================ ======= ===== ================ ====== =========

The proves are k-induction proofs (``successful proof by k-induction``):
the assertions hold in every reachable state, not only up to the depth.
The covers are reached from reset with the assertions on: on the
interlock, both sides on, a turn-on exactly 8 clocks after the other side
turned off, a side turning off, a suppression with a side on, a
suppression of a request for both sides at once; on the block, through
bus writes alone, each side of pair 0 turning on and off, and a
suppression on pair 0 shown by the interrupt (the cover run restricts
IRQ_EN writes to that bit). Times are wall-clock on a shared machine, from
two ``make formal-<name>`` runs of each on the scripts that read the file
list (the earlier scripts, with the files listed, took 1 to 230 s).

The block proof has free bus requests in every cycle, so it covers every
register content the bus can reach (any mode, any delay, any trip action,
OE, forces), and free trip and sync inputs and resets. It does not model
metastability (the synchronizers are two ideal flops) and checks the pins
at clock edges; the asynchronous gate can only turn outputs off, which
the clock-stopped test checks between edges.

Second configuration at top level
=================================

``tests/pwm/top_wide/tb.f`` builds the same top bench with
``PWM_TB_WIDE_CFG`` defined: its CFG is then ``CFG_WIDE`` of
``formal/pwm/pwm_top_formal_pkg.sv``, the configuration the wide block
proof (``pwm_shoot_through_wide_prove``) covers, taken from that package
so the simulated and the proved CFG cannot drift apart. Bench
``pwm_top_wide`` runs the lines of ``pwm_top.runs`` (``pwm_top_wide.runs``)
in ``make test``.

============== ============ ============ ====================================================
field          default      wide         why the wide value
============== ============ ============ ====================================================
num_ch         3            8            every channel block of the register map
num_trip       2            8            every trip input of the register map
min_dead       8            2            the interlock and the clamp near their floor
trip_ost_en    0xFF         0x00         out of reset every trip is a cycle-by-cycle trip
trip_cbc_en    0x00         0xFF         without the asynchronous gate: the other reset
trip_async_en  0xFF         0x00         value of every TZ_SEL field
trip_lock      0x00         0x00         (the proof covers no locked input)
============== ============ ============ ====================================================

The bench needed three changes to run it, none in what it checks: with
eight channels the bad-address draw takes 0x200 and above instead of a
channel block above ``CFG.num_ch`` (there is none); a trip in the dead
time is raised within its first two clocks when the dead time is that
short; and the trip latency is measured on the pairs whose trip actions
are both off, where it used to wait for a program with every action off
(with eight channels that almost never happens).

Coverage
========

``make coverage`` (``make coverage-pwm`` for this block) rebuilds the
pwm benches, the three unit benches and both top benches, with the test
flags plus ``--coverage-line --coverage-user`` and the exclusions of
``tests/pwm/coverage.vlt``, runs each bench's whole run list (each run
writes its own data file) and merges the data with ``verilator_coverage``.
The line and branch figures of every file of ``rtl/pwm/pwm.f`` (rtl/common
is not counted) and the total come from lcov on the merged info file; the
covergroup bins from the merged data file. It fails below 90% on lines or
branches of any file or of the total, on a file without a row other than
``pwm_pkg``, on an unhit bin, and on a failed run. lcov counts a branch
separately for each copy of its module that Verilator builds (one per
parameter set, in each bench), so the branch totals are larger than the
branches in the source: pwm_interlock's 120 span the four minimum dead
times of its unit bench and those of the two top benches.

Exclusions
----------

``tests/pwm/coverage.vlt`` holds every exclusion, each with its reason.
The exclusions are line ranges, so they move with the RTL: ``make
coverage`` first checks (``make coverage-exclusions-pwm`` does it alone)
that each range still starts and ends where its reason says and that
every ``ifndef SYNTHESIS`` section of the file list has one, and fails
otherwise.

================================ ================================================
excluded                         reason
================================ ================================================
the ifndef SYNTHESIS section of  assertion-only code: the checks and the
every pwm file                   registers and decodes only they read;
                                 synthesis never sees it
the default arm of the channel   the channel offset is the word address masked
read case in ``pwm_regs``        to 0x01C and the case lists its eight values:
(one line)                       unreachable, present so that synthesis sees a
                                 full case
================================ ================================================

Figures
-------

From ``make coverage`` (``make coverage-pwm``): 25 runs of the five
benches (9 unit runs, 16 top-level runs), all passed.

================== ============== ===============
file               lines          branches
================== ============== ===============
pwm_pkg            no row         no row
pwm_interlock      13 of 13       120 of 120
pwm_timebase       73 of 73       174 of 174
pwm_compare        23 of 23       17 of 17
pwm_action         31 of 31       14 of 14
pwm_deadband       26 of 26       66 of 66
pwm_trip           13 of 13       32 of 32
pwm_event          17 of 17       11 of 11
pwm_regs           128 of 128     57 of 57
pwm                11 of 11       12 of 12
total              335 of 335     503 of 503
                   (100%)         (100%)
================== ============== ===============

Before the exclusions, a first run (the top bench alone) left two points
unhit: the unreachable default arm above, and the filter's saturation at
255 in ``pwm_trip``, a reachable branch, which the directed run's
largest-filter trip now takes.

The run took 110 to 235 s of wall time and 290 to 345 s of CPU on the
shared 8-core machine (load average 12 to 18).

Cover points
------------

The test plan's cover points are covergroups of the top bench
(``tb_pwm_top``), sampled in every cycle from the model's registers
before its edge and its coverage view after it (the model equals the pins
in every cycle, so this is what the block did). A build without
``--coverage-user`` samples them and records nothing. Both top benches
sample them; the data are merged, so the per-input bins of the wide
bench's trip inputs 2 to 7 count there.

=================== ===================================================== =====
covergroup          bins                                                  bins
=================== ===================================================== =====
cg_timebase         both counter modes at their zero and period events,   10
                    crossed; prescale 1 and more
cg_load             every load mode moving a new value into compare A     20
                    and B (at zero, at period, both at zero, both at
                    period, immediate) and the global lock holding one
                    at its boundary, crossed with the compare
cg_action           every action-qualifier event deciding an output       29
                    (zero, period, CAU, CAD, CBU, CBD) crossed with every
                    action (clear, set, toggle); outputs A and B
cg_deadband         each dead-band mode turning each side on:             17
                    complementary and inverted complementary with source
                    A and B, independent sides
cg_trip_pin         each trip input starting each kind of trip: one-shot, 44
                    cycle-by-cycle, asynchronous gate, filtered hit with
                    neither latch (status only); 2 inputs in pwm_top, 8
                    in pwm_top_wide
cg_trip_soft        software force of a one-shot and of a cycle-by-cycle  4
                    trip, a one-shot cleared, a cycle-by-cycle trip
                    released at the period start
cg_trip_action      each trip action (off, on, hold, the spare off code)  14
                    on each side, at the start of a trip
cg_sync_in          sync events from the pin and from software, with and  8
                    without a phase load
cg_phase_load       the direction a phase load takes: up mode; up-down at 5
                    0, at or above the period, PHSDIR up and down
cg_sync_out         each sync-out selection pulsing (sync event, zero,    4
                    compare B of channel 0) and a source event with the
                    output off
cg_soc              every ADC event selection of both outputs: off with   14
                    the counter at its value, up, down, either
cg_soc_prescale     every match of both outputs that pulses (prescale 0,  11
                    prescale above 0) or is skipped by the prescale
=================== ===================================================== =====

Covergroup bins: 180 of 180 hit (``make coverage``), none listed as
allowed unhit. The fewest hits: the per-input trip bins of inputs 2 to 7
(pwm_top_wide only), 157 to 1,187 each; a phase load at 0 in up-down
mode, 283; every bin hit at least 157 times.

Netlist tests
=============

``make pnr-pwm`` ends with ``netlist-pwm`` (alone: ``make netlist-pwm
GL_NETLIST=<netlist>``), on the flow's synthesized netlist of the default
CFG. Replay: a pwm_top run (``+seed=3 +programs=10 +ops=400``, 30,707
cycles with trips of both kinds, asynchronous blanking and 48 resets)
recorded at the pins of the RTL is replayed against the netlist flattened
with the cells' Liberty functions (Verilator): 184,236 pin compares, 0
differences. From unknown values (Icarus with the platform's cell
models): every side is off at the asynchronous reset with no clock edge
and every output is known from then on (1,489 of 1,489 checks); channel 0
(period 100, CMPA 40, dead time 8) has its high side on 320 and its low
side on 520 cycles in 10 periods, hand values from this specification,
and ``trip_i[0]`` with the clock stopped turns every side off.

Mutants
=======

``make mutants`` (``make mutants-pwm`` for this block) applies the 20
one-line RTL faults of ``tests/cases/pwm.mutants``, each a deliberate test
bug, to its own copy of the tree (never to the product), builds the bench
named in its row there and runs the named line of that bench's run list
(``tests/tools/run_mutants``). A fault is killed when that run fails by
its own checks; a build error or a wall-clock time-out is no kill, and
the target fails on either, on any survivor that is not one of at most
two waived rows, and on a row whose old text no longer stands at its
line.

The lines were drawn once with ``shuf`` (random source ``yes 20261219``)
from the candidate list of ``tests/tools/mutant_lines pwm`` (every
synthesizable statement line of rtl/pwm, assertion sections left out,
classed control or data, with pwm's own control signal names added),
keeping the lines that end a statement, 10 from each class; the table's
header gives the commands. The new text of each row was then written as a
plausible one-line design slip at that line.

Result of ``make mutants-pwm``: 19 killed, 0 survived, 1 waived as
equivalent. The first check that failed in each run:

=== =================== ======= ======================================== =================================
id  line                class   test run                                 first check that failed
=== =================== ======= ======================================== =================================
c01 pwm_timebase.sv:184 control pwm_timebase +seed=1 +cycles=300000      model compare (direction)
c02 pwm_compare.sv:78   control pwm_top +seed=1 +directed                assertion a_events_in_entry
c03 pwm_timebase.sv:76  control pwm_timebase +seed=1 +cycles=300000      model compare (counter)
c04 pwm_compare.sv:46   control pwm_top +seed=1 +directed                assertion a_cmpa_boundary
c05 pwm_timebase.sv:97  control pwm_timebase +seed=1 +cycles=300000      model compare (direction)
c06 pwm_compare.sv:79   control pwm_top +seed=1 +directed                model compare (pins)
c07 pwm_timebase.sv:174 control pwm_timebase +seed=1 +cycles=300000      model compare (events)
c08 pwm_timebase.sv:178 control pwm_timebase +seed=1 +cycles=300000      model compare (counter)
c09 pwm_timebase.sv:163 control pwm_timebase +seed=1 +cycles=300000      model compare (direction)
c10 pwm_regs.sv:316     control pwm_top +seed=2 (random)                 model compare (COUNT read)
d01 pwm_regs.sv:420     data    pwm_top +seed=1 +directed                model compare (CMP_ACT read)
d02 pwm_action.sv:42    data    pwm_top +seed=1 +directed                model compare (pins)
d03 pwm_timebase.sv:123 data    pwm_timebase +seed=1 +cycles=300000      model compare (counter)
d04 pwm_compare.sv:72   data    pwm_top +seed=1 +directed                model compare (pins)
d05 pwm_timebase.sv:82  data    pwm_timebase +seed=1 +cycles=300000      survived: waived, equivalent
d06 pwm_compare.sv:88   data    pwm_top +seed=1 +directed                model compare (CMP_ACT read)
d07 pwm_action.sv:28    data    pwm_top +seed=1 +directed                assertion a_change_only_on_event
d08 pwm_compare.sv:42   data    pwm_top +seed=1 +directed                assertion a_cmpa_boundary
d09 pwm_compare.sv:70   data    pwm_top +seed=1 +directed                model compare (CMPA read)
d10 pwm_action.sv:45    data    pwm_top +seed=1 +directed                assertion a_cbd_priority
=== =================== ======= ======================================== =================================

The ``+directed`` runs are ``+seed=1 +directed +programs=10 +ops=300``,
the random one ``+seed=2 +programs=60 +ops=500``. d05 changes the default
``step_value = cnt_q`` at the top of the time base's ``always_comb`` to
``'0``; both modes' branches assign ``step_value`` on every path below
it, so the default is never read. eqy proved the changed unit equal to
the original (gold and gate read with ``read_slang -DSYNTHESIS`` and
``prep -flatten``, strategy sby with smtbmc bitwuzla: every partition
proved), and Yosys' ``equiv_make``, ``equiv_simple`` and ``equiv_induct``
agree (202 of 202 equivalence cells proved; the same script leaves 16
unproven on d03's change, a check that the method can fail).

Asynchronous trip gate: routed delay
====================================

``make pnr-pwm`` ends with ``flow/tools/flow_report.py trip`` on the
routed database: OpenSTA with the flow's extracted parasitics, both
corners, every path from a ``trip_i`` pin to a ``pwm_hi_o`` or
``pwm_lo_o`` pin (no clock on the way). The bound is read from the
flow's SDC: the ``set_max_delay`` of those paths less the PWM pins'
maximum output delay, which STA subtracts from it, and less the trip
pins' maximum input delay, which STA adds to the path's arrival; the
measured delay is the arrival less that input delay (Interfaces,
Timing). It fails when a corner's worst path exceeds the
bound, when a PWM pin has no timed path from a trip pin, or when the
bound or the paths cannot be read.

On the routed layout of the default CFG (``make pnr-pwm``):

====== ============ ================================== ======== ============
corner worst delay  worst path                         bound    slack
====== ============ ================================== ======== ============
WC     195.0 ps     ``trip_i[0]`` to ``pwm_lo_o[2]``   1,000 ps +805.0 ps
BC     90.0 ps      ``trip_i[0]`` to ``pwm_lo_o[2]``   1,000 ps +910.0 ps
====== ============ ================================== ======== ============

All six PWM pins have a timed path from the trip pins. The figures are of
the layout with a minimum delay on every port; on the layout before it
the worst paths were 193.9 ps at WC and 89.0 ps at BC and passed five
cells: the input
buffer, the AND-OR of the trip pins with ``ASYNC_EN``, a buffer the
placer added, the gate of the output register (a NOR2) and the output
buffer.

Deliberate test bugs, by hand
=============================

Before the mutant table, eleven deliberate test bugs were applied by hand.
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
  the benches, the proofs, the coverage runs or the mutants on the run
  lists above, at either top-level CFG.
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

- Two CFGs are simulated at the top level and proved at the block level,
  the default and the widest (Second configuration at top level); the
  interlock alone is simulated with four minimum dead times and proved
  with two.
- ``CFG.trip_lock`` is 0 in both: no bench and no proof sets a locked
  trip input, so the clamp of ``TZ_SEL`` to ``CFG.trip_lock`` runs only
  with an empty floor (its RTL assertion holds trivially) and the model
  has no term for it.
- Reset pulses that end between two clock edges are exercised only in the
  pwm_interlock bench: at the top level the reset synchronizer's own
  assertion sees a reset only at edges.
- The asynchronous path is checked for logic in simulation, and for delay
  only by the layout's timing (``make pnr-pwm``, above), not by a test.
- The trip latency figure is measured on the trips that meet its
  conditions (synchronized-only pin, no trip active, a pin on in a pair
  whose trip actions are off, no bus write meanwhile); every other trip
  is still checked cycle by cycle against the model.
- Line and branch coverage say how much of the code ran and which way
  each decision went, not that every expression took every value.
