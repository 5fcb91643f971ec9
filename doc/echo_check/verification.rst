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
               write data, zero flag, a dropped or extra retirement, PC or
               BR's taken flag fires the right cause in the right cycle;
               the PC compare is not counted in a load cycle
ec_switch_ctrl the switch timeline, ack hold and early release, ignored
               field changes, first start
ec_fault_ctrl  latch, first cause, clear only by a clearing load, mismatch
               over clear
ec_out_ports   checked writes, safe priority, vote masks and repairs a single
               copy upset, reset value
ec_rst_sync    asynchronous assert, release after STAGES edges, a single-bit
               upset in any chain flop in every phase: rst_no never moves,
               the chain refills within STAGES edges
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

``make formal`` runs SymbiYosys on every ``.sby`` file in
formal/echo_check/, from the repository root, and prints each run's mode,
depth, engine and result. A run whose name ends in ``_xfail`` must fail
(the solver has to find the counterexample); every other run must pass.
A proof that ends undecided (a failed induction step) counts as failed,
and so does a cover run with an unreached cover statement.

The harness ``ec_core_formal`` wires ec_prog_store, ec_pipe (with ec_vpc
inside) and ec_shadow as the top level wires them. One load, PC, bank and
clear drive both machines, as the two switch controller copies do without
an upset. An independent model of the specification machine, written
from the instruction set tables (ec_spec_pkg, which the concurrent SVA
twins also use), and ghost registers (the PC and input
sample each slot saw in EX) give the invariants.

Environment
-----------

================== ==========================================================
input              assumption
================== ==========================================================
rst_ni             low in the first step; free afterwards
fetch_stop_i       high until the first load (the engine is halted), free
                   afterwards: any pattern of drain bubbles, which covers
                   every switch drain and every fault stop
load_i             only in a stopped cycle that follows four stopped cycles
                   (a switch's drain and load)
load_pc_i, bank    free in every cycle
clear_i            only together with load_i
prog_req_i         free in every cycle; the store's own guard decides
guard pending      free (pending flag and pending bank)
guard started      set at the end of the first load, as in the switch
                   controller
in_sample_i        free in every cycle
program store      arbitrary at the start (the arrays have no reset);
                   changed only through the store's write port
================== ==========================================================

None of these is stronger than what the top level gives: there, fetch is
stopped until the first switch and in switch cycles 1 to 5, and also
while a fault is latched; the load comes in cycle 5 after the four drain
cycles; clear is the load with the captured clear flag.

Proofs
------

Times are from one ``make formal`` run on a shared machine.

==================== ===== =============== ===== ============== ===== =====================================
run                  mode  engine          depth result         time  what it shows
==================== ===== =============== ===== ============== ===== =====================================
ec_core_mismatch     prove smtbmc bitwuzla 1     pass           60 s  without an upset the checker never
                                                                      reports a mismatch (``a_no_mismatch``)
ec_vpc_slots         prove smtbmc bitwuzla 1     pass           2 s   the restated vpc on its own: slot
                                                                      PCs, ec_vpc computes the restated
                                                                      function, and it is the PC of the
                                                                      next instruction to retire
ec_vpc_shadow_pc     prove smtbmc bitwuzla 1     pass           64 s  the checker's PC equals vpc in every
                                                                      cycle
ivpc_no_bubble       prove smtbmc bitwuzla 1     pass           62 s  with fetch never stopped after the
                                                                      start, the reference's ivpc equals
                                                                      the checker's PC in every cycle
ivpc_reference_xfail bmc   smtbmc bitwuzla 14    fail, expected 11 s  the reference's ivpc differs from the
                                                                      checker's PC: counterexample at step
                                                                      8, with a drain bubble (Architecture,
                                                                      Virtual PC)
ec_core_cover        cover smtbmc bitwuzla 30    pass           203 s every cover below is reached
==================== ===== =============== ===== ============== ===== =====================================

All four proofs are k-induction of depth 1: the properties hold in the
reset state, and any state where they hold steps to one where they hold.
``ivpc_no_bubble`` passing while ``ivpc_reference_xfail`` fails shows
that every counterexample to the reference's form needs a drain bubble.

Invariants
----------

A valid slot's specification value is computed at its ghost PC from the
register file updated by the older valid slots, as in the reference.

======================== ===================================================== ===================
assertion                holds                                                 reference
======================== ===================================================== ===================
a_ex_level               EX: bypass operand, result, zero flag, write address  sy-i-inv-4
                         and target are the specification's at pc, from the
                         file updated by RT, P2 and P3
a_p3_level               a valid P3 slot: wa, wd, zero flag, target at its PC  sy-i-inv-3
                         from the file updated by RT and P2
a_p2_level               the same for P2, from the file updated by RT          sy-i-inv-2
a_rt_level               the same for RT, from the register file               sy-i-inv-1
a_br_level               BR taken and target are the specification's for the   BR, level 0 (not
                         slot that retired in the cycle before                 numbered there)
a_p3/p2/rt_in_operand    an IN read carries the sample it saw in EX
a_rf_equal, a_bank_equal the two register files and bank selects are equal
a_p3/p2/rt_pc            a valid slot's PC is pc minus the valid slots from P3 restated ivpc
                         down to and including it
a_vpc_function           ec_vpc computes the restated function                 restated ivpc
a_vpc_next_retire        vpc is the PC of the next instruction to retire       restated ivpc
a_shadow_pc              the checker's PC equals vpc                           restated ivpc
a_shadow_taken           the checker's branch flag equals BR's taken flag
a_br_taken, a_br_target  BR holds the branch RT resolved in the cycle before
a_p3/p2/rt_bubble        an invalid slot has zero control fields               no-address
a_drain_p3/p2/rt/br      after n stopped cycles the n newest levels are empty
a_empty_before_start     nothing is in flight before the first load
a_retire_valid, _fields  the retire slot is RT unless BR squashes it
a_empty_p3/p2_below      an empty level has only empty levels below it         sc-pc-f-3, sc-pc-f-2
                         (``ivpc_no_bubble`` only)
======================== ===================================================== ===================

``ec_core_mismatch`` asserts all of them except the last row;
``ec_vpc_shadow_pc`` the same without ``a_no_mismatch``; ``ec_vpc_slots``
only the control group (slot PCs, vpc, BR, bubble, drain, start and
retire rows) and so proves the restated vpc without the data path;
``ivpc_no_bubble`` the same as ``ec_vpc_shadow_pc`` plus the last row and
the reference's ivpc against the checker's PC.

Cover
-----

``ec_core_cover`` runs the harness under the same environment with the
mismatch assertion on. Reaching every cover shows the assumptions are not
contradictory and the proofs are not vacuous.

====================== ================================================== ====
cover                  reached trace                                      step
====================== ================================================== ====
c_active_write_dropped prog_err_o after a write aimed at the bank both    7
                       machines run
c_retire_below_bubble  a retirement while P3 holds a drain bubble and P2  9
                       and RT are valid
c_out_write_checked    a checked OUT write (out_we)                       9
c_in_read_retires      a retirement of an IN-address read                 9
c_retire_after_taken   the first retirement after a taken branch          14
c_taken_without_bubble the same with no drain bubble since the start      14
                       (the setting of ``ivpc_no_bubble``)
c_retire_after_clear   a retirement after a clearing switch that came     15
                       after an earlier retirement
====================== ================================================== ====

Planted bugs
------------

Deliberate test bugs, each applied by hand to a copy of the RTL in a
build folder and never to the product, show that the proofs can fail. The
proofs of depth 1 end undecided (the induction step fails, which ``make
formal`` counts as failed); the step is where a bounded check of the
mismatch assertion alone, from reset, finds the checker firing.

.. list-table::
   :header-rows: 1

   * - file
     - old line
     - new line
     - proofs that fail (first failed assertion)
     - step
   * - ec_pipe.sv
     - ``assign p3_hit = p3_writer && (p3_q.wa == ex_instr.ra);``
     - ``assign p3_hit = p3_writer && (p3_q.wa == ex_instr.ra) && !p2_hit;`` (P2 bypass before P3)
     - ec_core_mismatch, ec_vpc_shadow_pc (a_ex_level)
     - 11
   * - ec_pipe.sv
     - ``rt_d.valid  = p2_q.valid && !squash;``
     - ``rt_d.valid  = p2_q.valid;`` (the squash misses the P2 slot)
     - ec_core_mismatch (a_no_mismatch), ec_vpc_shadow_pc (a_rt_level), ec_vpc_slots (a_rt_pc)
     - 11
   * - ec_shadow.sv
     - ``assign data_differs = result != retire_i.wd;``
     - ``assign data_differs = result != retire_i.in_operand;`` (the checker compares the wrong field)
     - ec_core_mismatch (a_no_mismatch); run on the current checker, which
       also compares the zero flag. Before that compare was added, the same
       bug on the then single compare line also failed ec_vpc_shadow_pc
       (a_shadow_pc), at step 9 of the bounded check
     - not rerun
   * - ec_vpc.sv
     - ``assign in_flight = IN_FLIGHT_W'(valid_p3_i) + IN_FLIGHT_W'(valid_p2_i) + IN_FLIGHT_W'(valid_rt_i);``
     - ``assign in_flight = IN_FLIGHT_W'(valid_p3_i) + IN_FLIGHT_W'(valid_p2_i) + IN_FLIGHT_W'(valid_p2_i);`` (RT counted as P2)
     - ec_core_mismatch (a_no_mismatch), ec_vpc_shadow_pc (a_shadow_pc), ec_vpc_slots (a_vpc_function)
     - 8
   * - ec_prog_store.sv
     - ``assign write_accept = prog_req_i.valid && !(bank_active || bank_pending);``
     - ``assign write_accept = prog_req_i.valid && !bank_pending;`` (a write to the active bank lands)
     - ec_core_mismatch, ec_vpc_shadow_pc (a_p2_level)
     - 9
   * - ec_pipe.sv
     - ``end else if (!fetch_stop_i) begin`` (before the pc increment)
     - ``end else begin`` (pc advances on a drain bubble)
     - ec_core_mismatch (a_no_mismatch), ec_vpc_shadow_pc (a_p2_pc), ec_vpc_slots (a_p2_pc)
     - 2

Not proved
----------

* ec_switch_ctrl, ec_fault_ctrl, ec_out_ports, ec_rst_sync, the input
  sample register and the top-level wiring are not in the harness; the
  harness drives fetch stop, load and clear from its own environment
  above, in place of the switch controllers and the fault latch.
* Behaviour under an upset (that the checker fires) is not proved; the
  proofs only show it stays silent without one.
* The program store arrays are flops with no reset: the proofs take any
  initial contents and the arrays' own behaviour (hold unless written),
  not a model of a macro.
* ``ec_core_cover`` is bounded (depth 30): it shows the covers are
  reachable, not that the assumptions hold forever.
* The concurrent SVA inside the RTL is not part of these proofs: they
  read the RTL with ``SYNTHESIS`` defined.

Cover points
============

============================== =============================================
cover point                    where
============================== =============================================
bypass from P3, P2, RT         ec_pipe bench and top bench
read of an IN address          ec_pipe bench and top bench
write to an IN address         ec_pipe bench and top bench
taken branch, branch to self   ec_pipe bench and top bench
OUT write in a squashed slot   top directed
fetch stop with valid slots    ec_pipe bench
switch with and without clear  top bench
switch during a branch         top directed
dropped program write          ec_prog_store bench and top bench
fault and recovery             top directed
============================== =============================================
