=====================
snslink specification
=====================

snslink is an SPI master that polls an absolute encoder or another sensor
and hands checked frames to the bus and to logic beside it: SCK divider,
CPOL and CPHA, chip select with programmable setup, hold and gap, frames
of 8 to 64 bits, an optional command word with its CRC, an optional
start-bit wait with timeout for BiSS-like sensors, MISO sampling delay
compensation, a bit-serial CRC of programmable width, polynomial, initial
value, final XOR and bit order, validity checks with a consecutive-error
counter and a link fault, triggers (single shot, periodic, external) and
a double-buffered result. It is a block of its own: it needs only the
shared primitives in ``rtl/common/``.

================ ===========================================================
item             figure
================ ===========================================================
clock            one, 400 MHz on ASAP7 (2,500 ps)
reset            ``rst_ni``, active low, asserted asynchronously, released
                 through the two-flop reset synchronizer
SCK              clk / (2 (SCK_DIV + 2)): clk/4 (100 MHz) to clk/514
frame            8 to 64 data bits; start-bit window 1 to 256 periods
command word     0 to 32 bits, MSB first, optional CRC of 3 to 16 bits
CS timing        setup, hold, gap 1 to 256 clocks each
MISO             two-flop synchronizer, sampled 1 to 32 clocks after the
                 SCK edge (COMP 0 to 31)
CRC              width 3 to 16, any polynomial, initial value, final XOR,
                 output reflection, field order, position and coverage
verdict          in the cycle after the last bit
triggers         single shot, periodic (24-bit timer, no jitter), external
                 (synchronized rising edge); a trigger during a frame is
                 ignored and counted
bus              the companion blocks' register bus (``cmn_pkg``)
================ ===========================================================

============================================== ==============================================
page                                           content
============================================== ==============================================
`Architecture <architecture.rst>`_             block diagram, units, exact frame timing,
                                               MOSI, MISO sampling, start bit, CRC
                                               definition, validity, triggers, results,
                                               lock, latencies, the cycle model
`Registers <registers.rst>`_                   register map, fields, access, reset values,
                                               side effects, bus errors, atomic reads
`Interfaces <interfaces.rst>`_                 ports, parameters, the package, unit ports,
                                               I/O timing budget
`Verification <verification.rst>`_             unit and top-level tests, sensor model,
                                               corners, targets, proofs
============================================== ==============================================

Targets
=======

The requirement's figures; each is measured by the make target named on
the Verification page.

======================= ============================================= =====================================
target                  required                                      measured
======================= ============================================= =====================================
CRC verdict             in the cycle after the last bit               4,346 of 4,346 frames (``make test``,
                                                                      bench snslink_top)
frame timing            setup, bits, hold, gap exact to one clock     0 mismatches in 4,093,685 cycles and
                        against the model in every mode               4,348 frames (``make test``, bench
                                                                      snslink_top); 0 in 1,949,124 cycles
                                                                      (bench snslink_timing)
corrupted frames        every one flagged in the random tests (bit    1,425 of 1,425 flagged, 0 of 2,762
                        flips, stuck MISO, missing start bit, sensor  clean frames flagged (``make test``,
                        error bits), no clean frame flagged           bench snslink_top)
CRC proof               bit-serial CRC equal to a behavioural CRC     equal for every width 3 to 16,
                        for every width and polynomial, frames up to  polynomial, initial value, final XOR,
                        64 bits (``make formal``)                     reflection and message of 0 to 64
                                                                      bits: bounded check over every state
                                                                      of the harness (the snslink proofs
                                                                      of ``make formal``)
clock                   400 MHz on ASAP7, no negative slack before    setup met before placement: worst
                        placement (``make timing-snslink``)           slack +504.5 ps at WC on data pins;
                                                                      hold -10.0 ps at BC at one bus pin
                                                                      with ideal clocks, before the flow's
                                                                      hold repair (``make
                                                                      timing-snslink``); not placed or
                                                                      routed
======================= ============================================= =====================================
