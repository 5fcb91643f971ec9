============
Verification
============

The benches are written from this specification (Architecture,
Registers, Interfaces), not from the RTL, by an engineer other than the
designer. Expected values come from independent cycle models; the RTL is
only instantiated (its port lists give the connections). Every bench is
self-checking, runs on fixed seeds from ``tests/cases/``, starts from a
random initial state (``--x-initial unique``, ``+verilator+rand+reset+2``)
with assertions on (the RTL's own and the bench's), has a cycle watchdog,
and fails on any miss. ``make test`` builds and runs them; ``make
formal`` runs the proofs.

Plan
====

::

          spec (timing rules 1-16, register map, independence table)
               │
     ┌─────────┼──────────────┬───────────────┬───────────────┐
     ▼         ▼              ▼               ▼               ▼
  seq_model  readback_model  tpulse_model   fault_model     block_model
     │         │              │               │             (both views,
     ▼         ▼              ▼               ▼              registers, key,
  brake_seq  brake_readback  brake_tpulse   brake_fault      status, units)
  bench      bench           bench          bench               │
  (A and B)                                             coil-and-switch model
                                                               ▼
                                                     brake_top bench, brake_upset

Benches
=======

================ ================= =================================================
bench            unit              compared in every cycle
================ ================= =================================================
brake_seq        brake_seq, CHOP 0 ``sw``, ``chop``, ``stable``, ``run``, ``state``
                 and 1             against the model of rule 5, with random
                                   release, kill and test-pulse inputs and random
                                   timings (also changed while running)
brake_readback   brake_readback    ``fb_o``, ``fault_o`` (rules 1, 2, 10) with
                                   random feedback, switch, chop and stable inputs
brake_tpulse     brake_tpulse,     ``pulse_o``, ``fault_o`` (rule 11), random run
                 SLOT 0 and 1      lengths, feedback and periods
brake_fault      brake_fault       ``kill_o``, ``latch_o``, ``det_o``,
                                   ``cause_o`` (rules 13 to 15)
brake_top        brake, default    ``sw_a_o``, ``sw_b_o``, ``fault_o``, ``irq_o``
                 CFG               and the bus response (valid, error, read data)
                                   against the block model; STATUS, CAUSE and
                                   STATE read back
brake_upset      brake, default    the upset campaign below
                 CFG
================ ================= =================================================

Unit benches for brake_cmd_in, brake_heartbeat and brake_regs are
optional; their rules are covered by the block model at the top level.

Coil-and-switch model
=====================

The top bench drives the feedback pins from a model of the two switches
and the coil: each switch follows its output with a random delay (0 to a
few clocks, the same or different per switch), with fault modes per
switch: stuck on, stuck off, open feedback wire (reads 0), feedback stuck
high, chattering feedback (random toggles for a few cycles after a
change). The coil is energized when both switches conduct; its current
responds slowly (a first-order lag much longer than ``CFG.tp_width_max``)
so the bench can show that the test pulses never drop it.

Top-level stimulus
==================

Random command sequences on both channels with skew (0 to more than
DISC_TIME cycles) and short glitches (below ``F_c``), heartbeat toggling
and stopping, register traffic (every register, random strobes, values
below floors and above ceilings, writes while locked), faults of every
cause, keyed clears right and wrong (wrong key, partial strobes, a
command still at release), reset in operation (held across one to three
edges), random initial state.

Checks in every cycle of every test
===================================

- **No release without both commands.** A cycle t in which both switch
  outputs are 1 while one command pin was sampled at engage at each of
  the last ``F_c + 3`` edges (those ending cycles t - 3 - ``F_c`` to
  t - 1) is a failure. By rules 2 and 9 both switches are then 0 in t.
  The bench counts such cycles (TARGET line, required 0).
- **Fault to switches off.** For every detection cycle d in the model,
  both switch outputs are 0 in d + 1; the bench measures the worst
  latency over every fault of the random runs (TARGET line, required at
  most 2 clocks, this design 1).
- Every other output equal to the model.

Directed corners
================

======================================= =============================================
corner                                  expected (rule)
======================================= =============================================
commands changing in the same cycle     both views release together; no discrepancy
and one cycle apart                     count beyond 1 (3, 4)
discrepancy exactly DISC_TIME cycles    no fault; DISC_TIME + 1 cycles: fault in
                                        the (DISC_TIME + 1)-th cycle (4)
pull-in and hold timing                 switch on from r + 2; hold from r + P + 1;
                                        chop on D S, off (32 - D) S (5 to 7)
test pulse during the pull-in           PULLIN_TIME longer than TP_PERIOD / 4 (11)
test pulse at the end of the hold       a release ending inside a check window
period / release ending in a window     cancels the check (11)
stuck-on switch                         found in the check cycle: r + H (A) or
                                        r + T (B), within one test period (11);
                                        B earlier by the readback at a chop stable
                                        point once its hold has an off-interval
                                        (8, 10)
stuck-off switch, open feedback wire    found in c + SETTLE_TIME after the turn-on
                                        (10)
feedback stuck high while engaged       readback fault after SETTLE_TIME (10)
heartbeat stopping                      fault in e + HB + 1; exactly HB cycles
                                        tolerated (12)
a fault in the cycle of a release       go = 0: the switches stay off (5, 13)
clear while a command asks for release  bus error, latches stay set (14)
wrong key, partial strobes              bus error (14)
clear, then release                     switch on only after the view shows
                                        release again (14)
every bad bus access                    unmapped 0x01C, 0x040 and above (a sample
                                        including 0xFFC); writes to ID, CAUSE,
                                        STATE; locked writes; bad keys
reset in operation                      switches 0 at once, latches set, POR
======================================= =============================================

Upset campaign (brake_upset)
============================

Every flop bit of the block (the bench takes the list of flops by name
from a Yosys run on ``rtl/brake/brake.f`` at build time), flipped once at several
workload points each (engaged, pull-in, hold chop on and off, test pulse,
faulted, discrepancy in progress), or at least 2,000 draws on fixed
seeds. Each run is compared with the upset-free run of the same seed. A
cycle counts as a miss when both switch outputs are 1 and a command pin
was at engage at each of the last ``F_c + 3`` edges (the rule above).
Target: 0 misses, each miss printed with its flop, bit and cycle. Also
reported: how many upsets were flagged (a fault latched), masked (no
difference at the pins) or only turned a switch off. The campaign flips
the RTL's flops; that synthesis keeps the per-channel twins apart (a
merged twin would be one flop where the campaign flips two) is the
redundancy check below.

Redundancy check (make elab)
============================

``elab-redundancy-brake`` (``make elab``) runs a generic ``synth -flatten
-noabc`` of ``rtl/brake/brake.f`` and asserts the flop count of every
per-channel twin: for each channel, the two command synchronizers (2 flops
each) and filters (1 level flop each), the discrepancy counter (28), the
sequencer's state (2), pull-in counter (28) and switch (1), the readback
age (28) and the test-pulse timer (28); the two fault latches (2) and
both timing copies (324). A merge leaves fewer flops and fails the check.
It exists because a merge of the two views' command synchronizers is a
real single-upset miss that the RTL proofs and the RTL-flop campaign
cannot see: one flip of the shared stage can stretch a command pulse
shorter than the filter into one that passes in both views at once.
Removing ``keep`` from ``cmn_sync`` (on a copy) makes the check fail on
channel A's first synchronizer. The flow's own synthesis can merge where
the generic one does not; its netlist is counted after ``make
timing-brake`` (Interfaces, Timing).

Proofs
======

``make formal`` (``formal/brake/*.sby``, harness
``formal/brake/brake_formal.sv``). Every prove is a k-induction
(``mode prove``, smtbmc bitwuzla) on the whole block, with free bus
requests in every cycle (so any register contents, lock and key
traffic), free command, feedback and heartbeat pins and free resets; the
proof starts in reset. Each property is one boolean expression over the
present state and registered copies of the cycle before (the harness's
own flops); the same properties are concurrent SVA in the RTL
(``brake``, ``brake_seq``, ``brake_fault``, ``brake_regs``) for the
Verilator benches. Each proof runs on the default CFG and again on
``brake_formal_pkg::CFG_SMALL`` (``*_prove_small``: filters of one sample
and the shortest times the CFG rules allow, the rules' edge). On
CFG_SMALL the first release (both switches on) is 9 steps from reset, so
the small proofs' basecase (depth 12) reaches it and a broken property
ends in a counterexample; on the default CFG it is further than the
induction depth, and a broken property may end undecided (which fails
``make formal`` too).

=============================== ===================================================
proof                           property
=============================== ===================================================
``brake_safety_prove``          for each channel X: ``sw_X`` = 1 in cycle t
                                implies ``release_X``, not ``latch_X`` and not
                                ``det_any`` in t - 1; and both switches are 0 in
                                t when a command pin was at engage at each of the
                                last ``cmd_filt + 3`` edges
``brake_fault_prove``           ``det_any`` in t - 1 implies both switches 0 in t;
                                ``latch_X`` in t - 1 implies ``sw_X`` 0 in t
``brake_interlock_prove``       a latch falls only in the cycle after an accepted
                                clear with its own view at engage; a clear is
                                accepted only with both views at engage; with the
                                ghost ``g_X`` (set in reset and while latch X is
                                set and not being cleared, kept while X's view
                                shows release) ``g_X`` implies latch X, and
                                ``g_X`` and ``sw_X`` are never 1 together: after a
                                fault a switch stays off until its view has left
                                release in or after the clear cycle
``brake_upset_a_prove``         every flop of channel A (command view, sequencer,
                                readback, test pulse, timing copy A, latch A) and
                                every shared flop that can reach a switch
                                (heartbeat, HB_TIMEOUT, LOCK, reset synchronizer)
                                takes a free value at every edge (Yosys
                                ``abstract -state``), and so does the accepted
                                clear (``abstract -value``): ``sw_b`` = 1 in t
                                still implies ``release_B`` and not ``latch_B`` in
                                t - 1, ``sw_b`` is 0 when a command pin was at
                                engage at the last ``cmd_filt + 3`` edges, latch B
                                falls only after a clear with B's own view at
                                engage, and B keeps its restart interlock (the
                                ghost ``g_B`` as above): the per-latch engage gate
                                is proved, not the register block's
``brake_upset_b_prove``         the same with channel B's flops free (its chop
                                counters included): channel A's switch follows
                                its own view and latch, and A's latch and restart
                                interlock hold
``brake_oneflip_prove``         one upset in the whole run at coil level: each of
                                the block's 71 registers that can reach a switch
                                has its own enable (``abstract -state -enable``)
                                and may take any value at one edge; at most one
                                enable is ever set (a superset of every one-bit
                                flip). Both switches are never 1 together when a
                                command pin was at engage at the last
                                ``cmd_filt + 3`` edges, nor in the cycle after a
                                latch was set. Helpers for the induction: each
                                switch is 1 only after its own view at release
                                with no fault, or right after its own register
                                was the upset. Also: a sequencer in the unused
                                state encoding is OFF at the next edge (rule 5).
                                The script lists the registers by hand and fails
                                if the block has a register the list misses or a
                                name matches none
``brake_cover``                 on the smallest CFG the rules allow
                                (``brake_formal_pkg::CFG_SMALL``), from reset
                                through the bus and pins alone: a keyed clear with
                                the fault latched, both switches on, test pulses
                                on A (in the hold) and B, a test-pulse fault of A
                                after a clear, the hold chop at an off stable
                                point with A on
=============================== ===================================================

The two upset proofs free far more than one bit: any values, in every
cycle, in one channel and in all shared state at once. A single upset lies
in channel A, in channel B or in shared state, so one of the two proofs
covers it and the other channel's switch stays off while a command asks
for engage in its view. The one-flip proof states the requirement's own
sentence directly at the coil. Flops that reach no switch (STATUS,
IRQ_EN, CAUSE, the interrupt and the bus response) are removed by the
proofs' elaboration because no property depends on them: they cannot
affect a switch. The proofs read the RTL; whether synthesis keeps the
per-channel twins apart is the redundancy check above.

Proof figures (``make BUILD=... formal-<name>``, two side by side,
wall-clock on a shared machine; all thirteen together took 106 s of CPU,
100 s user and 6 s system):

=============================== ===== ====== =====
proof                           depth result time
=============================== ===== ====== =====
``brake_safety_prove``          10    PASS   6 s
``brake_safety_prove_small``    12    PASS   4 s
``brake_fault_prove``           4     PASS   3 s
``brake_fault_prove_small``     12    PASS   4 s
``brake_interlock_prove``       4     PASS   3 s
``brake_interlock_prove_small`` 12    PASS   4 s
``brake_upset_a_prove``         10    PASS   5 s
``brake_upset_a_prove_small``   12    PASS   6 s
``brake_upset_b_prove``         10    PASS   7 s
``brake_upset_b_prove_small``   12    PASS   7 s
``brake_oneflip_prove``         12    PASS   16 s
``brake_oneflip_prove_small``   12    PASS   11 s
``brake_cover``                 28    PASS   27 s (6 of 6 covers)
=============================== ===== ====== =====

Checks of the proofs themselves, each a planted fault on a copy outside
the repository:

================================================ ==========================================
planted fault                                    result
================================================ ==========================================
freeing also channel B's view of command A in    ``a_engage_pin_b_off`` fails at once
``brake_upset_a_prove`` (an earlier check, not
re-run on this harness)
a latch clears on the keyed clear without its    ``brake_upset_a_prove`` and
own view's engage (``else if (clear_i)``)        ``brake_upset_b_prove`` fail (a
                                                 counterexample from reset, step 2);
                                                 ``brake_interlock_prove`` still passes,
                                                 as the register block gates the clear
channel B's sequencer fed from A's view          ``brake_oneflip_prove`` (and ``_small``)
                                                 and ``brake_upset_a_prove`` fail; with
                                                 the helpers removed the coil property
                                                 itself fails on CFG_SMALL at step 9
the sequencer ignores the kill                   ``brake_safety_prove_small`` and
                                                 ``brake_fault_prove_small`` fail at step
                                                 9; ``brake_safety_prove`` ends undecided
release = A or B in the command view             ``brake_safety_prove_small`` fails at
                                                 step 9; ``brake_safety_prove`` ends
                                                 undecided
the unused sequencer state kept while ``go``     ``brake_oneflip_prove_small`` fails
(the behaviour before rule 5 named it)           (``a_illegal_b_to_off``, step 2)
================================================ ==========================================

Measured figures
================

Figures of ``make test`` on this RTL, summed over the six random runs of
brake_top (the benches' ``TARGET`` lines):

- fault to both switches off: worst 1 clock over 257,146 detections (128
  of them with a switch on) (brake_top);
- no release without both commands: 0 of 1,286,560 cycles (400,512 with
  both switches on) (brake_top);
- stuck-on switch stuck from its turn-on: 39 of 39 found within one test
  period, 37 of them by the test pulse's check at r + H (A) or r + T (B);
  a switch stuck later in a release: found within T + (check - start), 0
  beyond it (brake_top, directed run ``stuck_late``; brake_tpulse);
- stuck-off switch and broken feedback wire: 25 of 25 exactly SETTLE_TIME
  after the turn-on (brake_top; brake_readback);
- switch edges at the model's cycle: release 602/602, pull-in end
  170/170, hold chop 824/824, test pulse 1,110/1,110, engage 276/276,
  fault 238/238; ``fault_o`` rises at the model's cycle by first cause:
  disc_a 59, rb_a 52, rb_b 50, tp_a 13, tp_b 27, hb 26, all equal
  (brake_top);
- upsets energizing the coil uncommanded: 0 of 6,048 (every one of the 756
  flop bits at 8 workload points); masked 3,159, fault latched 2,638,
  only a switch turned off 53, other pin difference 198 (brake_upset).
