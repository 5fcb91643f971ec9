============
Architecture
============

Block diagram
=============

One clock domain. Active-low asynchronous reset, asserted asynchronously
and released through a two-flop synchronizer, built as three chains and
a 2-of-3 vote so that one upset in it neither resets the block nor holds
it in reset. Two machines share one
program store and one input sample::

                      +-----------------------------+
   prog_req_i ------->| ec_prog_store               |---> prog_err_o
                      | 2 banks x 64 x 32, guard    |
                      +--port A--------------port B-+
                           |                  |
   in_i --> input  ------> v                  v
            sample   +-----------+  retire +-----------+
                     | ec_pipe   |-------->| ec_shadow |---> mismatch
                     | (sy-I)    |  slot,  | (sy-S)    |---> checked write
                     | ec_vpc    |  vpc    |           |        |
                     +-----------+         +-----------+        v
                        ^    ^                   ^       +--------------+
   cfg_req_i --+--> ec_switch_ctrl A ------------+       | ec_out_ports |
               |        (pipeline)               |       | 3 copies,    |--> out_o
               +--> ec_switch_ctrl B ------------+       | voted        |
                        (checker, guard)                 +--------------+
                  A == B compared every cycle                   ^
                  cfg_ack_o = ack A and ack B                   |
                                                 +---------------+
                     mismatch causes ----------->| ec_fault_ctrl |--> fault_o
                                                 | two flops, OR |--> fault_cause_o
                                                 +---------------+
                                                   stops fetch, forces SAFE_OUT

Units, one module a file:

============== ===============================================================
unit           role
============== ===============================================================
ec_pkg         widths, address map, instruction fields, ALU codes, structs
ec_alu         the sixteen ALU functions; combinational; one per machine
ec_regarray    flop array wrapper: program banks and both register files
ec_prog_store  two program banks, read ports A and B, write guard
ec_vpc         the restated virtual PC; combinational
ec_pipe        the pipelined engine (sy-I)
ec_shadow      the checker, the unpipelined specification machine (sy-S)
ec_switch_ctrl run-time bank switch sequencer; two copies
ec_fault_ctrl  fault latch, cause record
ec_out_ports   eight output registers, three copies, bitwise vote
ec_rst_sync    reset synchronizer
echo_check     top level
============== ===============================================================

Instruction set
===============

Every instruction reads one register, applies an ALU function with an
immediate, writes one register, and branches to its target when the
result is zero. There is no separate branch instruction: a zero result
always branches, even to pc + 1.

Instruction word (32 bits):

====== ====== =============================================
bits   field  meaning
====== ====== =============================================
31:26  target branch target PC
25:22  func   ALU function
21:17  wa     write address
16:12  ra     read address
11:0   imm    immediate; simm is imm sign-extended to 16 bits
====== ====== =============================================

Semantics (sy-S), all arithmetic modulo the width::

   operand = read(ra)
   result  = alu(func, operand, imm)
   write(wa, result)
   pc      = (result == 0) ? target : pc + 1      (modulo 64)

Address map of ``ra`` and ``wa``:

======= ========= ========================================= ==================================
address name      read                                      write
======= ========= ========================================= ==================================
0-15    R0-R15    general register                          general register
16-23   IN0-IN7   the input sample this instruction saw     discarded; the instruction still
                                                            retires, is checked and may branch
24-31   OUT0-OUT7 architectural value (last retired write,  reaches out_o[k] only on a checked
                  bypassed like a register)                 retirement
======= ========= ========================================= ==================================

General registers reset and clear to 0. OUT registers, in both machines'
register files and at the pins, reset and clear to ``SAFE_OUT[k]``. Each
machine's register file holds 24 entries: R0-R15 at index 0-15 and
OUT0-OUT7 at index 16-23.

ALU functions (``operand`` and ``simm`` are 16 bits, ``sh`` is imm[3:0]):

==== ==== ==============================================
func name result
==== ==== ==============================================
0    ADD  operand + simm
1    SUB  operand - simm
2    RSUB simm - operand
3    AND  operand & simm
4    OR   operand | simm
5    XOR  operand ^ simm
6    SHL  operand << sh
7    SHR  operand >> sh, logical
8    SRA  operand >>> sh, arithmetic
9    LDI  simm (operand unused)
10   LUI  {imm[11:0], operand[3:0]}
11   SLT  signed operand < signed simm ? 1 : 0
12   SLTU unsigned operand < unsigned simm ? 1 : 0
13   MIN  signed minimum of operand and simm
14   MAX  signed maximum of operand and simm
15   BTST operand[sh] (0 or 1)
==== ==== ==============================================

LDI then LUI builds any 16-bit constant (LDI loads the low four bits in
simm[3:0]; LUI shifts twelve more above them). There is no multiply: a
16 x 16 multiply alone takes about 1.5 ns at the slow corner, and the
fetch cycle already holds the store read, the operand select and the ALU.

Pipeline (ec_pipe, sy-I)
========================

========= ===== ================================ ==============================================
stage     level state                            work in the cycle
========= ===== ================================ ==============================================
EX        4     pc, bank                         read the store at (bank, pc); operand = newest
                                                 matching writer of P3, P2, RT, else the
                                                 register file, or the input sample for an IN
                                                 address; ALU; zero flag; target
P3        3     valid, wa, wd, zero, target,     carry
                in-operand
P2        2     same                             carry
RT        1     same                             retire: write the register file (R and OUT
                                                 addresses) at the end of the cycle; the
                                                 checker steps and compares in this cycle
BR        0     taken, target                    if taken: pc <- target; the slots now in EX,
                                                 P3, P2 and RT are squashed
========= ===== ================================ ==============================================

The levels are the reference's: sy-I's ``ywd4``/``ywa4``/``ybc4``/``ybt4``
are the EX results, its ``wa3``, ``wa2``, ``wa1`` the P3, P2 and RT slots,
and ``bc0``/``bt0`` the BR stage. The reference encodes an empty slot by
the write address "no-address"; this design keeps a valid bit per slot
instead, and valid = 0 is its no-address.

Bypass
------

The operand of the instruction in EX is chosen, newest first:

1. IN address: the input sample ``in_sample[ra - 16]`` (no writer ever
   matches an IN address).
2. P3 is a writer of ``ra``;
3. else P2 is a writer of ``ra``;
4. else RT is a writer of ``ra``;
5. else the register file at ``ra``.

A slot is a writer only when it is valid and its ``wa`` is an R or OUT
address: a discarded write to an IN address never forwards. The three
muxes are the reference's ``yrd3``, ``yrd2`` and ``yrd1``. The register
file is written at the end of RT, so a read of the register that RT is
writing in the same cycle takes the RT bypass, never the stale file
value.

Squash and the taken branch
---------------------------

In a cycle where BR holds a taken branch (its slot retired with a zero
result), the four younger slots lose their valid bit on entry to the next
stage, and the RT slot neither writes nor retires in that cycle. This is
the reference's ``k(bc0, ·)``. Those four slots are the stutters: a taken
branch costs exactly four cycles.

Taken branch of I1 (pc p, result zero, target t); ``x`` marks a slot
squashed in that cycle, ``-`` a squashed or empty slot::

   cycle      c    c+1  c+2  c+3  c+4  c+5  c+6  c+7  c+8
   EX  (pc)   I1   I2   I3   I4   I5x  T1   T2   T3   T4
   P3         .    I1   I2   I3   I4x  -    T1   T2   T3
   P2         .    .    I1   I2   I3x  -    -    T1   T2
   RT         .    .    .    I1   I2x  -    -    -    T1
   BR         .    .    .    .    I1*  -    -    -    -
   retires              ...  I1   .    .    .    .    T1
   vpc                       p    t    t    t    t    t

I1 retires in c+3 and writes its result. In c+4 BR holds it as taken
(``*``): pc takes t at the end of c+4 and the four younger slots (I2 in
RT, I3 in P2, I4 in P3, I5 in EX) are squashed. T1 is fetched in c+5 and
retires in c+8: four cycles (c+4 to c+7) retire nothing.

Control fields (valid, wa, zero, target) of a squashed or bubble slot are
forced to zero on entry to the next stage; data fields (wd, in-operand)
are don't-care in such a slot and are never used.

Fetch stop and drain bubbles
----------------------------

When the engine is halted (before the first switch), draining for a
switch, or faulted, fetch is stopped: pc holds and the EX slot enters P3
with valid = 0, a drain bubble. Nothing read from the program store
reaches a control flop of a bubble, so an unloaded store cannot put
unknown values into control state. A taken branch in BR still redirects
pc while fetch is stopped.

``pc`` priority, highest first: load; BR taken (pc <- target); fetch
running (pc <- pc + 1); else hold. pc therefore advances only when a
valid slot leaves EX.

Input operand
-------------

``in_i`` is registered every cycle (the input sample). An instruction in
EX in cycle c that reads IN k uses the value ``in_i[k]`` had in cycle
c - 1. The slot carries that value (its in-operand) to RT, so the checker
uses the same operand. The input sample and the in-operand are shared by
both machines and are outside the upset coverage.

Cycle count
-----------

With fetch starting in cycle s, the n-th instruction (n = 1, 2, ...)
retires in cycle::

   s + (n - 1) + FILL_LATENCY + BRANCH_PENALTY * B

where FILL_LATENCY = 3 (EX to RT), BRANCH_PENALTY = 4 and B is the
number of taken branches among the first n - 1 retirements. An OUT write
reaches ``out_o`` one cycle after its RT cycle. After a switch, fetch
starts in cycle 6 of the switch (see below), so the first instruction of
the new program retires in cycle 9.

Virtual PC (ec_vpc)
===================

The checker compares its PC with the pipeline's virtual PC: the PC of the
next instruction that will retire.

The reference's ivpc::

   ivpc = bc0                 ? bt0
        : wa3 is no-address   ? pc
        : wa2 is no-address   ? pc - 1
        : wa1 is no-address   ? pc - 2
        :                       pc - 3

It assumes that a no-address slot only ever follows a taken branch. A
redirect empties every level and new valid slots enter above the empty
ones, so an empty level has only empty levels below it, and the first
empty level from P3 down tells how many valid slots are in flight. Drain
bubbles break that assumption: a stopped fetch puts an empty slot above
valid ones. With a bubble in P3 and a valid slot in P2, ivpc gives pc
where the next instruction to retire is at pc - 1 (pc - 2 when RT is
valid as well).

The trace below is the counterexample that ``make formal`` finds for
``ivpc_reference_xfail`` (bounded check, depth 14): the reference's ivpc
differs from the checker's PC at step 8. Step 0 is in reset; 1 marks a
valid slot; "true vpc" is the restated function below, which
``ec_vpc_slots`` proves is the PC of the next instruction to retire.

==== ===== ======== == == == == ======== ===== ======== =========
step fetch load     pc P3 P2 RT BR taken ivpc  true vpc shadow PC
==== ===== ======== == == == == ======== ===== ======== =========
0    stop           0  0  0  0  0        0     0        0
1    stop           0  0  0  0  0        0     0        0
2    stop           0  0  0  0  0        0     0        0
3    stop           0  0  0  0  0        0     0        0
4    stop           0  0  0  0  0        0     0        0
5    stop  entry 63 0  0  0  0  0        0     0        0
6    run            63 0  0  0  0        63    63       63
7    stop           0  1  0  0  0        63    63       63
8    stop           0  0  1  0  0        **0** 63       63
==== ===== ======== == == == == ======== ===== ======== =========

Steps 1 to 5 are the halt and drain that a load needs. In step 6 the
engine fetches the word at 63 and pc wraps to 0. In step 7 fetch stops:
that slot moves to P3 and EX becomes a bubble. In step 8 the bubble is in
P3 above the valid slot in P2; ivpc reads the empty P3 as "nothing in
flight" and gives pc = 0, while the slot at 63 has yet to retire. The
proof ``ivpc_no_bubble`` shows that the bubble is the cause: with fetch
never stopped after the start, ivpc equals the checker's PC in every
cycle.

The restated function::

   vpc = BR taken ? BR target
                  : pc - (valid_P3 + valid_P2 + valid_RT)     (modulo 64)

It holds because pc advances only when a valid slot leaves EX, and a
redirect squashes every younger slot, so the valid slots in flight sit at
consecutive PCs ending at pc - 1 whatever the bubbles between them. The
proof obligations are: a valid slot's PC equals pc minus the number of
valid slots from P3 down to and including it; and the checker's PC equals
vpc in every cycle.

Checker (ec_shadow, sy-S)
=========================

The checker is the unpipelined specification machine: its own PC, bank
select and register file (16 R + 8 OUT), its own ALU, and read port B of
the store at (its bank, its PC).

In every cycle in which the pipeline retires (RT valid and not squashed)
it executes one instruction: operand from its own register file, or the
retire slot's in-operand for an IN address; result; write address; next
PC. It compares its write address and data with the retire slot's, and
its own zero flag with the one the slot carried: the flag decides the
branch, and an upset in it alone, on a slot whose target is pc + 1, would
change only the cycles in which later results appear. In every cycle,
retiring or not, it compares its PC with vpc, and its own branch flag
with BR's taken flag, except in a load cycle, where both PCs are
overwritten (see Fault handling). The checker's flag is set at the edge
closing a cycle in which it agreed on a zero result, just as BR takes
the branch RT resolved; a difference counts as a PC mismatch. Without it
a spurious taken flag in BR, redirecting to the PC the checker already
holds, would replay a stretch of program unflagged.

When all three agree it writes its own result into its own file, steps
its PC, and, for an OUT address, raises the checked-write strobe that
loads the output port. On any mismatch it neither writes nor steps, and
the mismatch causes go to the fault controller. It takes nothing from the
pipeline except the retire slot's valid bit, write address, data and
zero flag, vpc and BR's taken flag (to compare), and the in-operand (to
execute). It loads PC
and bank, and clears its register file, in the same cycle as the
pipeline.

An OUT write reaches ``out_o`` at the end of its RT cycle when the checker
agrees, and so appears on the pin in the cycle after RT. A mismatch in
that cycle drops the write, sends the outputs to SAFE_OUT and latches the
fault.

Program store (ec_prog_store)
=============================

Two banks of 64 x 32 bits (4,096 bits in all) in flops behind the
ec_regarray wrapper: each array is under the layout flow's 4,096-bit
macro threshold, and a macro's registered read would break the fetch
cycle. The arrays have no reset.

Two combinational read ports: A for the pipeline at (its bank, its pc), B
for the checker at (its bank, its PC). Each machine holds its own bank
select, so an upset in one is a mismatch.

One write port, ``prog_req_i`` (valid, bank, address, data), written at
the end of the cycle in which valid is high.

Write guard
-----------

A write is dropped, and ``prog_err_o`` is high for exactly one cycle (the
cycle after the write was presented), when its bank is:

* the bank of the pipeline, once the engine has started; or
* the bank of the checker, once the engine has started; or
* the bank a pending switch will activate (drain and load cycles 1 to 5).

After reset, before the first switch, the engine is halted and both banks
are writable. A write in cycle 0 of a switch (the request is not yet
captured) to the bank being switched to is accepted.

Run-time switch (ec_switch_ctrl, two copies)
============================================

``cfg_req_i`` carries valid, bank, entry PC and clear; ``cfg_ack_o`` is a
level. Four-phase handshake. Cycle 0 is the cycle whose closing edge first
samples valid high:

====== ================= ================================================
cycle  state             action
====== ================= ================================================
0      IDLE              fields captured at the closing edge
1-4    DRAIN             fetch stopped; in-flight slots retire and resolve
5      LOAD              fetch stopped; both machines take PC and bank;
                         with clear, both register files and the output
                         ports are cleared and the fault is cleared
6      ACK               cfg_ack_o high; fetch restarts at the entry PC
                         unless a fault is latched
====== ================= ================================================

::

   cycle       0    1    2    3    4    5    6    7
   valid      _/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾\___
   state      IDLE DRN  DRN  DRN  DRN  LOAD ACK  ACK  IDLE
   fetch      run  stop stop stop stop stop run  run
   cfg_ack_o  ____________________________/‾‾‾‾‾‾‾‾‾\__

Ack stays high until valid is sampled low; a new request needs valid low
first. Fields that change after capture are ignored. If valid falls before
ack, the switch still completes and ack is high for exactly one cycle,
even if valid has risen again by then (that is a new request, captured
after the ack; the controller records the release in a ``released``
flag, part of the compared state). The
latency is fixed at six, whatever the pipe holds. A branch resolving in
cycles 0 to 4 is overridden by the load. The first request after reset
starts the engine.

Copy A drives the pipeline (fetch stop, load); copy B drives the checker
(load) and the store's guard. Their whole state (switch_status_t) is
compared every cycle; a difference is a switch mismatch. cfg_ack_o is the
AND of both copies' ack, so one upset can only withhold ack, and it is
flagged.

Fault handling (ec_fault_ctrl)
==============================

Any mismatch (write address, write data, PC, or the two switch copies)
latches the fault at the end of the mismatching cycle. ``fault_o`` is the
OR of two fault flops; ``fault_cause_o`` holds the cause bits of the first
mismatching cycle. While the fault is latched fetch is stopped (in-flight
slots drain and are still compared) and the output ports hold SAFE_OUT;
in the mismatching cycle itself the checked write is dropped and the
output ports already load SAFE_OUT, so the pins are safe from the next
cycle on.

Only reset, or a switch with clear set (at its load cycle), clears the
fault; fault flop A is cleared by copy A's clearing load, flop B by copy
B's. A mismatch in the same cycle as the clearing load wins, and the
cause record keeps the first cause. The PC compare is not counted in a
load cycle (both PCs are overwritten at that edge with the pipe empty),
so a checker whose PC was left behind by the fault it reported does not
block the clearing switch. A switch without clear completes and
acknowledges but leaves the fault and the fetch stop in place. Reset drives ``out_o`` to SAFE_OUT asynchronously
through the output flops' asynchronous reset.

Output ports (ec_out_ports)
===========================

Eight 16-bit registers in three copies. A bitwise majority vote drives
``out_o`` with no other logic after it, and every copy reloads the voted
value each cycle, so a single upset is masked and repaired the next cycle.
Priority: safe (fault, mismatch or clearing load) over a checked write,
over hold.

Upset policy
============

The population is every flop that synthesis finds, except the program
store arrays, the input sample and the in-operand fields of the pipeline
slots. Every other bit is covered:

* state that decides what both machines do is held once per machine and
  compared: pc and PC, bank selects, the register files, the switch
  controller (two copies compared as a whole);
* the pipeline's zero flags and BR's taken flag, which decide branches
  and so which instruction runs next, are compared with the checker's
  own (with the write data, and with the PC);
* state that drives a pin is voted (output ports) or combined so that one
  upset can only move the pin to its safe side (``fault_o`` is an OR,
  ``cfg_ack_o`` an AND);
* the reset synchronizer is three chains and a vote: an upset in one
  chain is outvoted and the chain refills within two edges.

The counted pins are ``out_o``, ``fault_o`` and ``cfg_ack_o``;
``prog_err_o`` and ``fault_cause_o`` are diagnostic. The program store
and the forwarded input operands are shared by both machines and are not
covered: an upset there is executed identically by both.

Each upset is classed against an upset-free run of the same seed: masked
(pins equal to the end, no fault), flagged (``fault_o`` rose no later
than the first cycle a counted pin differed), missed (a counted pin
differed first, or differed with no fault) and latent (no pin difference
and no fault, but architectural state differs at the end; counted with
masked and reported on its own line). A pin that differs only by being
on its safe side (``cfg_ack_o`` low, ``out_o`` at SAFE_OUT) in the cycle
before ``fault_o`` rises counts as flagged: a switch copy's state upset
in ACK drops ``cfg_ack_o`` at once, while the fault flop, registered,
rises one cycle later, and no wrong value has reached a pin.

Targets
=======

=============================== ===================================================
target                          figure
=============================== ===================================================
cycles to the n-th retirement   exactly n + fill latency + 4 per taken branch
cfg_ack_o after cfg_req_i       within 6 cycles (this design: exactly 6)
single-bit upsets               at least 99% of 2,000 masked or flagged, misses
                                printed
clock                           400 MHz on ASAP7, slow and fast corners, routed, no
                                DRC, no negative setup or hold slack
=============================== ===================================================

Timing: the two long paths are single-cycle by structure: EX (store read,
128-to-1 word select, operand select, ALU, zero detect) and the checker
step (store read, register read, ALU, compare, fault and output enables).
A miss is fixed in the RTL, never by a multicycle path or a slower clock.
