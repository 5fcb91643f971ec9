==============
Upset campaign
==============

The requirement: of 2,000 single-bit upsets forced into the flops of
echo_check on fixed seeds, at least 99% are masked or flagged before a
wrong value reaches a pin, and every miss is printed. The campaign is the
bench ``echo_check_upset`` (tests/echo_check/upset/), run by ``make test``;
its classes are those of the upset policy (Architecture, Upset policy).

Method
======

::

   synthesis (Yosys, read_slang -DSYNTHESIS, flatten)
        |  every flop bit by RTL name and bit (flops.txt, made at build time)
        v
   population = list - exclusions          workload = top bench random test
        |                                        | run once upset-free,
        |                                        | checked by its scoreboard
        |                                        v
        |                      recording: inputs at every edge, pins and
        |                      every flop in every cycle
        v                                        |
   draw bit (uniform) and cycle p (uniform over the running part)
        |                                        |
        +--> restore every flop to the recording's values after edge p,
             drive the recorded inputs, invert the bit through VPI
                  |
                  v
             pins compared with the recording cycle by cycle -> class

Population
   ``mk/upset.mk`` runs Yosys on ``rtl/echo_check/echo_check.f``
   (``read_slang -DSYNTHESIS``, ``hierarchy``, ``proc``, ``flatten``,
   ``opt_clean``) and writes every flop bit of the netlist, named by the
   variable it drives and the bit within it, to
   ``$(BUILD)/echo_check_upset/flops.txt`` next to the bench's simulator.
   Nothing is typed in: a flop added or renamed in the RTL is in the next
   run. The bench opens every listed variable by its hierarchical name
   through Verilator's VPI (``--vpi --public-flat-rw``); a listed variable
   it cannot reach, or a bit beyond its width, fails the run. The RTL has
   no hook: the design under test is the one that ships.

Workload
   The top bench's constrained-random test (``ec_random_test`` of
   tests/echo_check/top/ec_top_pkg.sv) on the fixed seeds of
   ``tests/cases/echo_check_upset_workloads.txt``: its program generator
   (hazards at distance one to three, dense branching, IN and OUT
   addresses), inputs changing every cycle, switches with and without clear
   at random cycles (timed to resolving branches, with fields changing and
   valid falling early), reloads of the inactive bank and writes aimed at
   the active and pending banks. Resets in operation are turned off (the
   power-on reset stays). The random part is followed by a tail of 2,000
   cycles of running with inputs changing every cycle (``+window=``). The
   upset-free run is checked by the top bench's scoreboard against its
   model (every retirement, every pin, the cycle and latency targets, its
   cover points); a workload that fails it fails the campaign, and
   ``fault_o`` must stay low throughout.

Recording
   For each workload, once: the inputs at every rising edge, the five pins
   in every cycle, and every flop of the synthesis (the population and the
   exclusions: the program store's arrays and write register, the input
   sample, the in-operand fields) in every cycle, through VPI.

Injection
   Bit uniform over the population, cycle uniform over the running part of
   the workload (from the first switch's load, when the engine has started,
   to the end of the random test, whose last cycles wind the handshake
   down and let the engine run). Just after edge p the bench deposits
   every flop of the recording's cycle p and drives that cycle's inputs,
   then inverts the one bit with ``vpi_put_value``: the flop holds the
   wrong value for the whole cycle, as after an upset between two edges,
   and takes its next value at the next edge. The bench reads the bit back;
   an upset that did not change it fails the run.

   Restoring a recorded cycle instead of replaying the workload from reset
   keeps 2,000 upsets within the budget; the program store's arrays and
   write register, which have no reset, are restored with every other
   flop. Two controls per workload show that the restore is faithful: a
   replay from reset (the store, arrays and write register, restored to
   its contents before the power-on reset, assertions on) and a restore of
   a random cycle without a flip must both equal the recording in every
   cycle, pins and every flop. The RTL's assertions are on in the upset-free
   runs and the replays from reset, and off in upset runs, where an upset
   legitimately breaks the invariants they state. The upset-free run has
   them off for its power-on edge, the replay from reset for its edge into
   reset and the power-on edge after it: the replay restores the store
   after the edge into reset, so at the next edge the write register may
   hold a set valid bit from before the reset (in the first workload its
   power-up value), which the store's reset assertion (register empty
   after an edge in reset) would flag although the recording did the same.

Comparison
   From cycle p on, ``out_o``, ``fault_o`` and ``cfg_ack_o`` are compared
   with the recording in every cycle; ``prog_err_o`` and ``fault_cause_o``
   are diagnostic and their differences are counted on their own. Every
   four cycles the whole flop state is compared with the recording: once
   equal, the rest of the run is the recording's (the same inputs from the
   same state), so the run ends there. A run also ends once it is classed
   flagged.

Exclusions
==========

The specification's exclusions (Architecture, Upset policy), each with
its reason; the bench applies them by name to the synthesized list and
prints the count of each. The run fails before its first upset if any of
the seven program store variables below (two arrays, five register
fields) is not in the flop list, or if fewer than the four exclusions
match it.

.. list-table::
   :header-rows: 1

   * - flops
     - bits
     - reason
   * - ``u_store.gen_bank[0..1].u_bank.mem_q``
     - 4,096
     - program store arrays: one store read by both machines, so an upset
       is executed identically by both
   * - ``u_store.write_valid_q``, ``write_bank_q``, ``write_bank_copy_q``,
       ``write_addr_q``, ``write_data_q``
     - 41
     - program store write register (valid, the bank bit and its copy,
       address, data): it holds an accepted word for one cycle on its way
       into that shared store and is part of the store. By the
       specification (Architecture, Program store, Second check) an upset
       in its address, data or valid bit changes a word of a bank no
       machine runs, and a write whose two bank bits differ is dropped,
       so one upset there cannot write a bank the guard protects
   * - ``in_sample_q``
     - 128
     - input sample: one sample used by both machines
   * - ``u_pipe.p3_q``, ``p2_q``, ``rt_q``
     - 48
     - their ``in_operand`` fields: the input sample travelling with a
       slot; the checker takes the retire slot's in-operand as its own
       operand

Population per unit
===================

Every other flop bit of the synthesis, by instance (the bench prints the
same table; figures from ``make test-echo_check_upset``). The write
register's 41 bits are new in the synthesis and all excluded, so the
population is the 1,365 bits it was before the register, the same list:

================ ============== ===== ===============================================
instance         unit           bits  flops
================ ============== ===== ===============================================
u_pipe           ec_pipe        101   ``pc_q`` 6, ``bank_q`` 1, ``br_taken_q`` 1,
                                      ``br_target_q`` 6; ``p3_q``, ``p2_q``,
                                      ``rt_q`` 29 each (valid, wa, wd, zero,
                                      target)
u_pipe.u_rf      ec_regarray    384   pipeline register file ``mem_q``
                                      (16 R + 8 OUT x 16)
u_shadow         ec_shadow      8     ``pc_q`` 6, ``bank_q`` 1, ``taken_q`` 1
u_shadow.u_rf    ec_regarray    384   checker register file ``mem_q``
u_switch_a       ec_switch_ctrl 14    ``status_q``
u_switch_b       ec_switch_ctrl 14    ``status_q``
u_fault          ec_fault_ctrl  6     ``fault_a_q``, ``fault_b_q``, ``cause_q`` 4
u_out            ec_out_ports   447   ``copy_q`` 3 x 128, ``commit_q`` 3 x 21
u_store          ec_prog_store  1     ``prog_err_q`` (the write register is
                                      excluded, above)
u_rst_sync       ec_rst_sync    6     ``sync_q``: three chains of two, read by
                                      the block reset's and the ready flag's votes
all                             1,365 of the 5,678 flop bits of the synthesis
================ ============== ===== ===============================================

Observation window
==================

An upset in cycle p is observed from cycle p to the end of its workload's
recording: at least 2,001 cycles (the tail and the random test's last
cycle), up to about 6,000 cycles for an upset early in the random part.
The window has to outlast the time until a corrupted register is next
read: a register of either machine is seen only when a
retired instruction reads it and its result depends on the wrong bit
(then the write data or the branch differs and the checker flags it), and
until then nothing reaches a pin. The random programs read R0 to R5 most
and the other registers seldom, and the tail has no switch, so no clearing
load resets a corrupted file there. The longest upset-to-``fault_o``
latency measured over the campaign is 269 cycles, about a seventh of
the shortest window. An upset whose corruption is still in architectural state
at the end of its window is latent and counted on its own line: a longer
window can move a latent upset to flagged (or, for a design fault,
missed), but not a flagged or missed one, nor a masked one whose whole flop
state came back to the recording's (in the run below, every masked upset).

Classes
=======

As the upset policy defines them:

masked
   No counted pin differs from the recording and ``fault_o`` stays low to
   the end of the window (or until the whole flop state is back on the
   recording's), and the architectural state at the end equals the
   recording's.

latent
   As masked, but the architectural state differs at the end of the
   window. Counted with masked and reported on its own line. The
   architectural state is both machines' register files
   (``u_pipe.u_rf.mem_q``, ``u_shadow.u_rf.mem_q``), both PCs and bank
   selects (``u_pipe.pc_q``, ``u_shadow.pc_q``, ``u_pipe.bank_q``,
   ``u_shadow.bank_q``) and the output port registers (``u_out.copy_q``).
   The bench also reports, for masked upsets, whether the program store
   differs at the end, and on its own whether any other flop does. The
   store counts its arrays and its write register: a word waiting in the
   register is a word on its way into the store, so a difference there is
   a store difference, not a difference of the machines' state.

flagged
   ``fault_o`` rose no later than the first cycle a counted pin differed.
   A pin that differs only by being on its safe side (``cfg_ack_o`` low,
   ``out_o[k]`` at ``SAFE_OUT[k]``) in the cycle before ``fault_o`` rises
   counts as flagged.

missed
   A counted pin differed first, or differed with no fault. Each miss is
   printed: flop, bit, cycle of the upset, the pin and cycle of the first
   wrong value, and whether ``fault_o`` ever rose.

The campaign run fails if the masked-or-flagged figure is under 99%, if
any upset could not be applied or classed, if it drew fewer than 2,000,
or if a workload or a control failed.

Figures
=======

``make test-echo_check_upset`` (the bench's run list, as ``make test``
runs it) prints, for the campaign line of the run list (draw seed 1,
2,000 upsets over the eight workloads of
``tests/cases/echo_check_upset_workloads.txt``, 250 each, each workload
4,000 random cycles and a 2,000-cycle tail)::

   TARGET upsets masked or flagged: 2000 of 2000 (100.00%) (make test)

============== ====== ====== ======= ======
unit           masked latent flagged missed
============== ====== ====== ======= ======
u_pipe            100      0      46      0
u_pipe.u_rf       494      8      32      0
u_shadow            0      0      12      0
u_shadow.u_rf     542     14      39      0
u_switch_a          0      0      24      0
u_switch_b          0      0      19      0
u_fault             9      0       1      0
u_out             668      0       0      0
u_store             1      0       0      0
u_rst_sync         13      0       0      0
all              1827     22     173      0
============== ====== ====== ======= ======

The masked column includes the latent ones. Every figure of this run
equals the one measured before the store had its write register: the
population is the same 1,365 bits in the same order, so the seed draws
the same upsets, and each upset-free run retires as many instructions
as before (the register's extra edge is invisible at the pins,
Architecture, Program store). Further lines of the same run:

* latent: 22, all in a register file entry (8 in the pipeline's, 14 in
  the checker's) that no retired result depended on before the end of the
  window;
* flagged: 173, none of them through the safe-side rule in this draw; the
  longest upset-to-``fault_o`` latency is 269 cycles;
* diagnostic pins (counted up to the cycle a run ends): ``prog_err_o``
  differed in 2 upsets, ``fault_cause_o`` in 138; no masked upset ended with
  the program store (arrays or write register) or any other flop
  differing from the recording;
* controls: for all eight workloads the replay from reset and the restore
  without a flip equal the recording in every cycle; every upset-free run
  passes the top bench's checks (1,501 to 2,366 retirements each).

Run time, in the run of these figures: the campaign took 14.5 s of CPU
in one process (58 s of wall time beside the focused run on a shared
machine with a layout running); ``make test-echo_check_upset`` took
101 s of wall time in all (the flop list, the bench's Verilator build
with ``--public-flat-rw`` and two compile jobs, and the two run lines
side by side); the flop list alone, timed apart, 1.7 s of wall time
(Yosys and the lister). Times vary with the machine and its load.

Focused run
-----------

A uniform draw reaches some windows too rarely to test them: a bank
select (2 of 1,365 bits) in the four drain cycles of a switch, a switch
copy or a fault flop in the load and ack cycles, the checker's taken flag
in a load cycle. ``+focus=`` lists flop variables; for each, every bit is
drawn from that variable, and the cycle from the running part or, for a
name written ``name@switch``, only from the switches' drain, load and ack
cycles. A focused run prints no TARGET line and passes only with no miss
at all. The run list's second line is one, 200 upsets per variable over
the same workloads, so ``make test-echo_check_upset`` (and ``make test``)
runs it beside the campaign; its figures, from the same run as the
campaign's, also equal those measured before the write register:

====================== ============ ====== ======= ====== ==========================================
variable               cycles       masked flagged missed note
====================== ============ ====== ======= ====== ==========================================
u_pipe.bank_q          switch       0      200     0      ``fault_o`` the cycle after the flip
u_shadow.bank_q        switch       0      200     0      same
u_switch_a.status_q    switch       0      200     0      ``fault_o`` in the cycle of the flip
u_switch_b.status_q    switch       0      200     0      same
u_fault.fault_a_q      switch       0      200     0      ``fault_o``, their OR, in the cycle of
                                                          the flip
u_fault.fault_b_q      switch       0      200     0      same
u_shadow.taken_q       switch       22     178     0      about as many masked as drawn load
                                                          cycles, where the PC compare is not
                                                          counted
u_pipe.br_taken_q      running part 2      198     0
u_pipe.br_target_q     running part 173    27      0      the target is used only when BR holds a
                                                          taken branch
====================== ============ ====== ======= ====== ==========================================

The focused run took 9.6 s of CPU. Earlier explorations of 800 upsets
each (not in the run list, cycles over the running part, on the RTL
before the write register) gave the same picture: both bank selects 800
of 800 flagged, both switch copies 800 of 800 flagged, ``u_pipe.rt_q``
562 masked, 238 flagged, 0 missed.

Misses
======

None in the campaign (0 of 2,000). Focused runs have found two miss
classes, both through the store's write guard, which reads the two
machines' bank selects:

Bank select flipped in a drain (closed)
   Found by a focused run on ``u_pipe.bank_q`` before the two machines'
   bank selects were compared with each other (2 of 800 upsets missed): a
   bank select flipped during a switch's drain (cycles 1 to 4) goes
   unseen, because nothing retires, the PC compare still agrees and the
   load overwrites the select. In those cycles, though, the store guard
   sees both banks as active and drops the reload words written to the
   inactive bank (``prog_err_o`` pulses, a diagnostic pin only). A later
   switch to that bank runs the stale words in both machines alike: for
   example an upset in cycle 2155 of workload 12 put a wrong value on
   ``out_o[3]`` in cycle 2444, and ``fault_o`` never rose. The bank compare
   (Architecture, Fault handling) closes it: a difference of the two bank
   selects counts as a PC mismatch. With it, focused runs of 800 upsets on
   each bank select gave 800 of 800 flagged. In some of those upsets (171
   of 800 on ``u_pipe.bank_q``) the guard still drops a write in the cycle
   of the flip; the fault is flagged first, and the bank lacks that word
   until it is reloaded.

Bank select flipped in the load cycle (closed)
   With the bank compare left out of every cycle in which both switch
   copies load, a bank select flipped in that cycle is overwritten by the
   load unseen, but in that cycle it still feeds the guard, so a program
   write to the bank that is otherwise writable there is dropped. The
   focused run of ``make test`` listed it::

      MISS u_pipe.bank_q bit 0 upset in cycle 1816 (seed 16, switch state
      ST_LOAD): first wrong value on out_o[0] in cycle 2173 (357 after the
      upset); fault_o rose: no; prog_err_o differed: yes

   The bank compare is now left out only of a recovery load (both copies
   load while a fault is latched, Architecture, Fault handling); in any
   other load cycle a bank difference is flagged. With it the focused run
   has no miss (table above).

Deliberate test bugs
====================

These are deliberate test bugs, each applied to its own copy of the
tree in a build folder and never to the product, to show that the
campaign can fail. Each copy ran the bench's whole run list (``make
test-echo_check_upset`` in the copy), the campaign (same seeds, 2,000
upsets) and the focused run, on the RTL of this page's figures, with the
store's write register. Every result equals the one measured before the
register.

.. list-table::
   :header-rows: 1

   * - file
     - old line
     - new line
     - campaign (run list line 1)
     - focused run (line 2)
     - ``make test-echo_check_upset``
   * - ec_out_ports.sv
     - ``assign out_o = voted;``
     - ``assign out_o = copy_q[0];`` (one copy drives the pins unvoted)
     - 1808 of 2000 (90.40%), 192 misses listed: 189 in u_out.copy_q, 3 in u_out.commit_q
     - passes (none of its variables drives a pin unvoted)
     - fails (campaign)
   * - echo_check.sv
     - ``assign switch_mismatch = sw_a_compared != sw_b_compared;``
     - ``assign switch_mismatch = 1'b0;`` (switch copies not compared)
     - 1995 of 2000 (99.75%), 5 misses listed: 2 in u_switch_a.status_q, 3 in u_switch_b.status_q; the line passes (99% or more)
     - u_switch_a.status_q 33 and u_switch_b.status_q 30 misses in 200 each
     - fails (focused run)
   * - echo_check.sv
     - ``assign bank_mismatch   = !recovery_load && (pipe_bank != shadow_bank);``
     - ``assign bank_mismatch   = 1'b0;`` (bank selects not compared)
     - 2000 of 2000 (100.00%), every class count equal to the product's
     - u_pipe.bank_q 4 and u_shadow.bank_q 2 misses in 200 each (the drain class under Misses)
     - fails (focused run)
   * - ec_shadow.sv
     - the zero-flag line below, and ``mismatch.pc_mismatch     = !load_i && ((pc_q != vpc_i) || (taken_q != br_taken_i));``
     - ``assign zero_differs = 1'b0;`` and ``mismatch.pc_mismatch     = !load_i && (pc_q != vpc_i);`` (neither the zero flag nor BR's taken flag compared)
     - 2000 of 2000 (100.00%), over 1,364 targets (``u_shadow.taken_q`` removed by synthesis)
     - stops before its first upset: synthesis removes the now unused ``u_shadow.taken_q``, which the run list names; with that variable left out (the focused line run by hand, not in the run list), u_pipe.br_taken_q has 3 misses in 200
     - fails (focused run)
   * - ec_shadow.sv
     - ``assign zero_differs = result_zero != retire_i.zero;``
     - ``assign zero_differs = 1'b0;`` (zero flag not compared)
     - 2000 of 2000 (100.00%), every class count equal to the product's
     - passes
     - passes: not caught
   * - echo_check.sv
     - ``assign cfg_ack_o = sw_a_ack && sw_b_ack;``
     - ``assign cfg_ack_o = sw_a_ack;`` (ack from one copy)
     - 2000 of 2000 (100.00%), every class count equal to the product's
     - passes
     - passes: not caught

Four of the six make the bench's run list, and so ``make test``, fail:
one through the campaign itself,
three only through the focused run, whose windows (a switch copy in the
load and ack cycles, a bank select in a drain, the branch flags) the
uniform draw reaches too rarely: with the switch copies not compared the
campaign line still passes at 99.75%, its five misses printed. Two are not
caught, for a reason in the design. With the zero-flag compare removed,
BR's taken-flag compare still flags every single zero-flag upset, one
cycle later: for single upsets the two compares overlap (a focused run of
800 upsets on ``u_pipe.rt_q``, on the RTL before the write register, also
gave counts equal to the product's).
With the ack taken from one copy, a difference between the switch copies
raises ``fault_o`` in the same cycle as the ack moves, so the ack is never
the first pin to differ.

Not covered
===========

* Upsets while a fault is latched, and so in a recovery load: the
  upset-free runs never fault, so the comparisons left out of a recovery
  load are not exercised here (a second upset during recovery from a
  first is outside the single-upset model).
* Upsets during reset and its release: cycles are drawn from the running
  part only. The reset synchronizer's chains are in the population and are
  upset while running; their release behaviour under an upset is the
  ec_rst_sync unit bench's.
* Resets in operation inside a window: the workloads have none (a replay
  would need the reset's timing within the cycle).
* Multi-bit upsets, upsets in combinational logic, clock or reset glitches.
* The program store arrays, the store's write register, the input sample
  and the in-operand fields (excluded above). The store's second check
  (the register's two bank bits compared at the write edge) is not
  exercised here: the register is never upset.
* Simulation is two-state with the RTL as written; the redundant flops are
  checked to survive synthesis by ``make elab``, not in a layout netlist.
