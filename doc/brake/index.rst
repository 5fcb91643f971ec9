===================
brake specification
===================

brake drives a holding brake through two switches in series: a high
side (channel A) and a low side (channel B). The brake engages when its
coil is not energized; the coil is energized only when both switches
are on. Two independent command inputs must both ask for release; the
block pulls the coil in at full voltage, then holds it with the low side
chopping, reads back each switch, tests each with short off-pulses,
watches a heartbeat, and on any fault turns both switches off within one
clock and keeps them off until a keyed clear made while both commands
ask for engage. It is a block of its own: it needs only the shared
primitives in ``rtl/common/``.

================ ===========================================================
item             figure
================ ===========================================================
clock            one, 400 MHz on ASAP7 (2,500 ps)
reset            ``rst_ni``, active low, asserted asynchronously, released
                 through the two-flop reset synchronizer; reset latches
                 the fault (restart interlock from power-up)
commands         two, asynchronous; each channel synchronizes and filters
                 both on its own (length ``CFG.cmd_filt``, default 4)
times            28-bit clock counts (at most 0.67 s at 400 MHz), each
                 clamped into a CFG floor and ceiling
hold chop        low side only; period 32 steps of HOLD_STEP clocks, duty
                 HOLD_DUTY steps (default 8 to 24 of 32)
readback         per switch, settle time after each change, chop compared
                 at its stable points
test pulses      per switch in turn, TP_WIDTH clocks every TP_PERIOD,
                 checked by the feedback falling
heartbeat        toggling input, timeout HB_TIMEOUT
fault            both switches off in the cycle after detection; two latch
                 flops; cause record per channel; keyed clear
bus              the companion blocks' register bus (``cmn_pkg``)
================ ===========================================================

============================================== ==============================================
page                                           content
============================================== ==============================================
`Architecture <architecture.rst>`_             block diagram, units, reset, the timing
                                               rules exact to the clock, independence
`Registers <registers.rst>`_                   register map, fields, clamps, key, lock,
                                               bus errors, status
`Interfaces <interfaces.rst>`_                 ports, CFG struct and rules, the package,
                                               unit ports, I/O timing budget
`Verification <verification.rst>`_             benches, models, checks, directed corners,
                                               upset campaign, proofs
============================================== ==============================================

Targets
=======

The requirement's figures. The measured column names the make target that
measured each figure.

========================== ============================================= ==================================
target                     required                                      measured
========================== ============================================= ==================================
fault to both switches off at most 2 clocks from the detection cycle, on 1 clock by design, proved
                           every fault of the random runs                (``brake_fault_prove``); worst 1
                                                                         clock over 257,146 detections in
                                                                         the random runs (``make test``,
                                                                         bench brake_top)
stuck-on switch            detected within one test period               39 of 39 switches stuck from the
                                                                         turn-on found within one period; a
                                                                         later stick within T + (check -
                                                                         start), Architecture rule 11
                                                                         (``make test``, bench brake_top)
stuck-off switch, broken   detected within the settle time               25 of 25 exactly SETTLE_TIME after
feedback wire                                                            the turn-on (``make test``, bench
                                                                         brake_top)
no release without both    asserted in every cycle of every test; proved 0 of 1,286,560 cycles
commands                   by k-induction for any register contents and  (``make test``, bench brake_top);
                           inputs                                        proved by k-induction
                                                                         (``brake_safety_prove`` and
                                                                         ``_small``, ``make formal``)
one upset never energizes  0 cycles with both switches on while a        0 of 6,048 upsets, every flop bit
the coil uncommanded       command is at engage, over every flop bit at  at 8 workload points
                           several workload points or at least 2,000     (``make test``, bench
                           draws on fixed seeds, misses printed; a proof brake_upset); proved at coil level
                           where the solver manages it                   with one free upset of any
                                                                         register (``brake_oneflip_prove``
                                                                         and ``_small``, RTL), and per
                                                                         channel with its own and all
                                                                         shared flops free (the upset
                                                                         proofs)
discrepancy, settle,       exact to one clock against the model          every switch edge (3,220) and
pull-in, hold duty,                                                      every ``fault_o`` rise (227, by
heartbeat times                                                          cause) at the model's cycle
                                                                         (``make test``, bench brake_top)
clock                      400 MHz on ASAP7, pre-placement timing with   setup met before placement: worst
                           no negative slack                             slack +803.4 ps at WC on data pins;
                                                                         hold -10.0 ps at BC at one bus pin
                                                                         with ideal clocks, before the
                                                                         flow's hold repair (``make
                                                                         timing-brake``); not placed or
                                                                         routed
========================== ============================================= ==================================
