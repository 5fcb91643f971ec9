=====================================
qei: quadrature encoder interface
=====================================

qei turns the A, B and index (Z) lines of an incremental encoder into a
32-bit position, index captures, a compare output and velocity figures,
read and written over the companion blocks' common register bus. It is a
block of its own: it shares only the primitives of ``rtl/common/`` (the
register-bus structs, the two-flop synchronizer and the reset
synchronizer) and nothing with echo-check.

================ ===========================================================
item             figure
================ ===========================================================
version          1.0
clock            one, ``clk_i``, 400 MHz on ASAP7
reset            ``rst_ni``, active low, asserted asynchronously, released
                 through a two-flop reset synchronizer
encoder pins     A, B, Z, asynchronous; two-flop synchronizer, inversion,
                 A/B swap, glitch filter (prescaler P = 1 to 256 clocks,
                 depth N = 2 to 16 samples)
decoder          quadrature x1, x2, x4; direction-count; up-count;
                 down-count; phase error detection
position         32 bits, wrap at MAX both ways, four reset modes,
                 software load, gated index
index capture    position and direction at each qualified index, 16-bit
                 index count, index-position error
compare          compare register with shadow, match event, output pulse of
                 1 to 65,536 clocks
velocity         unit timer (32-bit period) latching position and position
                 delta; edge-period capture timer (16 bits, clock
                 prescaler 2^k, edge prescaler 2^m) with overflow and
                 direction-change flags
events           ten sticky status bits, write-one-to-clear, enables,
                 ``irq_o``
bus              ``cmn_pkg`` register bus, 19 word registers, error
                 response on an unmapped address, a read-only register or
                 a reserved decoder mode
latency          pin edge to position register: N x P + 4 clocks
================ ===========================================================

============================================== ==============================================
page                                           content
============================================== ==============================================
`Architecture <architecture.rst>`_             block diagram, units, input path and filter,
                                               decoder, counter, index, compare, velocity,
                                               events, latency, simultaneous events
`Registers <registers.rst>`_                   register map, fields, reset values, side
                                               effects, bus behaviour and errors
`Interfaces <interfaces.rst>`_                 ports, parameters, the CFG struct, the package,
                                               every unit's ports, pin timing budgets and
                                               the timing targets
`Verification <verification.rst>`_             unit and top-level tests (two configurations),
                                               coverage and cover points, the count proof,
                                               mutants
============================================== ==============================================

Targets
=======

The requirement's figures; a measured figure names the make target that
measured it.

=============================================== ============================== ==============================
target                                          required                       measured
=============================================== ============================== ==============================
legal transitions counted                       every one, when each A/B state see the verification page
                                                lasts at least N x P + 2
                                                clocks
glitches counted                                none shorter than N x P clocks see the verification page
missed or extra counts over the random runs     0 / 0                          see the verification page
position, captures and velocity against the     equal in every cycle they are  see the verification page
model                                           read
clock                                           400 MHz on ASAP7 at both       met after routing, with a
                                                corners                        minimum delay on every port:
                                                                               worst setup slack +654.9 ps at
                                                                               WC, worst hold slack +6.8 ps at
                                                                               BC (an input-port path), no DRC
                                                                               violation (``make pnr-qei``)
line and branch coverage                        90% per file and in total      100.0% of 324 lines and of 359
                                                                               branches (``make
                                                                               coverage-qei``)
cover points                                    every bin hit, or listed with  57 of 57 bins hit (``make
                                                its reason                     coverage-qei``)
mutants                                         20 drawn one-line faults, at   20 of 20 killed, none waived
                                                most 2 waived as equivalent    (``make mutants-qei``)
decoder and counter proof                       k-induction                    proved (``make
                                                                               formal-qei_count_prove``)
=============================================== ============================== ==============================
