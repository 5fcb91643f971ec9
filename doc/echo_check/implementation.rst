==============
Implementation
==============

echo_check is taken through the stock OpenROAD flow on ASAP7 (RVT cells,
NLDM Liberty) at one clock of 400 MHz, timed at the slow (WC) and the fast
(BC) corner. The flow settings are in ``flow/echo_check/config.mk``, the
constraints in ``flow/echo_check/constraint.sdc``. Two make targets run it,
outside CI:

=========================== ===================================================
target                      what it does
=========================== ===================================================
``make timing-<block>``     for every block with ``flow/<block>/config.mk``:
                            the flow through floorplan in
                            ``$(BUILD)/flow/<block>``, then the ten worst setup
                            paths at WC (data pins; the reset tree is not
                            buffered before placement); fails on negative
                            slack or a missing report
``make pnr``                echo_check through detailed route and the flow's
                            final report (parasitics extracted from the
                            routed layout); prints cells, area, utilisation,
                            setup and hold WNS and TNS at WC and BC, routed
                            nets and the router's DRC count; then checks the
                            redundant flops in the flow's synthesized netlist
                            and runs the netlist tests. Fails on a missing
                            report or figure, negative slack, a DRC violation,
                            an unrouted net, a merged redundant flop or a
                            failing netlist test
=========================== ===================================================

Both read the flow's install folder from ``FLOW_HOME``. The report script
is ``flow/tools/flow_report.py``; it runs OpenSTA (inside ``openroad``) on
the flow's databases for the per-corner figures, since the flow's own
reports give only the worst corner.

Flow settings
=============

======================== =========================== ==========================================
setting                  value                       why
======================== =========================== ==========================================
SYNTH_HDL_FRONTEND       slang                       the flow reads the SystemVerilog as lint
                                                     and elab do
SYNTH_ARGS               -noabc                      keeps the flow's own adder and mux mapping
ADDER_MAP_FILE           empty                       no adder macro mapping
CORNER / CORNERS         WC / WC BC                  optimise at the slow corner, sign off at
                                                     both
WC_LIB_FILES, BC_LIB...  the platform's NLDM files   both corners' Liberty
CORE_UTILIZATION         45 %                        core sized for 45 % cell area, aspect 1
PLACE_DENSITY            0.60                        global placement target density
NUM_CORES                nproc                       all cores of the machine
======================== =========================== ==========================================

``SETUP_SLACK_MARGIN`` is 50 ps: the flow's setup repairs (at the
floorplan, after the clock tree and after global route) stop at 50 ps of
WC slack instead of 0, as headroom for the routed parasitics, which
global route only estimates. The clock and the constraints are unchanged.

No array needs a macro: the two program banks (2,048 bits each) and the
two register files (384 bits each) are flops behind ``ec_regarray``, under
the flow's 4,096-bit memory threshold.

Constraints
===========

One clock, ``clk_i``, 2,500 ps (400 MHz); ideal before clock-tree
synthesis, propagated after. Every port has a maximum and a minimum
delay except the reset, which has a reasoned exception.

I/O budget per port class
-------------------------

Every neighbour of echo_check is registered on the same clock. The
maximum delay (setup side) is what that neighbour leaves of the period:
40 % (1,000 ps) for its clock-to-output and the wiring on the way in, and
the same for its setup and the wiring on the way out. The minimum delay
(hold side) is 0 ps both ways: the neighbour's fastest clock-to-output
plus wiring on the way in, minus its hold time on the way out, each taken
as 0 ps.

================= =================================== ============ ====================================
port class        ports                               constraint   what is left inside echo_check
================= =================================== ============ ====================================
synchronous input ``prog_req_i``, ``cfg_req_i``,      input delay  setup: 1,500 ps; ``in_i`` ends at
                  ``in_i``                            max 1,000 ps the input sample flops;
                                                      min 0 ps     ``cfg_req_i`` at the two switch
                                                                   copies' capture; ``prog_req_i``,
                                                                   through the write guard, at the
                                                                   store's write register (valid,
                                                                   the bank bit twice, address and
                                                                   data; no reset) and the guard's
                                                                   error flop,
                                                                   42 flops, not at the 4,096
                                                                   program-bank flops. Hold: the path
                                                                   from the pin must outlast the
                                                                   capture flop's clock insertion
                                                                   delay plus its hold time
output            ``out_o``, ``fault_o``,             output delay setup: 1,500 ps from the clock;
                  ``fault_cause_o``, ``cfg_ack_o``,   max 1,000 ps ``out_o`` is a majority of three
                  ``prog_err_o``                      min 0 ps     flops, ``cfg_ack_o`` an AND of two
                                                                   decodes, ``fault_o`` an OR of two
                                                                   flops and the 14-bit compare of the
                                                                   switch copies, ``fault_cause_o``
                                                                   and ``prog_err_o`` flops. Hold: the
                                                                   pin may not change before the clock
                                                                   edge
reset             ``rst_ni``                          false path   see Exceptions
clock             ``clk_i``                           2,500 ps
================= =================================== ============ ====================================

``rst_ni`` carries the synchronous inputs' maximum and minimum delays as
well, so no port is left without them; the false path leaves no check
that reads them.

Hold is therefore checked at every port but the reset: an input may
change right at the clock edge, so the input paths alone must hold off
the block's own clock insertion delay, and the flow's hold repair sees
those paths. The store's write register keeps the ``prog_req_i`` paths
off the bank flops (Architecture, Program store); from it the bank write
is a path inside the block. Attempt 3 under Layout was laid out before
the register was added. The figures under Timing before the fix and
those of attempts 1 and 2 under Layout below were taken before the
minimums were set, when the one delay per port applied to hold as well
(every port hold check then started about 1,000 ps positive), so their
hold slacks come from paths inside the block, not from the ports.

No input reaches an output through logic. The outputs are synchronous
to ``clk_i``: ``cfg_ack_o`` and ``fault_o`` are decodes and a compare of
flops that step at the same edge and may glitch just after it, which the
output budget of a registered neighbour covers.

Exceptions
----------

There is one timing exception; there is no multicycle path and no
relaxed clock.

================================ ==========================================================
exception                        reason
================================ ==========================================================
``set_false_path -from rst_ni``  ``rst_ni`` reaches only the asynchronous clear pins of the
                                 three chains of the one reset synchronizer
                                 (``u_rst_sync``). Its assertion is asynchronous by design;
                                 its release is re-timed by the chains, whose two 2-of-3
                                 votes are timed as ordinary paths: the block reset by
                                 recovery and removal checks at every other flop, the ready
                                 flag (``ready_o``, the second vote) as data to the program
                                 store's write path. No path from the pin itself is a
                                 synchronous data path. The assertion reaches the load
                                 enable of the store's write register, which has no reset,
                                 through the chains' clear and the ready vote, so a write in
                                 the cycle reset falls may be taken in part and leave one
                                 word undefined (Interfaces, Reset).
================================ ==========================================================

Timing before the fix
=====================

A layout of the design before the RTL changes below (the same
``config.mk`` and SDC; the stock flow run directly) gave, at WC:

================================= ================ ==============================
stage                             worst setup      worst path
                                  slack
================================= ================ ==============================
synthesis                         29,515 cells
floorplan (data pins)             +676.8 ps        checker PC to output copies
global placement                  +83.6 ps         same
detailed placement                +64.5 ps         same
clock tree                        +38.7 ps         same
global route, after repair        +13.5 ps         same (451 endpoints failed
                                                   before the flow's repair)
detailed route                    not finished     stopped: the RTL had changed
================================= ================ ==============================

The ten worst setup paths at WC before placement all ran from the
checker's PC to the output-port copies (``u_out.copy_q``), +676.8 ps each
at the floorplan: the checker step, which reads port B of the store at
the checker's PC, reads its register file, runs its ALU, compares with the
retire slot and then fans the agree and mismatch signals out to the 384
copy flops (through the safe request), its 384 register-file flops and
its PC. After the clock tree the worst path of each group was: output
copies +38.7 ps, checker register file +73.6 ps, EX zero flag into P3
+178.2 ps, checker PC +199.5 ps, fault and cause flops +202.0 ps.

Fix in the RTL
==============

Two of the options weighed, each keeping the invariants (no unchecked
value reaches a pin; a mismatching retirement moves no pin except to
SAFE_OUT; ``fault_o`` rises no later than the first cycle a wrong value
could show; the retirement-cycle and ack targets unchanged):

* The checker's register-file write and PC step do not wait for the
  compare (``ec_shadow``): after any mismatch the block stays faulted
  until a clearing load or a reset, which reload both machines, so only
  the output-port write is gated by the compare.
* A commit stage in the output ports (``ec_out_ports``): the checked
  write and the safe request are registered into three commit registers,
  one per copy, so one upset in a commit register is still outvoted, and
  the pins move one cycle later (the Interfaces page's pin timing). The
  compare now ends at 63 commit flops and the fault flops instead of the
  384 copies.

The checker's next PC still uses its own zero flag: after the two changes
the PC is no longer on the worst path. With them, ``make timing-echo_check``
gave, before placement, at WC (data pins):

============================== ============ =========== =============== ==========================
RTL                            cells        area um2    worst slack     worst endpoint
============================== ============ =========== =============== ==========================
before the fix (layout above)  29,515       4,359.3     +676.8 ps       ``u_out.copy_q``
with the fix, as laid out      30,472       4,459.6     +845.8 ps       ``u_out.commit_q`` (safe)
below
as landed (recovery-load       30,753       4,482.9     +799.0 ps       ``u_fault.fault_cause_o``
compare added)
============================== ============ =========== =============== ==========================

The ten worst setup paths at WC before placement, on the RTL as landed:

========= ========== ==================================================== ==========================
slack ps  arrival ps startpoint                                           endpoint
========= ========== ==================================================== ==========================
799.0     1667.0     checker PC (``u_shadow.imem_addr_o[5]``)             ``u_fault.fault_cause_o[2]``
801.7     1664.0     checker PC                                           ``u_fault.fault_cause_o[1]``
801.7     1664.0     checker PC                                           ``u_fault.fault_cause_o[3]``
804.6     1661.0     checker PC                                           ``u_fault.fault_cause_o[0]``
810.3     1651.0     checker PC                                           ``u_out.commit_q[20]`` (safe)
810.3     1651.0     checker PC                                           ``u_out.commit_q[41]`` (safe)
810.3     1651.0     checker PC                                           ``u_out.commit_q[62]`` (safe)
810.7     1654.0     checker PC                                           ``u_out.commit_q[19]`` (we)
810.7     1654.0     checker PC                                           ``u_out.commit_q[40]`` (we)
810.7     1654.0     checker PC                                           ``u_out.commit_q[61]`` (we)
========= ========== ==================================================== ==========================

(The flow names a register that drives a port after the port: the PCs
appear as ``imem_addr_o``.) The compare now ends at the fault cause
register and the commit registers' safe and write bits; the EX path
(store read at pc, bypass, ALU, zero detect into P3) follows.

Layout (make pnr)
=================

``make pnr`` was run four times, each on a copy of the working tree
outside the repository; the first two:

============================ ===================================================
run                          outcome
============================ ===================================================
attempt 1: RTL with the fix  stopped during the first iteration of detailed
above, before the recovery-  route, to free memory for attempt 2 (two detailed
load compare                 routes do not fit the machine's memory)
attempt 2: RTL as landed     routed: every net routed, no router DRC
                             violation, no negative setup or hold slack at WC
                             and BC (``make pnr`` passed)
============================ ===================================================

Worst setup slack at WC from the flow's stage reports (all checks; the
reset tree is buffered from placement on):

================================= ============ ============ ===================================
stage                             attempt 1    attempt 2    worst path (attempt 2)
================================= ============ ============ ===================================
global placement                  +163.1 ps    +99.4 ps
detailed placement                +168.1 ps    +89.8 ps     checker PC to checker PC (next PC
                                                            from the checker's own zero flag)
clock tree                        +152.6 ps    +65.7 ps     checker PC to ``u_out.commit_q``
                                                            (safe)
global route, after repair        +78.5 ps     +42.4 ps     same
detailed route                    not reached  routed       router violations 19,729, 5,186,
                                                            4,854, 74 and 0 after its passes
================================= ============ ============ ===================================

The routed layout of the RTL as landed, from ``make pnr`` (OpenSTA on the
final database with extracted parasitics, per corner):

================================= ===========================================
figure                            value
================================= ===========================================
cells                             31,698
cell area                         4,640.2 um2
utilisation                       46.7 %
WC setup                          worst slack +43.3 ps, WNS 0, TNS 0
WC hold                           worst slack +63.0 ps, WNS 0, TNS 0
BC setup                          worst slack +1,104.6 ps, WNS 0, TNS 0
BC hold                           worst slack +26.6 ps, WNS 0, TNS 0
routed nets                       30,308, none unrouted
detailed router DRC violations    0
================================= ===========================================

The margin at WC is thin (43 ps of 2,500). Should a later change miss,
the next fix is the option not taken so far: the checker's next PC from
the retire slot's zero flag (equal to its own whenever they agree, and
compared anyway), which takes the ALU off the PC path.

With a minimum delay on every port (attempt 3)
----------------------------------------------

``make pnr`` on the RTL with one reset synchronizer and the SDC with a
minimum and a maximum delay on every port (but ``rst_ni``, which then had
none; its every path is false). With input minimums of 0 ps the flow's
hold repair after the clock tree found 4,221 endpoints short of hold,
most of them the 4,096 program-bank flops that ``prog_req_i`` reaches
through the write path, and inserted 3,047 hold buffers; the layout grew
by about 2,900 cells and the router needed twelve passes (21,608
violations after the first, 0 after the last). Worst setup slack at WC:
+128.5 ps after detailed placement, +100.2 ps after the clock tree,
+14.9 ps after global route and its repair.

================================= ===========================================
figure                            value
================================= ===========================================
cells                             34,625
cell area                         4,871.4 um2
utilisation                       49.5 %
WC setup                          worst slack -3.3 ps, TNS -9.5 ps: NOT MET
                                  (checker PC ``u_shadow.imem_addr_o`` through
                                  the store read and the checker's ALU to
                                  ``u_out.commit_q``)
WC hold                           worst slack +59.3 ps, WNS 0, TNS 0
BC setup                          worst slack +905.7 ps, WNS 0, TNS 0
BC hold                           worst slack +25.3 ps, WNS 0, TNS 0
input ports to flops, hold        +148.2 ps at WC, +38.6 ps at BC (4,251 flop
                                  pins)
flops to output ports, hold       +355.7 ps at WC, +195.5 ps at BC (135 of 135
                                  output ports)
routed nets                       33,260, none unrouted
detailed router DRC violations    0
================================= ===========================================

So ``make pnr`` fails on this layout, by 3.3 ps of setup at WC on the
path the margin above warned of; hold is met everywhere, the port paths
included. Of the two fixes it named, the checker's next PC from the
retire slot's zero flag, or a registered program-write input that keeps
the pins off the 4,096 bank flops, attempt 4 took the second.
The flow's netlist of this run keeps every redundant flop (below) and
passes the netlist tests (replay: 100,195 pin compares, 0 differences;
from unknown values every output known) (``make netlist-echo_check`` on that netlist,
run on its own because the flow report's verdict stops ``make pnr``
before them).

With the store's write register (attempt 4)
-------------------------------------------

``make pnr`` on the RTL with the program store's write register
(Architecture, Program store) and the SDC with a minimum and a maximum
delay on every port, ``rst_ni`` included, with ``SETUP_SLACK_MARGIN`` at
50 ps (Flow settings). The pins now end at 196 flop pins (the input
sample, the switch copies' capture, the write register and the guard's
error flop) instead of 4,221; the hold repair after the clock tree still
inserted 2,970 hold buffers, because each of those input paths must
outlast the clock tree's insertion delay (about 200 ps to a leaf at BC)
from a pin that may change at the edge, so the buffering is per pin and
the register saves little of it. The router needed seven passes (21,537
violations after the first, 0 after the last; 1 h 52 min here, with
other jobs on the machine, and 15.5 GB at its peak). Worst setup slack
at WC: +135.5 ps after detailed placement, +127.1 ps after the clock
tree, +58.8 ps after global route and its repair (+37.6 ps before it).

================================= ===========================================
figure                            value
================================= ===========================================
cells                             34,738
cell area                         4,855.5 um2
utilisation                       48.6 %
WC setup                          worst slack +87.4 ps, WNS 0, TNS 0
                                  (checker PC to checker PC: the next PC from
                                  the checker's own zero flag)
WC hold                           worst slack +56.6 ps, WNS 0, TNS 0
BC setup                          worst slack +1,080.0 ps, WNS 0, TNS 0
BC hold                           worst slack +21.4 ps, WNS 0, TNS 0
input ports to flops, hold        +138.3 ps at WC, +42.1 ps at BC (196 flop
                                  pins; worst ``prog_req_i`` into the write
                                  register)
flops to output ports, hold       +340.8 ps at WC, +185.2 ps at BC (135 of 135
                                  output ports)
routed nets                       33,163, none unrouted
detailed router DRC violations    0
max slew, capacitance, fanout     no violation
================================= ===========================================

So ``make pnr`` passes on this layout: routed, no router DRC violation,
no negative setup or hold slack at WC and BC, port paths included. Two
things changed against attempt 3, and the figures do not separate them:
the write register, and the 50 ps setup margin of the flow's repairs.
The stage figures point at the layout rather than the margin: the
margin moved global route's repair from +37.6 to +58.8 ps, while every
stage before it, which the margin did not touch (their slack was above
50 ps), is 7 to 27 ps better than in attempt 3. The flow's netlist keeps
every redundant flop, both bank bits of the write register included
(below), and passes the netlist tests (Netlist tests).

Redundancy in the flow's netlist
================================

``make pnr`` counts, in the flow's synthesized netlist, the flops of every
redundant register, with the counts ``make elab`` checks in a generic
synthesis. On the synthesized netlist of attempt 4 (5,678 flops, the RTL
as landed) all survive:

=========================== ========= ===================================
register                    flops     flow instance names
=========================== ========= ===================================
output port copies          384       ``u_out.copy_q``
output commit registers     63        ``u_out.commit_q``
reset synchronizer chains   6         ``u_rst_sync.*``
fault flops A and B         1 + 1     ``u_fault.fault_a_q``, ``fault_b_q``
switch copies A and B       14 + 14   ``u_switch_a.*``, ``u_switch_b.*``
pipeline pc, checker PC     6 + 6     ``u_pipe``/``u_shadow.imem_addr_o``
pipeline and checker bank   1 + 1     ``u_pipe``/``u_shadow.imem_bank_o``
pipeline, checker files     384 + 384 ``u_pipe``/``u_shadow.u_rf.mem_q``
store write bank bits       1 + 1     ``u_store.write_bank_q``, ``write_bank_copy_q``
=========================== ========= ===================================

Netlist tests
=============

Both run on the flow's synthesized netlist (``1_2_yosys.v``) under
``make pnr`` (target ``netlist-echo_check``, files in
``tests/echo_check/netlist/``):

* Replay. The top bench's random run on seed 3 (20,000 cycles with resets
  in operation, switches timed to branches, reloads of the inactive
  bank) is run with a pin recorder bound into the bench; the run must
  print ``TEST PASSED`` (its scoreboard checks its device against the
  bench's reference model). The bench's device has the bench's own
  SAFE_OUT, while the flow synthesizes the default configuration, so the
  recorder runs a second RTL instance with the default configuration on
  the same input pins and writes its outputs. The netlist, flattened by
  Yosys with the cell functions of the Liberty files, is driven with the
  same inputs in Verilator and every output is compared with that
  instance in every cycle after the first edge in reset. The expected
  values are therefore the RTL's on the bench's stimulus, not the
  model's own predictions: the test shows the netlist equal to the RTL
  on that stimulus.
* From unknown values. Icarus with the platform's cell models: every
  input and flop starts unknown; reset is asserted between edges; in
  every cycle from then on ``out_o``, ``fault_o``, ``fault_cause_o``,
  ``cfg_ack_o`` and ``prog_err_o`` must be known, through the release, a
  load of bank 0, a switch and a loop whose OUT0 values (6, 7, 8, ...)
  are worked out by hand from the program.

On the netlist of ``make timing-echo_check`` for the RTL as landed
(``make netlist-echo_check``, the same steps ``make pnr`` runs): the
recorded run passed its 173,355 checks; the replay compared 100,195 pin
values over 20,040 cycles (11 in reset) with no difference; from unknown
values, 196 cycles were checked with no unknown output and OUT0 took the
17 values 6 to 22. Both tests fail when they should: a replay against a
record with one flipped ``out_o`` bit reports that cycle, and the run from
unknown values with the reset never asserted reports unknown outputs.
The same figures came from the synthesized netlist of attempt 2
(``netlist-echo_check`` run in its folder ahead of the router). On the
synthesized netlist of attempt 4 (the RTL as landed, under ``make pnr``)
the figures are the same: 173,355 checks
passed in the recorded run, 100,195 pin values compared over 20,040
cycles (11 in reset) with no difference, and 196 cycles from unknown
values with no unknown output and OUT0 taking the 17 values 6 to 22.
