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
tests/echo_check/common/       shared by every unit bench and the top bench:
                               the clock and cycle watchdog
                               (``ec_tb_clock``), check and error counts,
                               error lines and the verdict (``ec_tb_pkg``)
tests/echo_check/coverage.vlt  the coverage exclusions, each with its reason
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
               the PC compare is not counted in a load cycle; the checker
               writes its own result and steps on every retirement, the
               checked OUT write only on agreement
ec_switch_ctrl the switch timeline, ack hold and early release, ignored
               field changes, first start
ec_fault_ctrl  latch, first cause, clear only by a clearing load, mismatch
               over clear, asynchronous reset at random points
ec_out_ports   checked writes and safe through the commit stage (on the pins
               one edge after the edge that takes the request), safe
               priority, reset value; a single-bit upset in every bit of
               every vote copy is masked and repaired at the next edge; a
               single-bit upset in every bit of every copy's commit
               register (over a write and over an idle request) never
               moves a pin, the other two copies hold the expected value
               and all three agree again one edge later
ec_rst_sync    asynchronous assert, release after STAGES edges, a single-bit
               upset in any chain flop in every phase: rst_no never moves,
               the chain refills within STAGES edges; ready_o released with
               rst_no at every check, falling only with rst_ni, never moved
               by a single-bit upset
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
a clearing switch that resumes; program writes presented while ``rst_ni``
is low and in the two release cycles before the synchronized reset rises,
to the running and to the idle bank: none lands and ``prog_err_o`` stays
low, while a write in the first cycle out of reset lands (``reset_write``);
the same with the first stages of one, two or all three synchronizer
chains forced back to 0 after the first release edge, as a late-resolving
first stage would leave them: with one late chain the block leaves reset
on time, with two or three one edge later, and in every case the first
edge that samples ``cfg_req_i`` takes a write and a switch while every
earlier write is dropped without ``prog_err_o`` (``reset_late_release``);
a reset pulse shorter than a cycle, in the clock's low and in its high
phase, from a running, an acknowledged and a faulted state: the pins at
their reset values in the time step ``rst_ni`` falls, the writes at the
two release edges dropped, the third edge taking a write and a switch,
the store keeping its words (the word written in the pulse's own cycle,
which the specification leaves undefined, is not checked)
(``reset_glitch``);
program writes accepted in the cycle just before ``rst_ni`` falls (one,
or the last of three back to back), with the fall in the clock's low and
in its high phase, from a running and from a halted engine: each word is
in the store after the reset and runs after a switch to its bank,
checked by hand at the retire slot, at the pins and word by word in both
banks, with no ``prog_err_o`` (the word of a write in the fall's own
cycle, and the one before it, are not run) (``reset_after_write``; part
of ``all`` too);
a reset in every switch state: idle before the first switch, idle while
running, each drain cycle, the load cycle and the acknowledge
(``reset_states``); a fault of each cause from one deliberate upset in a
named flop (the RT slot's write address and write data, the checker's PC
between two equal words, one switch controller copy's state), each checked
by hand for ``fault_o`` rising in the next cycle (in the same cycle for the
switch copies, whose compare also drives the pin), ``fault_cause_o``
holding that one cause, ``out_o`` at SAFE_OUT two cycles after the
mismatch and fetch stopped; then either machine's bank select flipped in
each drain cycle of a clearing switch, with the same program in both
banks: ``fault_o`` in the next cycle with the PC cause alone, then, as
the bank compare is not counted in the load cycle of a switch with the
fault latched, ``cfg_ack_o`` in cycle 6 with ``fault_o`` and
``fault_cause_o`` at 0, and the new program running (``fault_causes``).
``+test=all`` runs every directed test in one run with a reset between
them.

Recovery by one clearing switch from the two upsets whose difference
stays until the next load, either machine's bank select and either
switch copy's ``started`` flag (``upset_recovery``):

* each flipped at a cycle of a running program drawn from the seed (four
  rounds of the four upsets; different programs in the two banks, so a
  flipped bank also runs or checks the other bank's words), and the two
  ``started`` flags in each drain cycle of the clearing switch: ``fault_o``
  in the next cycle (in the same cycle for a ``started`` flag, the live
  switch compare) with the PC or the switch cause (write address and
  data may join the PC cause when the checker's bank flips in a retiring
  cycle), ``out_o`` at SAFE_OUT and fetch stopped; then ONE clearing
  switch to the other bank: ``cfg_ack_o`` in cycle 6 with ``fault_o`` and
  ``fault_cause_o`` at 0, the first retirement in cycle 9, the new
  program's first OUT write, both bank selects and both ``started`` flags
  as loaded;
* each flipped in the load cycle of a clearing switch with no fault
  latched, where the compares do count: flagged there, that switch
  acknowledges in cycle 6 with the fault kept and fetch stopped, a
  program write to the idle bank in that cycle is dropped with
  ``prog_err_o`` for a bank flip (the guard sees the flipped bank) and
  accepted for a ``started`` flip; the next clearing switch ends the
  fault, checked as above;
* each flipped in the recovery load of the clearing switch, after a first
  flip (a ``started`` flag before a bank flip, a bank before a ``started``
  flip) has latched the fault: not counted there, so ``cfg_ack_o`` in
  cycle 6 with ``fault_o`` and ``fault_cause_o`` at 0, a write to the idle
  bank in that cycle dropped with ``prog_err_o`` whenever a flipped bank
  is in place, and the program running.

Run on copies of the RTL outside the tree: with the bank compare counted
in the load cycle, ``fault_causes`` and ``upset_recovery`` fail at the
clearing switch's acknowledge (the fault is kept, cause PC); with the
``started`` flags compared there, ``upset_recovery`` does (cause switch);
with both compares left out of every load cycle of both copies, fault
latched or not, ``upset_recovery`` fails at the load-cycle bank flip (no
fault).

In the fault tests the model follows the register-file upsets (it predicts
the mismatch), and it follows the bank-select and ``started`` flips: it
holds both machines' bank selects and both switch copies' ``started``
flags, with the bank compare, the live switch compare on ``fault_o``, the
fetch stop of either copy and the store guard's OR of both copies as the
specification states them, so its cycle-by-cycle comparison stays on
through those cases. For the other upsets of ``fault_causes`` (RT slot,
checker PC, a switch copy's entry PC) it does not, so its comparison
stands down from the upset to the reset that ends each case, and the
hand values are the checks.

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
sample each slot saw in EX) give the invariants. A second harness,
``ec_top_formal``, proves the control around the two machines on the
whole top level (Top-level control, below).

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
program store      arbitrary at the start, arrays and write register
                   (neither has a reset); changed only through the store's
                   write port
================== ==========================================================

None of these is stronger than what the top level gives: there, fetch is
stopped until the first switch and in switch cycles 1 to 5, and also
while a fault is latched; the load comes in cycle 5 after the four drain
cycles; clear is the load with the captured clear flag.

Proofs
------

Times are from one ``make formal`` run (the repository's 18 runs, pwm's
included, four side by side: 8 min 37 s of wall time, all passed) on the
shared 8-core machine while a layout and other builds ran beside it (load
average 16 to 19); they vary by a factor of two or more with the load.
An earlier run on a quieter machine took 60 s, 2 s, 64 s, 62 s, 11 s and
203 s for the six ``ec_core_formal`` runs. The six ``ec_top_formal`` rows
are from ``make formal-<name>`` runs, one at a time, on the RTL whose
ready flag is a second vote of the block reset's chains (load average 5
to 9); those of ``ec_top_guard`` and ``ec_top_cover`` from two side by
side on the RTL with the store's write register (load average about
10).

==================== ===== =============== ===== ============== ===== =====================================
run                  mode  engine          depth result         time  what it shows
==================== ===== =============== ===== ============== ===== =====================================
ec_core_mismatch     prove smtbmc bitwuzla 1     pass           398 s without an upset the checker never
                                                                      reports a mismatch (``a_no_mismatch``)
ec_vpc_slots         prove smtbmc bitwuzla 1     pass           9 s   the restated vpc on its own: slot
                                                                      PCs, ec_vpc computes the restated
                                                                      function, and it is the PC of the
                                                                      next instruction to retire
ec_vpc_shadow_pc     prove smtbmc bitwuzla 1     pass           222 s the checker's PC equals vpc in every
                                                                      cycle
ivpc_no_bubble       prove smtbmc bitwuzla 1     pass           413 s with fetch never stopped after the
                                                                      start, the reference's ivpc equals
                                                                      the checker's PC in every cycle
ivpc_reference_xfail bmc   smtbmc bitwuzla 14    fail, expected 38 s  the reference's ivpc differs from the
                                                                      checker's PC: counterexample at step
                                                                      8, with a drain bubble (Architecture,
                                                                      Virtual PC)
ec_core_cover        cover smtbmc bitwuzla 30    pass           514 s every cover below is reached
ec_top_switch        prove smtbmc bitwuzla 1     pass           2 s   the switch timeline of both copies
                                                                      and ``cfg_ack_o``; the copies agree
ec_top_fault         prove smtbmc bitwuzla 1     pass           2 s   the fault latch and its cause, fetch
                                                                      stopped while faulted, the bank
                                                                      compare (not in a recovery load)
ec_top_out           prove smtbmc bitwuzla 1     pass           4 s   ``out_o`` moves only by a checked
                                                                      write or to SAFE_OUT, is safe after
                                                                      a mismatch, and is the vote
ec_top_guard         prove smtbmc bitwuzla 1     pass           20 s  an accepted write lands at the end
                                                                      of the next cycle, no other write
                                                                      reaches a bank (none judged at an
                                                                      active or pending bank or in reset),
                                                                      the second check never drops one;
                                                                      ``prog_err_o`` exactly for a dropped
                                                                      write
ec_top_compare       prove smtbmc bitwuzla 1     pass           2 s   for any pair of switch-copy states:
                                                                      the PC and switch causes and
                                                                      ``fault_o`` are the specification's
                                                                      compares of the banks and the copies
ec_top_cover         cover smtbmc bitwuzla 24    pass           30 s  every cover of Top-level control is
                                                                      reached
==================== ===== =============== ===== ============== ===== =====================================

All nine proofs are k-induction of depth 1: the properties hold in the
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
     - ``assign write_accept = prog_req_i.valid && !bank_pending;`` (a write to the active bank is accepted)
     - on the RTL before the store's write register, where the write landed: ec_core_mismatch, ec_vpc_shadow_pc (a_p2_level). On the RTL with it, none: the second check drops the write at its write edge and ec_core_mismatch passes (ec_vpc_shadow_pc not rerun); ec_top_guard fails (Top-level control)
     - 9 (before the register)
   * - ec_pipe.sv
     - ``end else if (!fetch_stop_i) begin`` (before the pc increment)
     - ``end else begin`` (pc advances on a drain bubble)
     - ec_core_mismatch (a_no_mismatch), ec_vpc_shadow_pc (a_p2_pc), ec_vpc_slots (a_p2_pc)
     - 2

Top-level control
-----------------

The harness ``ec_top_formal`` instantiates the whole of ``echo_check``:
the reset synchronizer (both its votes), the program store, both
machines, both switch controller copies, the fault latch and the output
ports, as the block is built. Every pin is free in every cycle
(``rst_ni`` is low in the first step only; nothing is assumed of the
switch handshake or of program writes). The proof script cuts four top-level nets with Yosys
``cutpoint``: the checker's mismatch causes, its checked-write strobe,
port index and data. The solver drives them freely, so these proofs hold
for any verdict and any write stream the checker could give, including
one an upset in either machine would give; ``ec_core_mismatch`` shows
that without an upset the verdict is always agreement. ``ec_top_fault``,
``ec_top_compare`` and ``ec_top_cover`` also cut the checker's bank
select, so that the top level's compare of the two machines' banks is
exercised, and ``ec_top_compare`` cuts both switch copies' state
registers as well: the solver picks any pair of copy states in every
cycle, as upsets could leave them.

Models in the harness, written from the tables of this specification and
not from the RTL, stand beside the design:

============== =============================================================
model          what it holds
============== =============================================================
switch         the switch cycle (0 idle, 1 to 4 drain, 5 load, 6 on ack),
               the fields sampled in cycle 0, valid sampled low since
               cycle 0, started, the bank loaded
fault          set by a mismatch of any cause (the checker's causes, the
               bank compare as a PC cause, the switch copies' compare),
               cleared only by a clearing load without a mismatch or by
               reset; the cause bits of the first mismatching cycle. In a
               recovery load (both copies in LOAD while a fault flop is
               set) the bank selects are not compared and the copies are
               compared without their ``started`` flags (Architecture,
               Fault handling): that edge overwrites both, and a difference
               the upset behind the fault left must not block the clearing
               switch. In a load cycle without a latched fault both
               compares count in full
output ports   the request (SAFE_OUT after a latched fault, on a mismatch or
               a clearing load; else the checked write) taken into a commit
               register, the pins one cycle after it
store guard    a write is judged in the cycle it is presented: dropped when
               its bank is active in either machine once started, or is the
               bank of a pending switch; a write in reset is ignored. An
               accepted write waits one cycle in a write register with no
               reset and lands at the end of it (at the first edge in reset
               too) unless the second check drops it: its bank is then
               active in either machine
============== =============================================================

Each run asserts its properties and the lemmas that make them inductive
(the design's state against the model's); ``ec_top_fault`` and
``ec_top_guard`` also assert the switch group, and ``ec_top_out`` the
switch and fault groups, as lemmas. Registered copies of the previous one or
two cycles in the harness turn each "in the cycle after" property into
one boolean expression.

============== ========================================= =========================================
run            property (assertion)                      lemmas
============== ========================================= =========================================
ec_top_switch  both copies' state equal                  design state, drain count, release flag
               (``a_sw_copies_equal``); each copy's ack, and captured fields follow the model's
               load, pending, started, fetch stop, load  cycle (``a_sw_state``,
               fields and clear equal the model's        ``a_sw_drain_count``, ``a_sw_released``,
               (``a_sw_a_*``, ``a_sw_b_*``): fields      ``a_sw_captured``, ``a_sw_phase_range``);
               sampled in cycle 0 and held while pending capture history against the cycle
               (``a_sw_*_fields``); load exactly 5       (``a_capture_hist``)
               cycles and ack rising exactly 6 cycles
               after a capture (``a_load_cycle5``,
               ``a_ack_rise_cycle6``); ``cfg_ack_o``
               (``a_ack_pin``) held while valid stays
               high, low once valid is sampled low, one
               cycle when valid fell before it
               (``a_ack_held``, ``a_ack_released``,
               ``a_ack_one_cycle``); both machines take
               the loaded bank (``a_bank_loaded``)
ec_top_fault   ``fault_o`` and ``fault_cause_o`` equal   the two fault flops agree
               the model (``a_fault_model``,             (``a_fault_flops_equal``)
               ``a_cause_model``); set by any mismatch,
               held until a clearing load without a
               mismatch, cleared by it, risen only from
               a mismatch (``a_fault_sets``,
               ``a_fault_holds``, ``a_fault_clears``,
               ``a_fault_rises_on_mismatch``); the first
               mismatch's bits (``a_cause_first``);
               clear in reset (``a_fault_in_reset``);
               fetch stopped while faulted
               (``a_fetch_stop_on_fault``); a bank
               difference is a PC mismatch, except in
               a recovery load (``a_bank_compare``)
ec_top_out     ``out_o`` equals the model                each copy's commit register holds the
               (``a_out_model``, ``a_out_next``): it     model's request (``a_out_commit0..2``,
               changes only on a checked write or to     ``a_out_req_safe``,
               SAFE_OUT; SAFE_OUT in the second cycle    ``a_out_req_after_reset``)
               after a mismatch, a latched fault or a
               clearing load (``a_out_safe_after_*``,
               ``a_out_safe_while_fault``), at once in
               reset and in the two cycles after it
               (``a_out_safe_in_reset``,
               ``a_out_safe_after_reset``); the pins are
               the bitwise majority of the copies
               (``a_out_vote``), which agree
               (``a_out_copies_equal``)
ec_top_guard   each bank changes only at the end of the  the store's write register holds the
               cycle after an accepted write to it, at   model's: the write accepted in the cycle
               its address, in reset too                 before, its bank in both bits
               (``a_guard_bank0``, ``a_guard_bank1``),   (``a_guard_write_reg``), empty after a
               and the write lands then                  dropped write and after a cycle in reset
               (``a_guard_accept_lands``); a bank either (``a_guard_drop_empty``,
               machine runs never changes                ``a_guard_reset_empty``); the switch
               (``a_guard_active0``,                     group; the ready flag and the block
               ``a_guard_active1``); a write judged at   reset are two votes of the same three
               an active or pending bank never lands     chain flops, so no state of the
               (``a_guard_drop_never_lands``), nor one   induction can set them apart
               judged in reset (``a_guard_reset``); no
               write enable at an active bank, nor at
               the bank of a switch pending at
               judgement (``a_guard_we_active``,
               ``a_guard_we_pending``); ``prog_err_o``
               high exactly in the cycle after a write
               dropped at judgement or at the second
               check, never in reset
               (``a_prog_err_exact``,
               ``a_guard_reset``); without an upset the
               second check never drops a write, in the
               model and in the store
               (``a_guard_no_late_drop``,
               ``a_guard_store_no_late_drop``)
ec_top_compare for any pair of switch-copy states, any   none: the compares are combinational, so
               checker bank and verdict: the PC cause is each property is its own induction step
               the checker's or a bank difference
               outside a recovery load
               (``a_cmp_pc_cause``); the switch cause is
               the copies' compare, ``started`` left
               out in a recovery load
               (``a_cmp_switch_cause``); the data causes
               are the checker's
               (``a_cmp_data_causes``); ``fault_o`` is
               the latch or that compare,
               in its own cycle (``a_cmp_fault_pin``)
============== ========================================= =========================================

The same properties run as concurrent SVA in Verilator, bound into the
unit benches and the top bench (formal/echo_check/sva/):

================= ============================ ==================================================
module            bound into                   what it checks
================= ============================ ==================================================
ec_switch_sva     every ec_switch_ctrl         capture, drain 1 to 4, load 5, ack 6 (one
                                               sequence); fields of cycle 0 held while pending;
                                               clear only at the load; ack held, released, one
                                               cycle after an early release; fetch stop; started
ec_fault_sva      every ec_fault_ctrl          set by any mismatch; held unless a clear bit
                                               without a mismatch; cleared by both clear bits;
                                               rises only on a mismatch; first cause, held while
                                               faulted; clear in reset
ec_out_sva        every ec_out_ports           the pins one cycle after the commit register took
                                               the request; SAFE_OUT two cycles after safe_i;
                                               hold; the vote; SAFE_OUT in reset
ec_guard_sva      every ec_prog_store          prog_err_o after exactly the dropped writes (at
                                               judgement or at the second check); an active
                                               bank stays unchanged; a bank changes only at the
                                               end of the cycle after an accepted write, which
                                               lands then; in reset too (a write accepted
                                               before it lands at its first edge, nothing
                                               presented in it lands)
ec_top_ctrl_sva   every echo_check             switch copies equal; ``cfg_ack_o`` the AND of
                                               both, high in cycle 6; fault set, held, cleared
                                               and first cause on the top level's mismatch and
                                               clearing load; ``out_o`` only by a checked write
                                               or SAFE_OUT, SAFE_OUT two cycles after a
                                               mismatch; bank compare (not in a recovery
                                               load); switch cause equal to the copies'
                                               compare (``started`` left out in a recovery
                                               load), ``fault_o`` high in its cycle; copy A's
                                               view of the guard drops the same writes
================= ============================ ==================================================

The unit benches ec_switch_ctrl, ec_fault_ctrl, ec_out_ports and
ec_prog_store and the top bench list them in their ``tb.f``; each module
prints its evaluation counts (``COVER sva`` lines) at the end of a run.
While the top bench plants an upset (its fault tests), ec_switch_sva and
the switch and guard assertions of ec_top_ctrl_sva stand down through
their ``upset_expected`` bit; the fault, pin and compare assertions hold
under any upset and stay on, so they see the mismatches. Its ``COVER
sva`` line also counts the recovery loads in which a bank or
``started`` difference was left out of the compares.

``ec_top_cover`` runs the same harness in cover mode with every
assertion above on, but for the two that the second check never drops a
write (with the checker's bank cut free it may: ``c_late_drop``); each
cover is reached:

============================ ================================================= ====
cover                        reached trace                                     step
============================ ================================================= ====
c_switch_cause               the fault set by a switch cause                   4
c_bank_mismatch              the fault set by a difference of the two banks    4
c_cause_held                 a second, different mismatch while faulted        5
c_drop_pending               ``prog_err_o`` for a write to a pending bank that 5
                             no machine runs
c_cycle0_write_lands         a write judged in cycle 0 of a switch to the bank 5
                             being switched to lands while the switch pends
c_lands_in_reset             a write accepted in the cycle before a reset      5
                             lands at the first edge in reset
c_out_write_lands            a checked write moves the pins                    5
c_mismatch_to_safe           pins away from SAFE_OUT, back to it after a       6
                             mismatch with no fault latched before
c_load_fields_changed        a load after all three fields changed while       8
                             pending
c_first_start                the first ack after reset                         9
c_drop_active                ``prog_err_o`` for a write to the running bank    9
c_accept_after_start         a write lands in the idle bank after the start    9
c_fault_cleared              a clearing load clears the fault                  9
c_clear_banks_differ         one clearing switch ends a fault although the     9
                             two banks still differ in its load cycle (a
                             recovery load)
c_load_banks_differ_flagged  a bank difference in a load cycle without a       9
                             latched fault sets the fault
c_fault_kept_by_plain_switch a switch without clear acknowledges and leaves    9
                             the fault
c_ack_held                   ack high in two cycles in a row                   10
c_ack_one_cycle              a one-cycle ack after valid fell and rose again   10
c_late_drop                  the second check drops a write: the checker's     10
                             bank (cut free) moved onto it between judgement
                             and write; ``prog_err_o`` pulses, no bank changes
============================ ================================================= ====

Deliberate test bugs for these proofs, each applied by a script to a copy
of the RTL outside the repository and never to the product, all run on
the RTL as it stands (the compares' recovery-load exemptions in place). On
each copy the proof ends undecided (the induction step fails, which
``make formal`` counts as failed); the same properties checked from reset
(mode bmc, depth 20) then fail at the step shown, so the failure is a
real trace. A bug that only matters when the two switch copies differ
passes every proof but ``ec_top_compare``: elsewhere the copies never
differ without an upset.

.. list-table::
   :header-rows: 1

   * - file
     - old line
     - new line
     - proof that fails (first failed assertions)
     - step
   * - ec_switch_ctrl.sv
     - ``localparam ec_pkg::drain_count_t DRAIN_LAST = ec_pkg::drain_count_t'(ec_pkg::DRAIN_CYCLES - 1);``
     - the same with ``DRAIN_CYCLES - 2`` (load in cycle 4)
     - ec_top_switch (a_load_cycle5, a_sw_a_load, a_sw_b_load)
     - 7
   * - ec_switch_ctrl.sv
     - ``ec_pkg::SW_DRAIN: begin``
     - ``ec_pkg::SW_DRAIN: begin status_d.entry_pc = cfg_req_i.entry_pc;`` (entry PC taken while pending)
     - ec_top_switch (a_sw_a_fields, a_sw_b_fields, a_sw_captured)
     - 5
   * - ec_switch_ctrl.sv
     - ``if (!cfg_req_i.valid || status_q.released) begin``
     - ``if (!cfg_req_i.valid) begin`` (no one-cycle ack after an early release)
     - ec_top_switch (a_ack_one_cycle, a_ack_pin, a_sw_a_ack, a_sw_b_ack)
     - 10
   * - echo_check.sv
     - ``assign cfg_ack_o = sw_a_ack && sw_b_ack;``
     - ``assign cfg_ack_o = sw_a_ack || sw_b_load;`` (ack in the load cycle)
     - ec_top_switch (a_ack_pin, a_ack_rise_cycle6)
     - 8
   * - echo_check.sv
     - ``assign cfg_ack_o = sw_a_ack && sw_b_ack;``
     - ``assign cfg_ack_o = (sw_a_ack || sw_a_load) && sw_b_ack;``
     - none: ec_top_switch passes. Equivalent without an upset: copy A's load and copy B's ack never coincide while the copies agree (``a_sw_copies_equal``); it differs only under an upset in a copy, which the copies' compare flags
     - not caught
   * - ec_fault_ctrl.sv
     - ``end else if (any_mismatch && !fault_o) begin``
     - ``end else if (any_mismatch) begin`` (cause overwritten by later mismatches)
     - ec_top_fault (a_cause_model)
     - 5
   * - ec_fault_ctrl.sv
     - ``assign any_mismatch = |mismatch_i;``
     - ``assign any_mismatch = |mismatch_i[2:0];`` (the switch cause ignored)
     - ec_top_fault (a_fault_model, a_fault_sets; from reset also a_cause_first, a_cause_model)
     - 4
   * - echo_check.sv
     - ``assign pipe_fetch_stop = sw_a_fetch_stop || sw_b_fetch_stop || fault_latched;``
     - the same without ``|| fault_latched``
     - ec_top_fault (a_fetch_stop_on_fault)
     - 9
   * - echo_check.sv
     - ``fault_mismatch.pc_mismatch     = shadow_mismatch.pc_mismatch || bank_mismatch;``
     - the same without ``|| bank_mismatch``
     - ec_top_fault (a_bank_compare), ec_top_compare (a_cmp_pc_cause)
     - 1
   * - echo_check.sv
     - ``assign recovery_load = sw_a_load && sw_b_load && fault_latched;``
     - ``assign recovery_load = (sw_a_load || sw_b_load) && fault_latched;`` (both exemptions widened to a load cycle of one copy)
     - ec_top_compare (a_cmp_pc_cause); ec_top_fault passes (equivalent while the copies agree)
     - 4
   * - echo_check.sv
     - ``assign recovery_load = sw_a_load && sw_b_load && fault_latched;``
     - ``assign recovery_load = sw_a_load && sw_b_load;`` (exempt in every load cycle: a bank flip in the load cycle itself goes unseen)
     - ec_top_compare (a_cmp_pc_cause, a_cmp_switch_cause, a_cmp_fault_pin); ec_top_fault (a_bank_compare)
     - 1; 8
   * - echo_check.sv
     - ``assign bank_mismatch   = !recovery_load && (pipe_bank != shadow_bank);``
     - ``assign bank_mismatch   = (pipe_bank != shadow_bank);`` (banks compared in a recovery load too: one clearing switch no longer ends a bank fault)
     - ec_top_compare (a_cmp_pc_cause); ec_top_fault (a_fault_model, a_fault_clears, a_cause_model)
     - 4; 9
   * - echo_check.sv
     - ``assign bank_mismatch   = !recovery_load && (pipe_bank != shadow_bank);``
     - ``assign bank_mismatch   = !(sw_a_pending && sw_b_pending && fault_latched) && (pipe_bank != shadow_bank);`` (banks not compared through a whole switch while faulted)
     - ec_top_compare (a_cmp_pc_cause); ec_top_fault (a_bank_compare)
     - 4; 4
   * - echo_check.sv
     - ``assign bank_mismatch   = !recovery_load && (pipe_bank != shadow_bank);``
     - ``assign bank_mismatch   = !(sw_a_pending && sw_b_pending) && (pipe_bank != shadow_bank);`` (banks not compared through any switch)
     - run in Verilator only: built into a copy of the top bench, the twin ``a_top_bank_compare`` stops the ``fault_causes`` run (seed 1) at the first bank flip in a drain cycle
     - the cycle of the flip
   * - echo_check.sv
     - ``if (recovery_load) begin`` (the started flags left out of the copies' compare)
     - ``if (1'b0) begin`` (started compared in a recovery load too)
     - ec_top_compare (a_cmp_switch_cause); ec_top_fault passes (equivalent while the copies agree)
     - 4
   * - echo_check.sv
     - ``if (recovery_load) begin``
     - ``if (1'b1) begin`` (started never compared)
     - ec_top_compare (a_cmp_fault_pin, a_cmp_switch_cause); ec_top_switch passes (equivalent while the copies agree)
     - 1
   * - echo_check.sv
     - ``assign out_safe = fault_latched || (fault_mismatch != '0) || sw_a_clear || sw_b_clear;``
     - the same without ``(fault_mismatch != '0)``
     - ec_top_out (a_out_commit0..2: the request the ports took is not the specification's)
     - 4
   * - ec_out_ports.sv
     - ``if (commit_q[c].safe) begin``
     - ``if (commit_q[c].safe && !commit_q[c].we) begin`` (a write wins over SAFE_OUT)
     - ec_top_out (a_out_model, a_out_next, a_out_safe_after_mismatch)
     - 5
   * - ec_prog_store.sv
     - ``assign write_accept = prog_req_i.valid && !(bank_active || bank_pending);``
     - ``assign write_accept = prog_req_i.valid && !bank_active;`` (a write to the pending bank lands)
     - ec_top_guard (a_guard_write_reg; from reset also a_guard_we_pending)
     - 5
   * - ec_prog_store.sv
     - ``assign write_accept = prog_req_i.valid && !(bank_active || bank_pending);``
     - ``assign write_accept = prog_req_i.valid && !bank_pending;`` (a write to the active bank is accepted; the second check drops it a cycle late)
     - ec_top_guard (a_guard_write_reg, a_guard_store_no_late_drop; from reset a_guard_write_reg)
     - 10
   * - ec_prog_store.sv
     - ``prog_err_q <= write_drop || late_drop;``
     - ``prog_err_q <= write_drop || late_drop || prog_err_q;`` (the error pulse sticks)
     - ec_top_guard (a_prog_err_exact)
     - 6
   * - echo_check.sv
     - ``store_req.valid = prog_req_i.valid && rst_ready;``
     - ``store_req.valid = prog_req_i.valid;`` (a write in reset is accepted)
     - ec_top_guard (a_guard_write_reg)
     - 1
   * - ec_prog_store.sv
     - ``assign bank_we = (write_valid_q && !late_drop) ? (ec_pkg::NBANKS'(1) << write_bank_q) : '0;`` and the array's ``.waddr_i(write_addr_q)``, ``.wdata_i(write_data_q)``
     - ``assign bank_we = write_accept ? (ec_pkg::NBANKS'(1) << prog_req_i.bank) : '0;`` with ``.waddr_i(prog_req_i.addr)``, ``.wdata_i(prog_req_i.data)`` (the write lands from the raw request, one edge early)
     - ec_top_guard (a_guard_bank0, a_guard_accept_lands; from reset a_guard_bank1, a_guard_reset)
     - 4
   * - ec_prog_store.sv
     - ``assign late_drop = write_valid_q && (late_active || (write_bank_q != write_bank_copy_q));``
     - the same ``|| (guard_pending_i && write_bank_q == guard_pending_bank_i)`` (the second check also guards the pending bank: a write judged in cycle 0 of a switch to its bank is lost)
     - ec_top_guard (a_guard_store_no_late_drop; with the two no-late-drop assertions taken out, a_guard_bank0, a_guard_accept_lands and a_prog_err_exact at step 5)
     - 4
   * - ec_prog_store.sv
     - ``assign late_drop = write_valid_q && (late_active || (write_bank_q != write_bank_copy_q));``
     - the same with ``prog_req_i.bank`` for ``write_bank_copy_q`` (the copy compared with the next request)
     - ec_top_guard (a_guard_store_no_late_drop; with the two no-late-drop assertions taken out, the same three at step 5)
     - 4
   * - ec_prog_store.sv
     - ``assign late_drop = write_valid_q && (late_active || (write_bank_q != write_bank_copy_q));``
     - ``assign late_drop = 1'b0;`` (no second check)
     - none of these: ec_top_guard passes, as without an upset the second check never drops a write (a_guard_no_late_drop). ec_top_cover fails (c_late_drop unreached), and ec_core_mismatch ends undecided (a_rt_level, a_rt_in_operand); from reset (bmc, depth 14) it fails a_p3_level: the core harness's free pending input lets a load make the written bank active between judgement and write
     - 7 (ec_core_mismatch)

Six of these deliberate bugs were also built into copies of the unit
benches and run on the first line of each run list, past the first
error; the SVA twins fire on each: ``a_sw_ack_one_cycle`` (no one-cycle
ack, bench ec_switch_ctrl), ``a_cause_holds`` (cause overwritten,
ec_fault_ctrl), ``a_out_next`` and ``a_out_safe_next`` (a write over
SAFE_OUT, ec_out_ports), and in ec_prog_store, whose bench moves the
guard inputs between judgement and write: the two ``only_by_accept``
assertions and ``a_guard_err_only_after_drop`` (the pending bank
written), ``a_guard_bank0_protected``, ``a_guard_bank1_protected`` and
``a_guard_err_after_drop`` (no second check), the two ``only_by_accept``
assertions and ``a_guard_accept_lands`` (the write landing from the raw
request).

Not proved
----------

* ``ec_core_formal`` leaves out ec_switch_ctrl, ec_fault_ctrl,
  ec_out_ports, ec_rst_sync, the input sample register and the top-level
  wiring; it drives fetch stop, load and clear from its own environment
  above. ``ec_top_formal`` has all of them, but with the checker's
  verdict, write stream and (in three runs: ec_top_fault, ec_top_compare,
  ec_top_cover) bank cut free: no one model proves the machines and the
  control together.
* Behaviour under an upset: that the checker fires is not proved; the
  core proofs only show it stays silent without one. The control proofs
  hold for any checker verdict, so a mismatch an upset causes is latched,
  sends the pins to SAFE_OUT and stops fetch as specified.
  ``ec_top_compare`` shows that any difference of the two switch copies
  (``started`` aside in a recovery load) is a switch cause and raises
  ``fault_o`` in its cycle; what the design does next under that upset
  (the timeline, the latch, the pins), and any upset in a fault flop, an
  output copy or commit register, a reset synchronizer chain or the
  store's write register (the second check's drop of a write whose two
  bank bits differ), is outside every proof (the lemmas that the copies
  agree assume none).
* ec_rst_sync's own behaviour (assertion, release after two edges, the
  vote) is not proved; the control proofs use it as built.
* The program store arrays and its write register are flops with no
  reset: the proofs take any initial contents and register value and the
  arrays' own behaviour (hold unless written), not a model of a macro.
* ``ec_core_cover`` and ``ec_top_cover`` are bounded (depth 30 and 24):
  they show the covers are reachable, not that the assumptions hold
  forever.
* The concurrent SVA inside the RTL is not part of these proofs: they
  read the RTL with ``SYNTHESIS`` defined.

Coverage
========

``make coverage`` rebuilds every echo_check unit bench and the top bench
with the test flags plus ``--coverage-line --coverage-user`` in
``$(BUILD)/coverage/``, runs each bench's whole run list (each run writes
its own data file) and merges the data with ``verilator_coverage``. The
line and branch figures of every file of ``rtl/echo_check/echo_check.f``
and the total come from lcov (``--list`` and ``--summary``) on the info
file ``verilator_coverage --write-info`` writes; the covergroup bins are
read from the merged data file. It prints all of them and two ``TARGET``
lines, and fails when a run fails, when a data file is missing, when the
lines or the branches of any file or of the total fall below 90%, when a
file other than ``ec_pkg`` has no row, or when a bin is not hit. The
upset campaign is not part of it.

Verilator counts the lines of procedural code (``always`` blocks,
functions, tasks) and, as branches, every ``if``, ``else``, ``case`` arm
and ``?:`` arm, continuous assignments included. lcov counts a branch once
per instance of its module in each bench, so a branch of ec_regarray
counts for the program banks and both register files. ``ec_pkg`` (types,
constants and one-expression helpers) has nothing to count. The figures
say how much of the code ran and which way each decision went, not that
every expression took every value. ``get_coverage()`` returns 0 in this
Verilator, so the bins are never read from a running test.

Exclusions
----------

``tests/echo_check/coverage.vlt`` holds every exclusion, each with its
reason. The exclusions are line ranges, so they move with the RTL:
``make coverage`` first checks (``make coverage-exclusions`` does it
alone) that each range still starts and ends where its reason says and
that every ``ifndef SYNTHESIS`` section of the file list has one, and
fails otherwise.

================================ ================================================
excluded                         reason
================================ ================================================
the ifndef SYNTHESIS section of  assertion-only code: the checks and the
every file that has one          registers and decodes only they read;
                                 synthesis never sees it
the default arm of the switch    ``switch_state_e`` has four values and the case
controller's state case          lists all four: unreachable, present so that
                                 synthesis sees a full case
================================ ================================================

Cover points
------------

The test plan's cover points are covergroups of the top bench's cover
class (``ec_cover`` in ``ec_top_pkg``), sampled by its reference model
and by the directed tests from what the bench drove and checked. A build
without ``--coverage-user`` samples them and records nothing. Besides
these, the top bench and the unit benches with random traffic print cover
counts of their own in ``make test``; the top bench and the ec_pipe,
ec_shadow, ec_switch_ctrl, ec_rst_sync, ec_fault_ctrl and ec_out_ports
benches fail a run that misses one its settings must reach (the ec_pipe
bench's fetch stops with valid slots, for example), the ec_prog_store
bench only prints its counts, and the exhaustive and directed benches
(ec_alu, ec_regarray, ec_vpc) have none.

=================== ===================================================== =====
covergroup          bins                                                  bins
=================== ===================================================== =====
cg_hazard           the newest earlier writer of the register read, one,  15
                    two or three instructions back by program order,
                    crossed with where the operand came from: a bypass
                    (the writer still in P3, P2 or RT), the register
                    file (a taken branch between them let the writer
                    retire), the input sample (an IN address, whose
                    discarded write never forwards)
cg_operand          the operand select of every read: input sample, P3,   5
                    P2, RT, register file
cg_switch_branch    the switch cycle, 0 to 4, in which BR holds a taken   5
                    branch: the switch was captured with the branch in
                    BR, RT, P2, P3 or EX, so it meets each cycle of the
                    branch's resolution and squash
cg_squash_out       an OUT write in a squashed slot, by the slot's stage  4
                    when BR squashes it: RT, P2, P3, EX
cg_in_read          an IN read of port 0 to 7 whose sample changed in the 8
                    cycle before (the inputs change every cycle)
cg_same_cycle_rw    EX reads the R or the OUT register that RT writes in  4
                    the same cycle; one instruction reads and writes one
                    R or one OUT register
cg_fault            a fault of each cause: write address, write data, PC, 4
                    switch copies (``fault`` and ``fault_causes`` tests)
cg_switch_clear     every load, clearing or not, crossed with the fault   8
                    latched or not
cg_write_drop       a write dropped at the running bank, at the running   4
                    bank while a switch is pending, at the pending bank,
                    and presented in reset
cg_reset            the switch state of the cycle a reset asserts: idle   5
                    before the first switch, idle while running, drain,
                    load, acknowledge
cg_recovery         one clearing switch ends the fault of a pipeline or   24
                    checker bank-select flip or a copy A or copy B
                    ``started`` flip, each while running, in a drain
                    cycle, in the load cycle of a switch with no fault
                    latched (there the next clearing switch) and in the
                    recovery load of the clearing switch, and their
                    cross (``fault_causes``, ``upset_recovery``;
                    the bank flips in a drain cycle are
                    ``fault_causes``' cases, the rest
                    ``upset_recovery``'s)
=================== ===================================================== =====

Figures
-------

From one ``make coverage`` run (in ``.ci/run``) on the RTL with the
program store's write register: 83 runs of the eleven benches (55 unit runs, 28
top-level runs), all passed; the upset campaign not included. Lines and
branches as lcov counts them (``lcov --list``):

================== ============== =============
file               lines          branches
================== ============== =============
ec_pkg             no row         no row
ec_alu             18 of 18       88 of 88
ec_regarray        21 of 21       183 of 183
ec_vpc             1 of 1         6 of 6
ec_rst_sync        6 of 6         24 of 24
ec_prog_store      13 of 13       32 of 32
ec_out_ports       23 of 23       96 of 96
ec_fault_ctrl      21 of 21       48 of 48
ec_pipe            45 of 45       118 of 118
ec_shadow          27 of 27       66 of 66
ec_switch_ctrl     30 of 30       68 of 68
echo_check         19 of 19       6 of 6
total              224 of 224     735 of 735
                   (100%)         (100%)
================== ============== =============

``ec_pkg`` has no row: its functions are inlined where they are used
and counted there. The ec_prog_store bench makes public only the two
bank bits it flips through VPI (its ``tb.vlt``); with every signal public
(``--public-flat-rw``) the build kept the package's functions with 22
coverage points that nothing in that bench calls, and the run failed at
91.1% of lines (``make coverage-echo_check``).

Covergroup bins: 86 of 86 hit. The fewest hits: a fault of the write
address, 3; a reset in the load cycle, 3; each of the eight
``cg_recovery`` crosses with the load cycle and the recovery load, 5; a
non-clearing load with the fault latched, 6. Every other bin is hit at
least 8 times.

Before the exclusions were added, an earlier run on a previous RTL
(without the output ports' commit stage and the reset-gated store write)
left only the switch controller's default arm unhit.

Mutants
=======

``make mutants`` applies 30 one-line RTL faults, each a deliberate test
bug, to its own copy of the tree (never to the product), builds the bench
named in its row there and runs the named line of that bench's run list
(``tests/tools/run_mutants``). A fault is killed when that run fails by its
own checks; a build error or a wall-clock time-out is no kill, and the
target fails on either, on any survivor that is not one of at most two
waived rows, and on a row whose old text no longer stands at its line.

The table is ``tests/cases/echo_check.mutants``: file, line, class, bench,
run line, old text, new text and expectation. The lines were drawn once
with ``shuf`` (random source ``yes 20261219``) from the candidate list of
``tests/tools/mutant_lines`` (every synthesizable statement line of
rtl/echo_check, assertion sections left out, classed control or data), 15
from each class; the table's header gives the commands. The new text of
each row was then written as a plausible one-line design slip at that line.

Result of ``make mutants-echo_check`` on the RTL with the program store's
write register: 30 killed, 0 survived, none waived. The first check that
failed in each run:

=== ==================== ======= ========================================================== ==================================
id  line                 class   test run                                                   first check that failed
=== ==================== ======= ========================================================== ==================================
c01 ec_pipe.sv:107       control ec_pipe +seed=1 +cycles=60000                              bench check
c02 ec_switch_ctrl.sv:91 control ec_switch_ctrl +seed=1 +switches=400                       bench check
c03 ec_rst_sync.sv:39    control ec_rst_sync +seed=1                                        bench check
c04 ec_pipe.sv:66        control ec_pipe +seed=1 +cycles=60000                              assertion a_p3_level
c05 ec_fault_ctrl.sv:37  control ec_fault_ctrl +seed=1                                      bench check
c06 ec_fault_ctrl.sv:24  control ec_fault_ctrl +seed=1                                      bench check
c07 ec_pipe.sv:75        control ec_pipe +seed=1 +cycles=60000                              assertion a_operand_onehot
c08 ec_pipe.sv:47        control ec_pipe +seed=1 +cycles=60000                              bench check
c09 ec_fault_ctrl.sv:58  control ec_fault_ctrl +seed=1                                      bench check
c10 ec_regarray.sv:41    control ec_regarray +seed=1                                        assertion a_hold_without_write
c11 ec_fault_ctrl.sv:44  control ec_fault_ctrl +seed=1                                      bench check
c12 echo_check.sv:274    control echo_check_top +test=fault_causes +seed=1                  bench check
c13 ec_prog_store.sv:97  control ec_prog_store +seed=1                                      bench check
c14 ec_pipe.sv:78        control ec_pipe +seed=1 +cycles=60000                              assertion a_operand_onehot
c15 ec_prog_store.sv:50  control ec_prog_store +seed=1                                      assertion a_pending_bank_protected
d01 ec_shadow.sv:154     data    ec_shadow +seed=1 +mode=clean +cycles=30000 +load_cases=40 bench check
d02 ec_rst_sync.sv:33    data    ec_rst_sync +seed=1                                        bench check
d03 ec_pipe.sv:45        data    ec_pipe +seed=1 +cycles=60000                              assertion a_p3_level
d04 ec_pipe.sv:70        data    ec_pipe +seed=1 +cycles=60000                              assertion a_p3_level
d05 ec_out_ports.sv:93   data    ec_out_ports +seed=1                                       bench check
d06 ec_alu.sv:36         data    ec_alu +seed=1                                             bench check
d07 echo_check.sv:111    data    echo_check_top +test=random +seed=1 +cycles=60000          bench check
d08 ec_out_ports.sv:57   data    ec_out_ports +seed=1                                       bench check
d09 ec_alu.sv:49         data    ec_alu +seed=1                                             bench check
d10 ec_alu.sv:30         data    ec_alu +seed=1                                             bench check
d11 ec_pipe.sv:140       data    ec_pipe +seed=1 +cycles=60000                              bench check
d12 ec_pipe.sv:124       data    ec_pipe +seed=1 +cycles=60000                              assertion a_p2_level
d13 ec_pipe.sv:48        data    ec_pipe +seed=1 +cycles=60000                              assertion a_p3_in_operand
d14 ec_out_ports.sv:70   data    ec_out_ports +seed=1                                       bench check
d15 ec_alu.sv:40         data    ec_alu +seed=1                                             bench check
=== ==================== ======= ========================================================== ==================================

Nine of the 30 were first caught by an assertion (the RTL's own or an SVA
twin of a proof), which stops the run with an error exit before the
bench's own model comparison reaches the fault; the other 21 by the bench's
comparison against its model.
