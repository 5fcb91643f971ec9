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

========================== ============================================= =====================
target                     required                                      measured
========================== ============================================= =====================
fault to both switches off at most 2 clocks from the detection cycle,    1 clock by design,
                           on every fault of the random runs             proved
                                                                         (``brake_fault_prove``);
                                                                         tests: to be filled
                                                                         (``make test``)
stuck-on switch            detected within one test period               to be filled
                                                                         (``make test``)
stuck-off switch, broken   detected within the settle time               to be filled
feedback wire                                                            (``make test``)
no release without both    asserted in every cycle of every test;        proved by k-induction
commands                   proved by k-induction for any register        (``brake_safety_prove``
                           contents and inputs                           and ``_small``, ``make
                                                                         formal``); tests: to be
                                                                         filled
one upset never energizes  0 cycles with both switches on while a        campaign: to be filled
the coil uncommanded       command is at engage, over every flop bit at  (``make test``, bench
                           several workload points or at least 2,000     brake_upset); proved
                           draws on fixed seeds, misses printed; a       at coil level with one
                           proof where the solver manages it             free upset of any
                                                                         register
                                                                         (``brake_oneflip_prove``
                                                                         and ``_small``, RTL),
                                                                         and per channel with
                                                                         its and all shared
                                                                         flops free (the upset
                                                                         proofs)
discrepancy, settle,       exact to one clock against the model          to be filled
pull-in, hold duty,                                                      (``make test``)
heartbeat times
clock                      400 MHz on ASAP7, pre-placement timing with   met before placement:
                           no negative slack                             worst setup slack
                                                                         +803.4 ps at WC on
                                                                         data pins (``make
                                                                         timing-brake``); not
                                                                         placed or routed
========================== ============================================= =====================
