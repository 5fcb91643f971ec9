============
Verification
============

The benches and the model are written from this specification
(Architecture, Registers, Interfaces) by an engineer other than the
designer, not from the RTL; the RTL is only instantiated. Every bench is
self-checking, runs on fixed seeds from ``tests/cases/``, starts from a
random initial state (``--x-initial unique``, ``+verilator+rand+reset+2``)
with the RTL's assertions on, has a cycle watchdog and fails on any miss.
``make test`` builds and runs them, ``make elab`` runs the CDC check and
``make formal`` the proofs.

Plan
====

::

               spec (core cycle rules, crossings, register map)
                   │
      ┌────────────┼──────────────┬──────────────────┬──────────────────┐
      ▼            ▼              ▼                  ▼                  ▼
  counter       key/window     command channel    snapshot channel   block model
  model         model          (toggle, latency   (toggle, latency   (watchdog core
      │            │            range)             range)             cycle-accurate,
      ▼            ▼              ▼                  ▼                bus side exact
  wdog_counter  wdog_key       wdog_cmd_cdc       wdog_snap_cdc       given arrivals)
  bench         bench          bench              bench                  ▼
                                                                      wdog_top bench

============== ================ =====================================================
bench          unit             checked
============== ================ =====================================================
wdog_counter   wdog_counter     both copies and ``mismatch_o`` in every cycle against
                                the model: loads, counting through 0 (wrap), reset
                                values; ``mismatch_o`` = 0 throughout
wdog_key       wdog_key         ``service_o``, ``early_o``, ``badkey_o`` in every cycle
                                and ``first_o``: every row of the key table, the
                                window edges (cnt = W, W + 1, 1, 0), W = 0 and W at
                                or above the counter, ``clear_i`` in the cycle of a
                                first key, keys while disabled
wdog_cmd_cdc   wdog_cmd_cdc     every command arrives once, in order, unchanged, with
                                ``valid_o`` one cycle per command; capture 3 watchdog
                                edges after the write (allowed 3 to 4); ``busy_o``
                                from the cycle after the write until ``done_i``
                                returns; ``done_o`` toggles once per command; under
                                clock ratios 1:1 to 1:20 both ways and drifting phase
                                (every phase relation between the edges), each reset
                                alone
wdog_snap_cdc  wdog_snap_cdc    every mirror value equals one ``data_i`` value of a
                                take cycle, in order, none torn; ``take_o`` again
                                only after the mirror load; ``new_o`` one cycle per
                                load; load 3 bus edges after the take (allowed 3 to
                                4), next take 3 watchdog edges after the
                                acknowledge (allowed 3 to 4); ratios and phases as
                                above; ``valid_o`` after the first load
wdog_top       wdog (default    below
               CFG)
============== ================ =====================================================

Top-level bench
===============

The model is cycle-accurate in the watchdog domain: it runs the core's
rules (Architecture, Watchdog domain) on every watchdog edge, with the
commands entering the judge cycle and the takes at the times the RTL
shows them, each checked against the crossing's allowed range
(Architecture, latency tables). The bus side is modelled exactly, given
the snapshot arrivals: register reads, the errors and their order, BUSY,
lock, STATUS, IRQ, CLKMON and the clock monitor.

Checked on every edge of its domain: ``rst_req_o`` against the model's
``rst_req_q``; ``reg_rsp_o`` (valid, error, read data) and ``irq_o``
against the model; every read of a mirror register against the model's
snapshot that the mirror holds (COUNT: a value the model's counter held,
within the age bound of Architecture, Snapshot channel).

Stimulus: the clocks run at random ratios (bus 2 to 20 times faster than
the watchdog clock) with drifting phase; each clock stops and restarts;
each reset is asserted alone and both together at random times, also
during a reset-request pulse; services early, late, in the window, with
bad keys and wrong orders, repeated first keys; writes while busy and
while locked (lock attempts: disable, reconfigure); keyed and badly keyed
cause clears; reads of the counter while it runs; random strobes; bad
addresses.

Targets measured (TARGET lines): the worst violation response in
watchdog clocks (required at most 2), the worst service crossing in
watchdog clocks from the write to the capture (required at most 4), and
the count of counter reads that were not a value the counter held
(required 0).

Directed corners
----------------

======================================= ============================================
corner                                  expected (from the model)
======================================= ============================================
service judged in the cycle the         valid service, counter reloaded
counter shows W
service judged when the counter shows   early: CAUSE.EARLY, reset request
W + 1
service judged in the cycle the         expiry only (CAUSE.EXPIRE)
counter shows 0
first key alone, then expiry            CAUSE.EXPIRE, KEY_FIRST cleared
repeated first key, second key first,   CAUSE.BADKEY each
a wrong value
system reset during a reset-request     CAUSE survives, pulse length unchanged,
pulse                                   watchdog still enabled and locked
power-on reset while locked             everything back to CFG values, unlocked
watchdog clock stops while enabled      STATE.WCLK_STOP and STATUS.WCLK after M
                                        bus clocks from the last arrival; irq
bus clock stops while enabled           BCLK violation after ``CFG.bclk_timeout``
                                        watchdog clocks, then expiries every
                                        R + 1 + L watchdog clocks
a config write while locked; any        bus error, nothing changes
watchdog-domain write while busy
RESP written below the floor            reads ``CFG.resp_len_min``
a request in cycle 1, 2 or 3 of a       no response; sent in cycles 1 and 2, not
system reset                            in cycle 3 (Architecture, Resets)
``STATE`` read and writes in the first  ``BUSY`` 1, 1, then 0; writes in cycles 1
cycles after a system reset release     and 2 answer an error, in cycle 3 taken
======================================= ============================================

Proofs
======

``formal/wdog/`` proves the watchdog-domain core (``wdog_core`` with its
counter pair and key logic) with every crossing input free in every
cycle: ``cmd_valid_i``, ``cmd_i``, ``cmd_done_i`` and ``take_i``, and the
reset at any time. The harness restates the violations from the
specification's event definitions (Architecture, the core), using only the
core's registers and the free inputs, never the core's own violation or
pulse logic, and models the specified pulse itself.

====================== ====== ===================================================
proof                  mode   property
====================== ====== ===================================================
wdog_core_prove        prove  without an upset the counter copies never differ
                              and the enable copies never agree; a violation in
                              cycle t has ``rst_req_o`` high in t + 1 (within 2
                              clocks); ``rst_req_o`` is high exactly in the L
                              cycles after the last violation (L = RESP at that
                              violation) and at no other time; each cause's bit
                              is set in t + 1; RESP never below its floor; off
                              in reset
wdog_core_cover        cover  a valid service, an expiry, each violation cause
                              (EXPIRE, EARLY, BADKEY, CMP with the inverted
                              counter copy cut free, BCLK), a cause clear, a
                              complete reset-request pulse, an early warning
wdog_core_cover_enable cover  the enable copies cut apart (the inverted one
                              free): their disagreement is a CMP violation and
                              the reset request follows
====================== ====== ===================================================

CDC check
=========

``make elab`` runs ``elab-wdog-cdc`` (``mk/wdog.mk``): a flattened Yosys
synthesis of ``wdog``, then select operations on its netlist (Architecture,
Crossing rules and the CDC check). Its result lands in
``check_results.txt`` like the other elaboration checks.

Measured figures
================

CDC check (``make elab``, target ``elab-wdog-cdc``, generic Yosys
synthesis with ``-noabc``, nets split to single bits): 229 bus-domain and
332 watchdog-domain flops, every flop on one of the two clocks; 29
watchdog flops see the bus domain (the first stages of the command
toggle's and of the acknowledge's synchronizers and the 27 bits of
``cmd_cap_q``) and 125 bus flops see the watchdog domain (the first stage
of the snapshot toggle's synchronizer and the 124 bits of ``mirror_q``);
both capture registers enable on their named ``arrive`` net; no output
sees the other domain: PASS. The same check on copies of the tree with a
deliberate fault, each on its own copy:

========================================================== ============================
fault on the copy                                          check
========================================================== ============================
command toggle used unsynchronized (``arrive`` from        FAIL: the enable's cone
``req_q``)                                                 holds a bus flop
logic in front of a synchronizer (``req_q`` XOR a command  FAIL: first stage not fed
bit into ``u_req_sync``)                                   straight from a flop
command data bits read straight from the bus domain        FAIL: ``u_core`` flops
(``cmd_o`` data from ``cmd_q``)                            (``cause_q`` and others)
                                                           outside the allowed set
snapshot toggle read raw in the bus domain (``new_o`` ORs  FAIL: ``u_regs.status_q``,
``req_q != ack_q``)                                        ``u_regs.wclk_cnt_q``
``valid_q`` ORs the raw ``req_q``                          FAIL: ``u_snap_cdc.valid_q``
mirror bypassed (``data_o`` from ``snap_q``)               FAIL: no handshake-enable
                                                           register found
command capture bypassed (``cmd_o`` from ``cmd_q``)        FAIL: no handshake-enable
                                                           register found
one mirror bit loaded under ``valid_q`` (free-running),    FAIL: an enable pin not on
the rest under ``arrive``                                  ``u_snap_cdc.arrive``
``cmd_cap_q`` loaded under ``arrive || done_q``            FAIL: an enable pin not on
                                                           ``u_cmd_cdc.arrive``
``reg_req_i.valid`` ORed into the core's command valid     FAIL: ``u_core`` flops see
                                                           a bus port
a first stage's output tapped (``cmn_sync`` given a        FAIL: a first stage read by
first-stage output on the copy, ORed into ``valid_q``)     logic
``rst_req_o`` ORed with ``irq_o``                          FAIL: an output sees the
                                                           other domain
synchronizer's first stage bypassed (both stages of        FAIL: no first stage found
``cmn_sync`` loaded from the input)
a file of the file list missing (no netlist)               FAIL: read error
the watchdog clock's name not found                        FAIL: no flop of that clock
========================================================== ============================

The check knows clocks, not resets: the system reset's crossing into the
command channel's power-on domain is handled in the design (Architecture,
Resets) and is not checked structurally.

Proofs (``make formal``, one core each): ``wdog_core_prove`` PASS by
k-induction at depth 8 in 2 s; ``wdog_core_cover`` PASS, every cover
reached within 9 steps, in 4 s; ``wdog_core_cover_enable`` PASS in 1 s.
Faults planted on copies, each failing ``wdog_core_prove`` with a
counterexample: a bad key left out of the violation
(``a_request_is_the_pulse``), a one-clock pulse and a pulse that never
ends (``a_request_left``), an expiry lost when it meets a take
(``a_cause_recorded``), the inverted counter copy counting by two
(``a_copies_agree``).

Benches (``make test``, the run lists of ``tests/cases/wdog_*.runs``):
wdog_counter 3 of 3 runs pass, wdog_key 2 of 2, wdog_cmd_cdc 5 of 5
(capture 3 watchdog clocks after the write for every command, allowed 3
to 4), wdog_snap_cdc 5 of 5 (mirror load and next take 3 clocks after
their toggle, allowed 3 to 4), wdog_top 31 of 31. Over the 15 wdog_top
runs that print them (the random runs and ``+test=all``): violation
response worst 1 watchdog clock over 6,083 violations; service crossing
worst 3 watchdog clocks over 5,175 services; 49,508 COUNT reads, 0 torn
and 0 older than the age bound (44,822 of them age-checked). Command
capture over all 31 runs: 13,189 launched, 13,187 arrived (two lost to a
power-on reset in flight), every one exactly 3 clocks after its write.
The directed runs ``sysrst_first_cycles`` and ``sysrst_release_busy``
check the two windows of Architecture, Resets at the pins: a request in
the first two cycles of a system reset is sent and one in the third is
not; ``STATE.BUSY`` reads 1 in the first two bus cycles after the
release and a write there answers an error. ``make coverage`` (target
``coverage-wdog``): lines 100.0% (225 of 225), branches 100.0% (198 of
198) of ``rtl/wdog``, covergroup bins 34 of 34, 46 of 46 runs pass.

Not simulated: a synchronizer's first stage resolving one edge late, so
the upper ends of the latency ranges (4 clocks) are accepted by the
benches but never reached.

Pre-placement timing (``make timing-wdog``: the stock OpenROAD flow with
``flow/wdog/config.mk`` through floorplan, default CFG; the reset nets are
unbuffered before placement, so data pins are the figure):

======================================================= =============================
figure                                                  value
======================================================= =============================
worst setup slack at WC, data pins                      +974.3 ps (1,487.0 ps
                                                        arrival): ``reg_req_i`` to
                                                        the command channel's
                                                        ``cmd_q``
every check: WC setup                                   +974.3 ps
every check: BC hold                                    -10.0 ps, a port path (below)
hold, input ports to flops (ideal clocks)               -18.9 ps at WC, -10.0 ps at BC,
                                                        TNS the same: one flop pin,
                                                        ``reg_req_i[49]`` to the bus
                                                        response's ``rsp_valid_q``
hold, flops to output ports (ideal clocks)              +80.3 ps at WC, +38.5 ps at BC
                                                        (``irq_o``); 33 of 36 outputs
                                                        timed, the other 3 are tied-low
                                                        read-data bits
port delays                                             a minimum and a maximum on
                                                        every port, ``rst_ni`` and
                                                        ``por_ni`` included (their
                                                        false paths leave them
                                                        unused)
crossings, both ways (bound 2,500 ps)                   within the every-check figure
                                                        above (an earlier hand query
                                                        gave +2,311 ps each way)
hold between the clocks                                 not checked (no path, by the
                                                        SDC)
======================================================= =============================

The table is from ``make timing-wdog`` on the RTL as it stands, with the
SDC's minimum delays (0 ps at every port). Before the clock tree the
clocks are ideal: the negative hold is a bus pin that changes at the
clock edge and reaches its flop sooner than the flop's hold time. The
stock flow repairs hold after building the clock tree, a step not run
for wdog, so the figure says only that the repair has work to do: ``make
timing-wdog`` fails on negative setup slack or a port without both
delays, not on hold. The crossings are timed paths of the SDC
(``set_max_delay``), so the every-check figure bounds them; the +2,311 ps
per direction came from a ``report_checks`` between the two clocks on an
earlier floorplan, before the reset-crossing gate, the doubled enable and
the lock-while-busy rule, and was not repeated. Not run: placement, clock
tree, routing and sign-off at both corners.
