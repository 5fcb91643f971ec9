===================
wdog specification
===================

wdog is a windowed watchdog with its own clock. A 24-bit down-counter,
held twice (the second copy inverted) and compared in every watchdog
clock, must be serviced by a two-key sequence while it is inside a
window; an early or late service, a bad key, a counter mismatch or a lost
bus clock raises a reset request for a programmable number of watchdog
clocks and is recorded in a reset-cause register that survives the
system reset. Once enabled it cannot be disabled without a power-on
reset. It is a block of its own: it needs only the shared primitives in
``rtl/common/``, and it is the one companion block with two clock
domains.

================ ===========================================================
item             figure
================ ===========================================================
clocks           ``clk_i`` 400 MHz (bus) and ``wdg_clk_i`` 50 MHz
                 (watchdog, independent oscillator, asynchronous)
resets           ``rst_ni`` system reset (bus registers only), ``por_ni``
                 power-on reset (everything); each released through
                 ``cmn_rst_sync`` in its domain
counter          24 bits, down from RELOAD, two copies (one inverted)
                 compared every watchdog clock
window           service valid only at or below WINDOW and above zero
service          two keys in order (``0xC35A`` then ``0x5AC3``), judged in
                 the watchdog domain
early warning    at the programmable count WARN, status and interrupt
violations       expiry, early service, bad key, counter compare, bus-clock
                 loss
response         ``rst_req_o`` high for RESP watchdog clocks (never below
                 ``CFG.resp_len_min``), from the clock after the violation
reset cause      five sticky bits in the watchdog domain; cleared only by
                 power-on reset or a keyed write
lock             enable is sticky; configuration writes while enabled
                 answer a bus error
clock monitors   bus side: no snapshot within CLKMON bus clocks; watchdog
                 side: no bus acknowledge within ``CFG.bclk_timeout``
                 watchdog clocks, and the expiry by construction
crossings        two toggle handshakes through ``cmn_sync``: commands in,
                 snapshots out; nothing else crosses
bus              the companion blocks' register bus (``cmn_pkg``)
================ ===========================================================

============================================== ==============================================
page                                           content
============================================== ==============================================
`Architecture <architecture.rst>`_             block diagram with both domains, units, the
                                               watchdog core's cycle rules, both crossings
                                               with their protocol and latency, the bus side,
                                               resets, the crossing rules and the CDC check
`Registers <registers.rst>`_                   register map, fields, access, reset values
                                               and the reset that sets them, keys, lock and
                                               bus errors
`Interfaces <interfaces.rst>`_                 ports, parameters, CFG, the package, unit
                                               ports, I/O timing budget and exceptions
`Verification <verification.rst>`_             test plan: unit and top-level benches, the
                                               model, directed corners, proofs, CDC check,
                                               measured figures
============================================== ==============================================

Targets
=======

The requirement's figures. The measured column names the make target that
measures each figure; a figure not yet measured says so.

============================= ============================================ ===================================
target                        required                                     measured
============================= ============================================ ===================================
violation response            ``rst_req_o`` high within 2 watchdog clocks  worst 1 watchdog clock over 6,083
                              of the violating event (this design: the     violations in the random runs
                              next clock)                                  (``make test``, bench
                                                                           ``wdog_top``); proved for any
                                                                           crossing input
                                                                           (``formal-wdog_core_prove``)
service crossing              at most 4 watchdog clocks from the second    worst 3 watchdog clocks over 5,175
                              key's write to the watchdog domain (this     services (``make test``, bench
                              design: 3, or 4 with a late synchronizer)    ``wdog_top``); 3 in every command
                                                                           of the unit bench (bench
                                                                           ``wdog_cmd_cdc``); the late case
                                                                           (4) is not simulated
counter readback              never torn: every value read equals a value  0 torn of 49,508 COUNT reads, none
                              the counter held (COUNT reads 0 until the    older than the bound (``make
                              first snapshot after power-on)               test``, bench ``wdog_top``)
structural CDC check          every flop with the other domain in its      ``make elab`` (``elab-wdog-cdc``),
                              input cone is a synchronizer's first stage   see Verification
                              or a listed handshake-enable register; a
                              direct crossing on a copy fails the check
clocks                        400 MHz bus and 50 MHz watchdog on ASAP7,    setup met before placement: worst
                              pre-placement timing with no negative slack  slack +974.3 ps at WC on data
                                                                           pins, crossings within their
                                                                           2,500 ps bound; hold -10.0 ps
                                                                           at BC at one bus pin with ideal
                                                                           clocks, before the flow's hold
                                                                           repair (``make timing-wdog``);
                                                                           not placed or routed
============================= ============================================ ===================================
