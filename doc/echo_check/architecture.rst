============
Architecture
============

Block diagram
=============

One clock domain. Active-low asynchronous reset, asserted asynchronously
and released through a two-flop synchronizer, built as three chains and
a 2-of-3 vote so that one upset in it neither resets the block nor holds
it in reset. A second 2-of-3 vote over the same three chains gives the
ready flag that keeps the program store's write path (which has no
reset) shut while the block is in reset.

There is one synchronizer of ``rst_ni``, not one for the block and one
for the write path: two independent synchronizers of one asynchronous
input each release cleanly, but may release an edge apart (a first stage
that resolves late, or skew of ``rst_ni`` across their clear pins), so
the first allowed write could be lost, or a write could land while the
block is still in reset. The ready flag is a vote of the block reset's
own chain flops, so the write path and the block leave reset at the same
edge in every case. The flag is data: it masks the request's valid and
clears no flop, and in the RTL it reads the chain flops through its own
vote, never the reset net. A generic Yosys synthesis merges the two equal
votes into one gate, so in that netlist the write path's AND reads the
reset net as data; that moves no edge.

Two machines share one program store and one input sample::

   rst_ni --> ec_rst_sync: three chains, two votes: the block reset,
              and the ready flag that masks prog_req_i.valid while the
              block is in reset

                      +-----------------------------+
   prog_req_i ------->| ec_prog_store               |---> prog_err_o
    (masked by ready) | guard, write register,      |
                      | 2 banks x 64 x 32           |
                      +--port A--------------port B-+
                           |                  |
   in_i --> input  ------> v                  v
            sample   +-----------+  retire +-----------+
                     | ec_pipe   |-------->| ec_shadow |---> mismatch
                     | (sy-I)    |  slot,  | (sy-S)    |---> checked write
                     | ec_vpc    |  vpc    |           |        |
                     +-----------+         +-----------+        v
                        ^    ^                   ^       +----------------+
   cfg_req_i --+--> ec_switch_ctrl A ------------+       | ec_out_ports   |
               |        (loads the pipeline)     |       | commit, 3      |--> out_o
               +--> ec_switch_ctrl B ------------+       | copies, voted  |
                        (loads the checker)              +----------------+
                  both: stop fetch, store guard                 ^
                  A == B compared every cycle                   |
                  cfg_ack_o = ack A and ack B                   |
                                                 +---------------+
        mismatch causes, bank compare ---------->| ec_fault_ctrl |------> fault_cause_o
                                                 | two flops, OR |--OR--> fault_o
                                                 +---------------+   ^
                                                   stops fetch,      A != B (switch
                                                   forces SAFE_OUT   copies, live)

Units, one module a file:

============== ===============================================================
unit           role
============== ===============================================================
ec_pkg         widths, address map, instruction fields, ALU codes, structs
ec_alu         the sixteen ALU functions; combinational; one per machine
ec_regarray    flop array wrapper: program banks and both register files
ec_prog_store  two program banks, read ports A and B, write guard and register
ec_vpc         the restated virtual PC; combinational
ec_pipe        the pipelined engine (sy-I)
ec_shadow      the checker, the unpipelined specification machine (sy-S)
ec_switch_ctrl run-time bank switch sequencer; two copies
ec_fault_ctrl  fault latch, cause record
ec_out_ports   eight output registers, three copies with a commit register
               each, bitwise vote
ec_rst_sync    reset synchronizer: three chains, the block reset's vote and
               the ready flag's vote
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
reaches ``out_o`` two cycles after its RT cycle (the output ports' commit
stage, then the copies). After a switch, fetch starts in cycle 6 of the
switch (see below), so the first instruction of the new program retires
in cycle 9.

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
closing a retirement with its own zero result, just as BR takes the
branch RT resolved; a difference counts as a PC mismatch. Without it a
spurious taken flag in BR, redirecting to the PC the checker already
holds, would replay a stretch of program unflagged. The taken-flag
compare also sees a zero-flag upset, one cycle later in BR; the zero
compare flags it in the RT cycle, before the redirect. For single upsets
the two overlap: the upset campaign's deliberate test bug that removes
the zero compare gives the same figure.

On every retirement it writes its own result into its own file and
steps its PC from its own zero flag; when all compares agree it also
raises, for an OUT address, the checked-write strobe that loads the
output port. The write and the step do not wait for the compare: after
any mismatch the block stays faulted until a clearing load or a reset,
which reload both machines, so only the output-port write is gated by
it, and the compare feeds only the fault flops and the output ports'
commit registers (see Timing). The mismatch causes go to the fault
controller. The checker takes nothing from the pipeline except the retire
slot's valid bit, write address, data and zero flag, vpc and BR's taken
flag (to compare), and the in-operand (to execute). It loads PC and bank,
and clears its register file, in the same cycle as the pipeline.

An OUT write that the checker agrees on is committed at the end of its RT
cycle and shows on the pin two cycles after RT. A mismatch in that cycle
drops the write, commits SAFE_OUT and latches the fault: ``fault_o`` rises
in the cycle after RT, the pins go to SAFE_OUT one cycle later, and no
unchecked value ever reaches them.

Program store (ec_prog_store)
=============================

Two banks of 64 x 32 bits (4,096 bits in all) in flops behind the
ec_regarray wrapper: each array is under the layout flow's 4,096-bit
macro threshold, and a macro's registered read would break the fetch
cycle. The arrays have no reset.

Two combinational read ports: A for the pipeline at (its bank, its pc), B
for the checker at (its bank, its PC). Each machine holds its own bank
select, so an upset in one is a mismatch.

One write port, ``prog_req_i`` (valid, bank, address, data). The guard
below judges the request in the cycle it is presented; an accepted write
is taken into a write register at the end of that cycle and lands in its
bank at the end of the next::

   cycle c:     prog_req_i valid --> guard --> accepted: write register
                                          \--> dropped:  prog_err_o in c + 1
   cycle c + 1: write register --> second check --> bank word, end of c + 1

The write register keeps the pins off the 4,096 bank flops: with a pin
wired to every bank flop through the write decode, a pin that may change
right at the clock edge (an input minimum delay of 0 ps) is a hold check
at each bank flop against the clock tree's insertion delay, and the
layout's hold repair then worked on the bank flops' inputs in the middle
of the store. From the register, the write path is an internal
flop-to-flop path, and the pins' hold checks end at 41 register flops
(Implementation, Layout).

The write register has no reset, like the arrays it feeds. A write
accepted in the cycle before a reset asserts therefore still lands, at
the first edge in reset; with a reset on the register it would be lost
without ``prog_err_o``. In reset the top level masks every request, so
from the first edge in reset on the register is empty, and every release
finds it empty whatever its value at power-up. Its valid bit and its two
bank bits are the only control flops of the block without a reset, for
that reason: valid is cleared at the first edge in reset by the masked
request, and the bank bits are read only with it.

The extra edge is invisible at the pins: the bank an accepted write goes
to is neither run by a machine nor pending, and a bank becomes active
only through the load of a switch that has been pending for five cycles,
so no machine reads the word in the cycle it waits in the register. A
write judged in cycle 0 of a switch to the bank being switched to was
accepted with no switch pending, and lands in cycle 1, while the switch
pends, long before the load.

Second check. The register holds its bank bit twice. At the write edge
the registered write is dropped, and ``prog_err_o`` pulses in the next
cycle, when the two bank bits differ, or when its bank is the bank of
either machine once started. Without an upset neither happens: the bank
bits are loaded together, the machines' banks change only at a load, and
a write judged in the load cycle was accepted only for the bank not
being loaded. So the check changes nothing in operation; the guard proof
shows it never drops a write. It keeps one upset in the bank bit, the
one flop that decides which bank the word enters, from steering an
accepted word into a bank the guard protects (the bank a switch is about
to activate, too), and a spurious valid bit from writing a bank the
machines run.

Write guard
-----------

A write is dropped, and ``prog_err_o`` is high for exactly one cycle (the
cycle after the write was presented), when its bank is:

* the bank of the pipeline, once the engine has started; or
* the bank of the checker, once the engine has started; or
* the bank a pending switch will activate (drain and load cycles 1 to 5).

After reset, before the first switch, the engine is halted and both banks
are writable. The engine counts as started from cycle 6 of the first
switch; in its cycles 1 to 5 only the bank being switched to is guarded.
A write in cycle 0 of a switch (the request is not yet
captured) to the bank being switched to is accepted. A write presented
while the block is in reset (``rst_ni`` low, or the two release cycles) is
dropped without ``prog_err_o``: the top level masks the request's valid
bit with the ready flag, the reset synchronizer's second vote of its
three chain flops, cleared by the reset and set at the edge that releases
the block (the block reset's 2-of-3 function of the same flops).

The guard reads both switch copies: the engine counts as started, and a
switch as pending, when either copy says so, so an upset in either flag
cannot open the guard. The pending bank is one bank, copy B's while B is
pending, else copy A's: an upset in the captured bank of a pending copy
opens the guard for the real pending bank until the load: writes to it in
drain cycles 1 to 4 land without ``prog_err_o``, while ``fault_o`` is high
from the upset on (the live compare of the copies); a write in the load
cycle is dropped by the second check.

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
                         with clear, both register files and the fault
                         are cleared and the output ports commit SAFE_OUT
                         (on ``out_o`` from cycle 7)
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

Copy A loads the pipeline, copy B the checker. Both stop fetch (fetch
stop is the OR of the copies and the latched fault) and both feed the
store's guard (see Program store), each on its protective side. Their
whole state (switch_status_t) is compared every cycle; a difference is a
switch mismatch, and it raises ``fault_o`` in that same cycle. cfg_ack_o
is the AND of both copies' ack, so one upset can only withhold ack, and
``fault_o`` reports it in the cycle ack drops.

Fault handling (ec_fault_ctrl)
==============================

Any mismatch (write address, write data or zero flag, PC or branch flag,
the two machines' bank selects, or the two switch copies) latches the
fault at the end of the mismatching cycle. ``fault_o`` is the OR of two
fault flops and of the live compare of the two switch copies: a switch
copy upset can show on ``cfg_ack_o`` in its own cycle, so ``fault_o``
rises in that cycle too, and the latch holds it from the next.
``fault_cause_o`` holds the cause bits of the first mismatching cycle (a
bank difference counts as a PC mismatch: the bank is part of where each
machine fetches). While the fault is latched fetch is stopped (in-flight
slots drain and are still compared) and the output ports hold SAFE_OUT;
in the mismatching cycle itself the checked write is dropped and the
output ports commit SAFE_OUT, so ``fault_o`` is high from the next cycle
and the pins are at SAFE_OUT from the cycle after.

Only reset, or a switch with clear set (at its load cycle), clears the
fault; fault flop A is cleared by copy A's clearing load, flop B by copy
B's. A mismatch in the same cycle as the clearing load wins, and the
cause record keeps the first cause. The PC compare is not counted in a
load cycle (both PCs are overwritten at that edge with the pipe empty).
In a recovery load, a load cycle of both copies while the fault is
latched, neither are the bank compare and the copies' ``started`` flags
(both rewritten at that edge), so a machine or a copy left behind by the
upset it reported does not block the clearing switch. Without a latched
fault a bank or ``started`` difference in a load cycle is a new upset and
counts: in that cycle it still steers the store's guard. A switch without clear completes and acknowledges but leaves the
fault and the fetch stop in place. Reset drives ``out_o`` to SAFE_OUT
asynchronously through the output flops' asynchronous reset.

Output ports (ec_out_ports)
===========================

Eight 16-bit registers in three copies. A bitwise majority vote drives
``out_o`` with no other logic after it, and every copy reloads the voted
value each cycle, so a single upset is masked and repaired the next cycle.
Priority: safe (fault, mismatch or clearing load) over a checked write,
over hold.

Each copy loads from a commit register of its own: the checker's write
strobe, port index, value and the safe request are registered at the end
of the RT cycle into three commit registers, and the copies take them at
the next edge. The compare so ends at a few flops instead of 384 copy
flops (the timing fix of the Implementation page), and an upset in one
commit register reaches one copy only and is outvoted. The price is one
cycle of pin latency: a checked write shows two cycles after RT.

::

   RT cycle t           t+1                  t+2
   compare, agree  -->  commit_q[0..2]  -->  copy_q[0..2] --> vote --> out_o
   (mismatch: safe)     (one per copy)       (three copies)

Upset policy
============

The population is every flop that synthesis finds, except the program
store (its arrays and its write register), the input sample and the in-operand fields of the pipeline
slots. Every other bit is covered:

* state that decides what both machines do is held once per machine and
  compared: pc and PC, the bank selects (compared with each other in
  every cycle), the register files, the switch controller (two copies
  compared as a whole);
* the pipeline's zero flags and BR's taken flag, which decide branches
  and so which instruction runs next, are compared with the checker's
  own (with the write data, and with the PC);
* state that drives a pin is voted (output ports and their commit
  registers) or combined so that one upset can only move the pin to its
  safe side (``fault_o`` is an OR, ``cfg_ack_o`` an AND), and a switch
  copy difference raises ``fault_o`` in the cycle it can first show;
* state that opens a path (fetch, the store's write guard) reads both
  switch copies on the protective side;
* the reset synchronizer is three chains read by two votes (the block
  reset and the ready flag): an upset in one chain is outvoted in both
  and the chain refills within two edges.

The campaign that measures this (method, population per unit, window,
figures and deliberate test bugs) is on the Upset campaign page. The
counted pins are ``out_o``, ``fault_o`` and ``cfg_ack_o``;
``prog_err_o`` and ``fault_cause_o`` are diagnostic. The program store
and the forwarded input operands are shared by both machines and are not
covered: an upset there is executed identically by both. The store's
write register holds a word on its way into the store and is part of it:
an upset in its address or data bits, or in its valid bit before the
first write since power-up, changes a word of a bank no machine runs.
Its bank bit is held twice and a difference drops the write (Second
check), so one upset there cannot write a bank the guard protects.

Each upset is classed against an upset-free run of the same seed: masked
(pins equal to the end, no fault), flagged (``fault_o`` rose no later
than the first cycle a counted pin differed), missed (a counted pin
differed first, or differed with no fault) and latent (no pin difference
and no fault, but architectural state differs at the end; counted with
masked and reported on its own line). No exception is made for a pin on
its safe side: the cases below show ``fault_o`` rising no later than any
counted pin.

Cases reasoned through
----------------------

Reasoned from the RTL before the campaign's first run (not simulated
one by one); each row gives the outcome for a single upset.

.. list-table::
   :header-rows: 1

   * - case
     - what happens
     - outcome
   * - a mismatch in the cycle of a checked write
     - the checker does not agree, so its write strobe stays low; every
       mismatch bit (the switch compare too, which the checker does not
       see) makes the output ports commit SAFE_OUT, which wins over a
       write. ``fault_o`` is high from the next cycle (from the same
       cycle for a switch difference), the pins are at SAFE_OUT one cycle
       later and never show the unchecked value. Both register files may
       have been written; the fault holds until a clearing load or a
       reset reloads both machines
     - flagged
   * - a fault-flop upset during a clearing load
     - a latched fault with one flop flipped to 0: the other flop holds
       ``fault_o`` and both clear at the load edge, as without the upset.
       No fault and one flop flipped to 1 in the load cycle: ``fault_o``
       is high for that cycle and the clear (no mismatch) resets the flop
       at the load edge; the output ports already commit SAFE_OUT for the
       clearing load. Outside a load cycle the flipped flop holds and the
       block faults
     - masked (first case); flagged, pins safe (second)
   * - a switch-copy upset in the LOAD and ACK cycles
     - in LOAD the copies differ in that cycle: ``fault_o`` rises at once
       (the live compare), the latch is set at the load edge (a mismatch
       wins over the clear) and the output ports commit SAFE_OUT, whatever
       PC, bank or clear each machine took. In ACK a copy moved out of ACK
       drops ``cfg_ack_o`` at once (the AND of the copies' decodes) and
       ``fault_o`` rises in the same cycle from the live compare; the
       latch alone would rise a cycle later, which is why ``fault_o``
       takes the compare. One copy can never raise ack early. A flipped
       ``started`` flag stays different until that copy's next load; the
       compare leaves it out in a recovery load (both copies loading
       while the fault is latched), so one clearing switch ends the
       fault
     - flagged
   * - an upset in BR's target while not taken
     - ``br_target_q`` is cleared in every cycle BR holds no taken branch
       and is read only when taken (pc redirect and vpc); the flipped bit
       is overwritten at the next edge. When BR is taken, pc and vpc read
       the same flop, so a wrong target is a PC mismatch in that cycle
     - masked (not taken); flagged (taken)
   * - the checker's taken flag in a load cycle
     - the PC compare, which holds the taken-flag compare, is not counted
       in a load cycle; the pipe is empty, so the checker's flag and BR's
       both reload 0 at the load edge. In any other cycle the flipped flag
       differs from BR's and is a PC mismatch at once
     - masked (load cycle); flagged (otherwise)
   * - a synchronizer-chain upset during release
     - one of the three chains released one edge early or late, or a
       stage flipped after release, is outvoted by the other two in both
       votes: the block reset and the ready flag, two votes of the same
       three flops, release together at the same edge as without the
       upset, and the chain refills within two edges. While ``rst_ni`` is
       low the flops are held cleared
     - masked

Found by the same reasoning and closed in the RTL: the bank selects were
compared only through the words each machine fetched, so a flip of one
machine's bank during a switch's drain (nothing retires, the load
overwrites it) went unseen while the store guard treated both banks as
active and dropped the reload of the bank to be run next; both machines
then ran the stale words alike. The bank selects are now compared in
every cycle but a recovery load. Skipping them in every load cycle would
let a flip in the load cycle itself go unseen while it steers the guard
(the upset campaign found that class too), so the exemption needs a
latched fault. The upset campaign (bench ``echo_check_upset``) found the
same class on the previous RTL in a run focused on ``u_pipe.bank_q``.

A flipped bank select still makes the store guard treat both banks as
active in the cycle of the flip, so a program write in that cycle is
dropped (``prog_err_o`` pulses) while ``fault_o`` rises at the next edge. The
second check reads the same selects, so a write accepted in the cycle
before the flip is dropped at its write edge too (``prog_err_o`` pulses
in the cycle after the flip).
Recovery from any fault therefore reloads the bank to be run (a dropped
write is reported by ``prog_err_o``) before the clearing switch; a
clearing switch alone restores the machines, not the store's contents.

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
step (store read, register read, ALU, compare). The checker's register
file write and PC step do not wait for the compare, and the compare ends
at the fault flops and the output ports' commit registers. A miss is
fixed in the RTL, never by a multicycle path or a slower clock; the
constraints, exceptions and layout figures are on the Implementation
page.
