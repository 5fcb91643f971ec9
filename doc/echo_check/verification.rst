============
Verification
============

Tests and reference models are written from this specification, not from
the RTL; expected values come from a model or an independent
implementation. Every test is self-checking on fixed seeds, runs with
assertions on, and starts from random initial state (Verilator
``--x-assign unique --x-initial unique``, ``+verilator+rand+reset+2``).
Each test ends with a line ``TEST PASSED`` or ``TEST FAILED`` and a
non-zero exit on failure.

Layout
======

============================== ===============================================
folder                         content
============================== ===============================================
tests/echo_check/unit/<unit>/  unit bench ``tb_<unit>.sv`` and its ``tb.f``
tests/echo_check/top/          class-based random and directed top bench
tests/cases/                   run lists: ``<bench>.runs``, one run a line
                               (plusargs, seed included)
formal/echo_check/             SymbiYosys proofs and their harness
============================== ===============================================

Unit tests
==========

============== ====================================================================
unit           what the test checks
============== ====================================================================
ec_alu         all sixteen functions against an independent model, exhaustive
               corner operands (0, 1, -1, min, max, shift amounts 0 and 15) and
               random operands
ec_regarray    reset values, write then read on every port, clear over write,
               out-of-range index, no reset variant, against a model array
ec_prog_store  reads on both ports and banks, every guard case (active in
               either machine, pending bank, before first start), prog_err_o
               pulse length, contents unchanged by a dropped write
ec_vpc         exhaustive over valid bits and random pc and target
ec_pipe        random programs against an independent model of the
               unpipelined machine: every retirement (address, data, cycle)
               and vpc in every cycle
ec_shadow      retirement streams from an independent model: silent on
               correct streams; each single corruption of write address,
               write data, a dropped or extra retirement, or PC fires the
               right cause in the right cycle
ec_switch_ctrl the switch timeline, ack hold and early release, ignored
               field changes, first start
ec_fault_ctrl  latch, first cause, clear only by a clearing load, mismatch
               over clear
ec_out_ports   checked writes, safe priority, vote masks and repairs a single
               copy upset, reset value
ec_rst_sync    asynchronous assert, release after two edges
============== ====================================================================

ec_pipe random programs are weighted toward hazards at distance one to
three, dense branching (results that are often zero), IN and OUT
addresses, inputs changing every cycle, random fetch stops and loads.

Top-level bench
===============

Class-based and constrained-random (plain SystemVerilog classes): a
program generator, a driver for program loads, switches and inputs,
monitors on the pins and on the retire slot, an independent model of the
unpipelined machine that also predicts each retirement's cycle, and a
scoreboard. It checks every retirement (address, data, cycle), every
``out_o`` change (value and cycle), ``fault_o`` staying low, the
``cfg_ack_o`` latency and every ``prog_err_o`` pulse. Runs include reset
at random points (``out_o`` at SAFE_OUT in that same cycle), protocol
violations on ``cfg_req_i`` and writes aimed at an active or pending bank.

Directed tests: a zero-result branch to itself, looping and then switched
away; an OUT write in a squashed slot, which never reaches ``out_o``; a
switch requested in the cycle a branch resolves; a read and a write of
one register in the same cycle; a write to an IN address followed by a
read of it; writes aimed at the active bank and at a pending switch's
bank; fields changing while a request is pending; a fault forced into one
machine's register, then a non-clearing switch that leaves the fault, then
a clearing switch that resumes.

Formal
======

``make formal`` runs SymbiYosys on ec_pipe, ec_shadow, ec_prog_store and
ec_vpc together, with arbitrary program contents, inputs, fetch-stop
patterns, loads and program writes within the store's rules, and proves
by induction that without an upset the checker never reports a mismatch.
The induction is strengthened by the reference's per-level invariants
restated for this design (sy-i-inv-1 to sy-i-inv-4), the equality of the
two register files, the slot PCs and the checker PC against vpc. The
reference's ivpc is kept as an expected failure.

Cover points
============

============================ =============================================
cover point                  where
============================ =============================================
bypass from P3, P2, RT       ec_pipe bench and top bench
read of an IN address        ec_pipe bench and top bench
write to an IN address       ec_pipe bench and top bench
taken branch, branch to self ec_pipe bench and top bench
OUT write in a squashed slot top directed
fetch stop with valid slots  ec_pipe bench
switch with and without clear top bench
switch during a branch       top directed
dropped program write        ec_prog_store bench and top bench
fault and recovery           top directed
============================ =============================================
