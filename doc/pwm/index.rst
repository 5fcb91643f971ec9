=================
pwm specification
=================

pwm is a PWM generator for the half bridges of a motor or brake stage:
``NUM_CH`` channel pairs (a high-side and a low-side output each) from one
16-bit time base, with compare shadows, action qualifiers, dead band, a
shoot-through interlock as the last stage of every pair, trip zones,
phase synchronization and ADC start-of-conversion events. It is a block
of its own: it needs only the shared primitives in ``rtl/common/``.

This is version 1.0 of the block (``ID`` reads version 0x01): every
feature below is built, simulated against the model at the default and
the widest CFG, measured by ``make coverage``, proved where the
specification asks, and run against the mutant table (Verification).

================ ===========================================================
item             figure
================ ===========================================================
clock            one, 400 MHz on ASAP7 (2,500 ps)
reset            ``rst_ni``, active low, asserted asynchronously, released
                 through the two-flop reset synchronizer
channels         ``CFG.num_ch`` pairs, default 3, at most 8
time base        16-bit counter, prescaler 1 to 256, up or up-down
compares         A and B per channel, 16 bits, shadowed, four load modes
dead band        rising and falling delays of 10 bits (clocks), never
                 below ``CFG.min_dead`` (default 8 clocks, 20 ns)
interlock        never both sides on; each side off for at least
                 ``CFG.min_dead`` clocks after the other turned off
trip inputs      ``CFG.num_trip``, default 2, at most 8; synchronized and
                 filtered path (one-shot, cycle-by-cycle) and an
                 asynchronous path that needs no clock
events           two ADC start-of-conversion outputs, every 1st to 16th
                 match
bus              the companion blocks' register bus (``cmn_pkg``)
================ ===========================================================

============================================== ==============================================
page                                           content
============================================== ==============================================
`Architecture <architecture.rst>`_             block diagram, units, time base, compares,
                                               action qualifier, dead band, interlock, trip
                                               zones, events, latencies, the cycle model
`Registers <registers.rst>`_                   register map, fields, access, reset values,
                                               side effects, bus errors
`Interfaces <interfaces.rst>`_                 ports, parameters, the package, unit ports,
                                               I/O timing budget
`Verification <verification.rst>`_             unit and top-level tests at two CFGs, proofs,
                                               coverage, mutants, the trip gate's routed delay
============================================== ==============================================

Targets
=======

The requirement's figures. The measured column names the make target that
measured each figure, from the runs of the current run lists.

======================= ============================================= =====================================
target                  required                                      measured
======================= ============================================= =====================================
duty and dead time      exact to one clock against the model in       pins equal to the model in every
                        every cycle                                   cycle: 1,404,559 cycles over the
                                                                      eight runs of the default CFG and
                                                                      1,626,587 over the eight of the
                                                                      widest (``make test``, benches
                                                                      pwm_top and pwm_top_wide); time
                                                                      base, dead band and interlock equal
                                                                      to their models in every cycle
                                                                      (unit benches)
shadow loads            new values take effect only at the            part of the same per-cycle model
                        selected boundary                             comparison (benches pwm_top and
                                                                      pwm_top_wide)
trip, synchronized      pins off at most 3 clocks after the trip      worst 3 clocks beyond the filter
path                    pin is sampled high (filter length 0; the     over 542 measured trips (``make
                        filter adds its length ``F``)                 test``, benches pwm_top and
                                                                      pwm_top_wide)
trip, asynchronous      pins off with no clock edge                   4 of 4 with the clock stopped in
path                                                                  each directed run (``make test``,
                                                                      benches pwm_top and pwm_top_wide);
                                                                      routed pin to pin 195.0 ps at WC and
                                                                      90.0 ps at BC, bound 1,000 ps
                                                                      (``make pnr-pwm``)
shoot-through           high and low side never on together: an       0 cycles with both on in every run
                        assertion in every cycle of every test and    of both CFGs (``make test``);
                        a proof for any register contents and inputs  proved by k-induction for the top
                                                                      level (default and widest CFG) and
                                                                      the interlock alone (the pwm proofs
                                                                      of ``make formal``)
coverage                90% of lines and branches, every exclusion    lines 335 of 335, branches 503 of
                        with a reason; the test plan's cover points   503 of rtl/pwm; covergroup bins 180
                                                                      of 180 (``make coverage``)
mutants                 20 one-line faults, each killed or, at most   19 killed, 1 waived as equivalent
                        2, waived as equivalent with a reason         (proved by eqy), 0 survived
                                                                      (``make mutants``)
clock                   400 MHz on ASAP7 at both corners, routed, no  met after routing, with a minimum
                        DRC, no negative setup or hold slack          delay on every port: 5,648 nets
                                                                      routed, 0 router DRC violations,
                                                                      worst setup slack +589.0 ps at WC
                                                                      and +910.3 ps at BC, worst hold
                                                                      slack +36.8 ps at WC and +8.3 ps
                                                                      at BC (input-port paths); 5,992
                                                                      cells, 725.4 um2
                                                                      (``make pnr-pwm``)
netlist                 the flow's netlist passes a top-level test    replay of a pwm_top run: 184,236
                        and starts from X with every output known     pin compares, 0 differences; from
                                                                      unknown values every output known
                                                                      (``make pnr-pwm``)
======================= ============================================= =====================================
