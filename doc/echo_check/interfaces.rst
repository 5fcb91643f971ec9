==========
Interfaces
==========

Types, constants and helpers come from ``ec_pkg``. Modules name them with
the package prefix (``ec_pkg::pc_t``) and import nothing. Every sequential
unit has ``clk_i`` (rising edge) and ``rst_ni`` (active low, asserted
asynchronously); the unit tables list them only where a unit uses them in
its own way. An output marked "comb." is combinational from the unit's
inputs; every other output is a register or a decode of registers.

Cycle c is the clock period that ends with a rising edge. An input "in
cycle c" is sampled at that edge; a register written at it shows its new
value in cycle c + 1.

Top level: echo_check
=====================

Parameters
----------

============== ======================= =========================================
parameter      default                 meaning
============== ======================= =========================================
CFG            ec_pkg::EC_CFG_DEFAULT  ``ec_pkg::ec_cfg_t``, the configuration
                                       struct: ``safe_out`` (default all zero)
prog_req_t     ec_pkg::prog_req_t      type of ``prog_req_i``
cfg_req_t      ec_pkg::cfg_req_t       type of ``cfg_req_i``
============== ======================= =========================================

A replacement request type must keep the fields the RTL reads, with the
same names and widths: valid, bank, addr (6), data (32) for
``prog_req_t``; valid, bank, entry_pc (6), clear for ``cfg_req_t``.

Ports
-----

============== === ===================== ===== ==========================================
port           dir type                  bits  meaning
============== === ===================== ===== ==========================================
clk_i          in  logic                 1     the one clock (400 MHz)
rst_ni         in  logic                 1     reset, active low, asserted asynchronously
prog_req_i     in  prog_req_t            40    program store write request
prog_err_o     out logic                 1     high one cycle per dropped write
cfg_req_i      in  cfg_req_t             9     run-time switch request
cfg_ack_o      out logic                 1     switch done; high until valid is sampled
                                               low
in_i           in  ec_pkg::in_vec_t      8x16  input ports IN0-IN7, sampled every cycle
out_o          out ec_pkg::out_vec_t     8x16  output ports OUT0-OUT7, voted registers
fault_o        out logic                 1     a mismatch is latched
fault_cause_o  out ec_pkg::fault_cause_t 4     causes of the first mismatching cycle
============== === ===================== ===== ==========================================

``in_vec_t`` and ``out_vec_t`` are packed ``logic [7:0][15:0]``: element
k (``in_i[k]``, ``out_o[k]``) is port k, bits 16k+15 to 16k.

Structs at the pins
-------------------

Packed, most significant field first.

``prog_req_t``, 40 bits:

======== ====== ===============================================
field    bits   meaning
======== ====== ===============================================
valid    39     write request, judged this cycle
bank     38     bank to write
addr     37:32  word address (``pc_t``)
data     31:0   instruction word (``instr_t``)
======== ====== ===============================================

``cfg_req_t``, 9 bits:

======== ====== ===============================================
field    bits   meaning
======== ====== ===============================================
valid    8      request; four-phase handshake with cfg_ack_o
bank     7      bank to run
entry_pc 6:1    first PC to fetch (``pc_t``)
clear    0      clear both register files, out_o and the fault
======== ====== ===============================================

``fault_cause_t``, 4 bits; several may be set together:

================ ==== ================================================
field            bit  cause
================ ==== ================================================
switch_mismatch  3    the two switch controller copies differ
pc_mismatch      2    the checker's PC differs from the virtual PC
wd_mismatch      1    retired write data or its zero flag differs
wa_mismatch      0    retired write address differs
================ ==== ================================================

``ec_cfg_t``, 128 bits: one field, ``safe_out`` (``out_vec_t``), the
value of ``out_o[k]`` at reset, while faulted and after a clearing load.
It is also the reset and clear value of OUT k in both register files.

Pin timing
----------

No input reaches an output through logic: every output is a register or
a few gates after registers (an AND, an OR, a majority, the compare of
the two switch copies), so the port constraints see only pin-to-register
and register-to-pin paths. Every output is synchronous to ``clk_i`` and
meant for a registered neighbour: ``cfg_ack_o`` (a decode of two state
registers each) and ``fault_o`` (a compare of the two switch copies,
which step at the same edge) may glitch just after an edge, so they are
not for an asynchronous input.

============= ================ ============ ===============================================
output        driven by        reset value  timing
============= ================ ============ ===============================================
prog_err_o    one flop         0            high in cycle c + 1 when the write in cycle c
                                            was dropped; back-to-back drops keep it high
cfg_ack_o     AND of both      0            high from cycle 6 of a switch; low from the
              copies' ACK                   cycle after the first cycle, 6 or later, in
              decode                        which valid is low; high for cycle 6 alone
                                            if valid was low in any of cycles 1 to 5
out_o         majority of      SAFE_OUT     a checked OUT write retiring in cycle t shows
              three flops                   in t + 2 (commit, then the copies); SAFE_OUT
                                            from the second cycle after a mismatch or a
                                            clearing load, and held while the fault is
                                            latched
fault_o       OR of two flops  0            high from the cycle after the first
              and the switch                mismatching cycle, and in every cycle the
              copies' compare               two switch copies differ (the cycle an upset
                                            in one can first show on cfg_ack_o); low from
                                            cycle 6 of a clearing switch with no mismatch
                                            in cycle 5
fault_cause_o one register     0            the first mismatching cycle's causes, from the
                                            cycle after it (one cycle after fault_o for
                                            a switch-copy difference); cleared with
                                            fault_o
============= ================ ============ ===============================================

An instruction I whose slot retires (RT) in cycle t::

   cycle                t-3   t-2   t-1   t     t+1   t+2   t+3
   slot of I            EX    P3    P2    RT    BR (if taken)
   checker agrees, I writes OUT k:
     commit registers   .     .     .     .     write .
     out_o[k]           old   old   old   old   old   new   new
     fault_o            0     0     0     0     0     0     0
   checker disagrees:
     commit registers   .     .     .     .     safe  safe
     out_o              old   old   old   old   old   SAFE  SAFE
     fault_o            0     0     0     0     1     1     1
     fault_cause_o      0     0     0     0     cause cause cause

No wrong value can show in cycle t + 1: the pins still hold values that
were checked before, and fault_o already reports the mismatch.

A program write presented in cycle c is judged in cycle c, against the
guard state of that cycle (Architecture, Write guard). A dropped write
raises ``prog_err_o`` in c + 1. An accepted write is taken into the
store's write register at the end of c and written into its bank at the
end of c + 1::

   cycle                c        c+1          c+2
   prog_req_i           write
   accepted:            judged   in register  in the bank
   dropped:             judged   prog_err_o

One write a cycle is taken; each lands one cycle after it was presented,
so the last of several to one word wins. An accepted write goes to a
bank that neither machine runs, and a machine starts on that bank only
at a switch's load, four or more cycles after the word lands, so no pin
shows the extra cycle. At the write edge the store checks the registered
write once more; that drops a write (``prog_err_o`` in c + 2) only after
an upset (in the register's bank bits or a bank select), never in
operation.

A run-time switch, counted from cycle 0 (the cycle whose closing edge
first samples ``cfg_req_i.valid`` high); the Architecture page gives the
full sequence:

===== ======================================================================
cycle at the pins
===== ======================================================================
0     valid sampled high; bank, entry_pc and clear captured at the closing
      edge; the guard does not yet protect the captured bank (a write to
      it in this cycle is accepted and lands at the end of cycle 1)
1-5   fetch stopped; a write to the captured bank is dropped
5     closing edge: both machines load PC and bank; with clear, both
      register files and the fault clear (a mismatch in cycle 5 keeps the
      fault) and the output ports commit SAFE_OUT
6     cfg_ack_o high; first fetch at entry_pc unless a fault is latched
7     with clear: out_o at SAFE_OUT
9     first retirement of the new program; its OUT write shows in cycle 11
===== ======================================================================

Reset
-----

``rst_ni`` low drives every output to its reset value at once, without a
clock: the reset synchronizer asserts its output asynchronously, and that
output resets every other flop of the block except the program arrays
and the store's write register. The release goes through the
synchronizer: the block leaves reset on the second rising edge that sees
``rst_ni`` high, so the third such edge is the first to sample
``cfg_req_i`` and ``in_i``. After reset the engine is halted, both banks
are writable, and the first switch starts it.

The program arrays and the write register have no reset. The arrays hold
their words through a reset, and a write accepted in the cycle before
``rst_ni`` falls is still in the register and lands at the first edge in
reset (every reset, however short, holds the block in reset for at least
the two release edges). A block in reset ignores its inputs: a program
write presented while ``rst_ni`` is low or in the two release cycles is
dropped, and ``prog_err_o`` stays low, so the register is empty from the
first edge in reset on and at every release. The write path reads a
ready flag for this, a second vote of the block reset's synchronizer
chains (``u_rst_sync`` ``ready_o``), released at the same edge as the
block; the third rising edge that sees ``rst_ni`` high is the first to
take a program write (it lands at the fourth), as it is the first to
sample ``cfg_req_i``. In silicon, first stages that resolve late in two
of the three chains move that edge to the fourth for the block and the
write path alike.

A write in the cycle in which ``rst_ni`` falls may be taken in part: the
ready flag falls asynchronously, so each flop of the write register may
or may not load, and what it took lands at the next edge, the second in reset. One
word, in either bank and at an address that may mix that write's with
the previous write's, may so be left undefined; the host reloads the
program after a reset.

Package ec_pkg
==============

Constants
---------

================== ===== ==================================================
constant           value meaning
================== ===== ==================================================
PC_W               6     PC width
DATA_W             16    data width
NREGS              16    general registers R0-R15
NIN                8     input ports
NOUT               8     output ports
ADDR_W             5     register address width (ra, wa)
INSTR_W            32    instruction width
FUNC_W             4     ALU function code width
IMM_W              12    immediate width
SHAMT_W            4     shift amount and bit index width (imm[3:0])
NBANKS             2     program banks
PROG_DEPTH         64    words per bank, 2 ** PC_W
IN_IDX_W           3     input port index width
OUT_IDX_W          3     output port index width
RF_DEPTH           24    register file entries per machine, NREGS + NOUT
RF_IDX_W           5     register file index width
ADDR_R_BASE        0     first R address
ADDR_IN_BASE       16    first IN address
ADDR_OUT_BASE      24    first OUT address
FILL_LATENCY       3     cycles from EX to RT
BRANCH_PENALTY     4     stutter cycles of a taken branch
DRAIN_CYCLES       4     drain cycles of a switch
SWITCH_ACK_LATENCY 6     switch cycle in which cfg_ack_o rises
================== ===== ==================================================

Types
-----

============== ================================ ==== ==========================================
type           definition                       bits use
============== ================================ ==== ==========================================
pc_t           logic [PC_W-1:0]                 6    PC, branch target, store address
data_t         logic [DATA_W-1:0]               16   register and port value
addr_t         logic [ADDR_W-1:0]               5    register address (address map)
instr_t        logic [INSTR_W-1:0]              32   store word
imm_t          logic [IMM_W-1:0]                12   immediate
rf_idx_t       logic [RF_IDX_W-1:0]             5    register file index
in_vec_t       logic [NIN-1:0][DATA_W-1:0]      128  in_i, the input sample
out_vec_t      logic [NOUT-1:0][DATA_W-1:0]     128  out_o, safe_out
rf_vec_t       logic [RF_DEPTH-1:0][DATA_W-1:0] 384  register file reset values
alu_func_e     enum logic [FUNC_W-1:0]          4    ALU function code, 0 to 15
switch_state_e enum logic [1:0]                 2    SW_IDLE 0, SW_DRAIN 1, SW_LOAD 2, SW_ACK 3
============== ================================ ==== ==========================================

The ``alu_func_e`` names are ``ALU_`` followed by the name in the
Architecture page's ALU table: ADD, SUB, RSUB, AND, OR, XOR, SHL, SHR, SRA,
LDI, LUI, SLT, SLTU, MIN, MAX, BTST (codes 0 to 15).

Internal structs
----------------

``instr_fields_t``, 32 bits, overlays the store word (the instruction
format of the Architecture page):

========== ====== ============ ==========================
field      bits   type         meaning
========== ====== ============ ==========================
target     31:26  pc_t         branch target
func       25:22  alu_func_e   ALU function
wa         21:17  addr_t       write address
ra         16:12  addr_t       read address
imm        11:0   imm_t        immediate
========== ====== ============ ==========================

``retire_t``, 39 bits, the retire slot from the pipeline to the checker:

========== ====== ======= ==================================================
field      bits   type    meaning
========== ====== ======= ==================================================
valid      38     logic   RT holds a valid slot and BR does not squash it
wa         37:33  addr_t  write address of the slot
wd         32:17  data_t  write data (the ALU result) of the slot
zero       16     logic   the zero flag the slot carried (BR acts on it)
in_operand 15:0   data_t  input sample value the slot read in EX
========== ====== ======= ==================================================

``pipe_slot_t``, 45 bits, one of the P3, P2 and RT slot registers.
Control fields (valid, wa, zero, target) are zero in a bubble or a
squashed slot; data fields (wd, in_operand) are then don't-care:

========== ====== ======= ==================================================
field      bits   type    meaning
========== ====== ======= ==================================================
valid      44     logic   the slot holds an instruction
wa         43:39  addr_t  write address
wd         38:23  data_t  ALU result
zero       22     logic   result == 0: the slot branches when it retires
target     21:16  pc_t    branch target
in_operand 15:0   data_t  input sample value read in EX
========== ====== ======= ==================================================

``switch_status_t``, 14 bits, the whole state of one switch controller
copy (the two copies are compared as a whole):

=========== ====== ============== ============================================
field       bits   type           meaning
=========== ====== ============== ============================================
state       13:12  switch_state_e IDLE, DRAIN, LOAD, ACK
drain_count 11:10  logic [1:0]    drain cycle 1-4 counted 0-3; 0 outside DRAIN
bank        9      logic          captured bank
entry_pc    8:3    pc_t           captured entry PC
clear       2      logic          captured clear flag
released    1      logic          valid sampled low in DRAIN or LOAD
started     0      logic          a switch has loaded since reset
=========== ====== ============== ============================================

Helpers
-------

========================= ============== ==============================================
function                  returns        result
========================= ============== ==============================================
decode(instr_t)           instr_fields_t the word as fields
is_in_addr(addr_t)        logic          address 16-23
is_out_addr(addr_t)       logic          address 24-31
is_writable(addr_t)       logic          not an IN address (R and OUT hold state)
rf_index(addr_t)          rf_idx_t       R k to k, OUT k to 16 + k; meaningless for IN
in_index(addr_t)          logic [2:0]    addr[2:0]
out_index(addr_t)         logic [2:0]    addr[2:0]
sign_extend_imm(imm_t)    data_t         simm, imm sign-extended to 16 bits
rf_reset_values(ec_cfg_t) rf_vec_t       R to 0, OUT k to safe_out[k]
========================= ============== ==============================================

Units
=====

ec_alu (comb.)
--------------

============ ===== ================== ==== ======================================
port         dir   type               bits meaning
============ ===== ================== ==== ======================================
func_i       in    ec_pkg::alu_func_e 4    function
operand_i    in    ec_pkg::data_t     16   register operand
imm_i        in    ec_pkg::imm_t      12   immediate; simm and imm[3:0] are
                                                derived inside
result_o     out   ec_pkg::data_t     16   result, per the ALU table
zero_o       out   logic              1    result_o == 0
============ ===== ================== ==== ======================================

ec_regarray
-----------

Flop array with one write port and NUM_READ combinational read ports.

=========== ================================ ======= ===================================
parameter   type                             default meaning
=========== ================================ ======= ===================================
DEPTH       int unsigned                     16      entries
WIDTH       int unsigned                     16      bits per entry
NUM_READ    int unsigned                     1       read ports
HAS_RESET   bit                              1       reset and clear to RESET_VALUE
RESET_VALUE logic [DEPTH-1:0][WIDTH-1:0]     0       reset and clear value
IDX_W       int unsigned (local)             derived $clog2(DEPTH); 1 when DEPTH is 1
=========== ================================ ======= ===================================

========== === ================================ ==================================
port       dir type                             meaning
========== === ================================ ==================================
clk_i      in  logic                            clock
rst_ni     in  logic                            with HAS_RESET: entries to
                                                RESET_VALUE asynchronously
clear_i    in  logic                            with HAS_RESET: entries to
                                                RESET_VALUE at the edge; wins
                                                over a write
we_i       in  logic                            write at the edge
waddr_i    in  logic [IDX_W-1:0]                write index; >= DEPTH is ignored
wdata_i    in  logic [WIDTH-1:0]                write data
raddr_i    in  logic [NUM_READ-1:0][IDX_W-1:0]  read indexes
rdata_o    out logic [NUM_READ-1:0][WIDTH-1:0]  comb.; 0 for an index >= DEPTH
========== === ================================ ==================================

Without HAS_RESET the array has no reset, and ``rst_ni`` and ``clear_i``
are read only by its assertions. The array register is ``mem_q``. Uses:
the program banks (64 x 32, two read ports, no reset) and both register
files (24 x 16, one read port, reset and clear to
``rf_reset_values(CFG)``).

ec_prog_store
-------------

Parameter: ``prog_req_t`` (type, default ``ec_pkg::prog_req_t``).

==================== === =============== ==========================================
port                 dir type            meaning
==================== === =============== ==========================================
rst_ni               in  logic           resets prog_err_o only; the arrays and
                                         the write register have no reset
prog_req_i           in  prog_req_t      write request, judged in the cycle it is
                                         presented; an accepted write is
                                         registered at the closing edge and lands
                                         in its bank at the next
prog_err_o           out logic           high in the cycle after a dropped write
                                         (dropped at judgement or at the second
                                         check)
a_bank_i             in  logic           read port A bank: the pipeline's bank
a_addr_i             in  ec_pkg::pc_t    read port A address: the pipeline's pc
a_data_o             out ec_pkg::instr_t comb.: the word at (a_bank_i, a_addr_i)
b_bank_i             in  logic           read port B bank: the checker's bank
b_addr_i             in  ec_pkg::pc_t    read port B address: the checker's PC
b_data_o             out ec_pkg::instr_t comb.: the word at (b_bank_i, b_addr_i)
guard_started_i      in  logic           engine started: a_bank_i and b_bank_i are
                                         active banks
guard_pending_i      in  logic           a switch is in its cycles 1 to 5
guard_pending_bank_i in  logic           the bank that switch will activate
==================== === =============== ==========================================

A valid write is dropped when its bank equals ``a_bank_i`` or
``b_bank_i`` while ``guard_started_i`` is high, or equals
``guard_pending_bank_i`` while ``guard_pending_i`` is high; the decision
uses the values in the cycle the write is presented. An accepted write
is taken into the write register: ``write_valid_q``, the bank bit twice
(``write_bank_q``, ``write_bank_copy_q``), ``write_addr_q`` and
``write_data_q``; all but valid load only with an accepted write. At the
next edge the register writes its bank unless the second check drops it:
the two bank bits differ, or its bank equals ``a_bank_i`` or
``b_bank_i`` while ``guard_started_i`` is high. At the top level that
takes an upset; a unit bench reaches the second case by moving the guard
inputs between judgement and write, the first only by forcing a flop.

The register has no reset. The store needs ``prog_req_i.valid`` low
while ``rst_ni`` is low (``a_no_request_in_reset``; the top level masks
it with the ready flag), so the register is empty from the first edge in
reset on. The banks are ``gen_bank[0].u_bank`` and
``gen_bank[1].u_bank``.

ec_vpc (comb.)
--------------

============ ===== ============ ============================================
port         dir   type         meaning
============ ===== ============ ============================================
pc_i         in    ec_pkg::pc_t the pipeline's fetch pc
br_taken_i   in    logic        BR holds a taken branch
br_target_i  in    ec_pkg::pc_t its target
valid_p3_i   in    logic        valid bit of P3
valid_p2_i   in    logic        valid bit of P2
valid_rt_i   in    logic        valid bit of RT
vpc_o        out   ec_pkg::pc_t br_taken_i ? br_target_i : pc_i minus the
                                number of valid bits, modulo 64
============ ===== ============ ============================================

ec_pipe
-------

Parameter: ``CFG`` (``ec_pkg::ec_cfg_t``, for the OUT reset values).

============ === ================ ====================================================
port         dir type             meaning
============ === ================ ====================================================
fetch_stop_i in  logic            EX makes a drain bubble; pc holds unless BR
                                  redirects it
load_i       in  logic            pc <- load_pc_i and bank <- load_bank_i at the
                                  edge, over a redirect; only with fetch stopped and
                                  the pipe empty
load_pc_i    in  ec_pkg::pc_t     entry PC
load_bank_i  in  logic            bank
clear_i      in  logic            register file to its reset values at the edge;
                                  wins over the RT write
imem_bank_o  out logic            bank register: port A bank, and the store guard
imem_addr_o  out ec_pkg::pc_t     pc register: port A address
imem_data_i  in  ec_pkg::instr_t  port A word, comb. from the store
in_sample_i  in  ec_pkg::in_vec_t the registered input sample
retire_o     out ec_pkg::retire_t comb.: the RT slot; valid is RT valid and BR not
                                  taken
vpc_o        out ec_pkg::pc_t     comb.: the virtual PC, from ec_vpc inside
br_taken_o   out logic            BR's taken flag (``br_taken_q``), for the checker
============ === ================ ====================================================

Register names fixed for the formal harness and the benches (hierarchical
references): ``pc_q``, ``bank_q``; slot registers ``p3_q``, ``p2_q``,
``rt_q`` (``ec_pkg::pipe_slot_t``); ``br_taken_q``, ``br_target_q``;
register file ``u_rf`` (ec_regarray, array ``mem_q``). All reset to zero,
except the register file (``rf_reset_values(CFG)``). The EX stage's
combinational values ``ex_instr``, ``ex_operand``, ``ex_result`` and
``ex_zero`` are read by the proof harness for the EX-level invariant.

ec_shadow
---------

Parameter: ``CFG`` (``ec_pkg::ec_cfg_t``).

============ === ===================== ==============================================
port         dir type                  meaning
============ === ===================== ==============================================
load_i       in  logic                 PC <- load_pc_i and bank <- load_bank_i at
                                       the edge; wins over a step
load_pc_i    in  ec_pkg::pc_t          entry PC
load_bank_i  in  logic                 bank
clear_i      in  logic                 register file to its reset values at the
                                       edge; wins over a write
imem_bank_o  out logic                 bank register: port B bank, and the store
                                       guard
imem_addr_o  out ec_pkg::pc_t          PC register: port B address
imem_data_i  in  ec_pkg::instr_t       port B word, comb. from the store
retire_i     in  ec_pkg::retire_t      the pipeline's retire slot
vpc_i        in  ec_pkg::pc_t          the pipeline's virtual PC
br_taken_i   in  logic                 the pipeline's BR taken flag
mismatch_o   out ec_pkg::fault_cause_t comb.: wa and wd bits when retire_i.valid,
                                       the pc bit (PC against vpc, own branch
                                       flag ``taken_q`` against br_taken_i) in
                                       every cycle but a load cycle;
                                       switch_mismatch is always 0
out_we_o     out logic                 comb.: agreeing retirement to an OUT address
out_idx_o    out logic [2:0]           comb.: its port index, wa[2:0]
out_data_o   out ec_pkg::data_t        comb.: its value (the checker's result)
============ === ===================== ==============================================

On every valid retirement (``retire_i.valid``) the checker writes its own
result into its register file (R and OUT addresses) and steps its PC
(its own zero flag: target, else PC + 1); ``taken_q`` is set at the edge
closing a retirement with its own zero result. The write and the step do
not wait for the compare: a mismatch latches the fault, which holds until
a clearing load or a reset reloads both machines. The checker agrees when
``retire_i.valid`` is high and no mismatch bit is set; only then is
``out_we_o`` high. Registers ``pc_q``, ``bank_q`` and ``taken_q`` reset
to zero; register file ``u_rf`` to ``rf_reset_values(CFG)``.

ec_switch_ctrl
--------------

Parameter: ``cfg_req_t`` (type, default ``ec_pkg::cfg_req_t``).

============== === ======================= ==========================================
port           dir type                    meaning
============== === ======================= ==========================================
cfg_req_i      in  cfg_req_t               the request pins
ack_o          out logic                   state ACK (cycle 6 on)
fetch_stop_o   out logic                   not started, or state DRAIN or LOAD
load_o         out logic                   state LOAD (cycle 5)
load_pc_o      out ec_pkg::pc_t            captured entry PC
load_bank_o    out logic                   captured bank
clear_o        out logic                   load_o and the captured clear
pending_o      out logic                   state DRAIN or LOAD (cycles 1-5)
pending_bank_o out logic                   captured bank
started_o      out logic                   a switch has loaded since reset
status_o       out ec_pkg::switch_status_t the whole state, for the copy compare
============== === ======================= ==========================================

All outputs are decodes of the one state register ``status_q``, which
resets to IDLE with every field zero. The fields are captured only in
IDLE when valid is sampled high; ``started`` is set at the edge that ends
the LOAD cycle; ``released`` is set when valid is sampled low in DRAIN or
LOAD. ACK returns to IDLE at the first edge that samples valid low, or at
the end of cycle 6 when ``released`` is set, even if valid has risen again:
a new request is then taken in IDLE, never acknowledged without its load.

ec_fault_ctrl
-------------

============= === ===================== ============================================
port          dir type                  meaning
============= === ===================== ============================================
mismatch_i    in  ec_pkg::fault_cause_t this cycle's mismatch causes, all sources
clear_i       in  logic [1:0]           clearing load of switch copy A (bit 0) and
                                        copy B (bit 1)
fault_o       out logic                 OR of the two fault flops
fault_cause_o out ec_pkg::fault_cause_t causes of the first mismatching cycle
============= === ===================== ============================================

Each fault flop is set at the edge by any mismatch, and cleared by its
own clear bit in a cycle without mismatch. The cause register loads the
mismatch bits when a mismatch arrives while ``fault_o`` is low, and
clears when both clear bits are high in a cycle without mismatch. All
three reset to zero.

ec_out_ports
------------

Parameter: ``CFG`` (``ec_pkg::ec_cfg_t``).

========== === ================= ==============================================
port       dir type              meaning
========== === ================= ==============================================
we_i       in  logic             checked write
idx_i      in  logic [2:0]       port index
data_i     in  ec_pkg::data_t    value
safe_i     in  logic             every port to SAFE_OUT; wins over we_i
out_o      out ec_pkg::out_vec_t bitwise majority of the three copies
========== === ================= ==============================================

A request (``safe_i``, or ``we_i`` with ``idx_i`` and ``data_i``) is taken
at the edge into three commit registers ``commit_q[c]`` (fields safe, we,
idx, data), one per copy; at the next edge each copy ``copy_q[c]`` loads,
per port, from its own commit register: safe, else the checked write,
else the voted value (which repairs an upset copy). A request sampled at
edge e therefore shows on ``out_o`` after edge e + 1, and an upset in one
commit register reaches one copy only. Reset loads SAFE_OUT into all
three copies asynchronously and a SAFE request into every commit
register.

ec_rst_sync
-----------

Parameter: ``STAGES`` (int unsigned, default 2).

======== ===== ======= =====================================================
port     dir   type    meaning
======== ===== ======= =====================================================
clk_i    in    logic
rst_ni   in    logic   asynchronous reset in
rst_no   out   logic   low at once with rst_ni; high after STAGES rising
                       edges that see rst_ni high
ready_o  out   logic   the ready flag: equal to rst_no in every cycle, a
                       vote of its own for use as data, never as a reset
======== ===== ======= =====================================================

Inside: three chains of STAGES flops (``sync_q[c]``, generate blocks
``gen_copy[c]``); two 2-of-3 votes of their last stages drive rst_no and
ready_o, so both release at the same edge and one upset chain is
outvoted in both.

Top-level wiring
================

============================ =====================================================
signal                       source
============================ =====================================================
reset of every unit          ec_rst_sync ``u_rst_sync`` ``rst_no``
program write ready          ec_rst_sync ``u_rst_sync`` ``ready_o`` (a second vote
                             of the same chains); data only
input sample                 ``in_i`` registered every cycle, reset to 0; to the
                             pipeline's ``in_sample_i``
store port A                 pipeline ``imem_bank_o``, ``imem_addr_o``
store port B                 checker ``imem_bank_o``, ``imem_addr_o``
program write request        ``prog_req_i`` with valid ANDed with the ready flag
fetch stop of the pipeline   switch A ``fetch_stop_o`` OR switch B
                             ``fetch_stop_o`` OR the latched fault
pipeline load, pc, bank      switch A ``load_o``, ``load_pc_o``, ``load_bank_o``
pipeline clear               switch A ``clear_o``
checker load, PC, bank       switch B ``load_o``, ``load_pc_o``, ``load_bank_o``
checker clear                switch B ``clear_o``
checker retire, vpc, taken   pipeline ``retire_o``, ``vpc_o``, ``br_taken_o``
store guard                  started: A OR B ``started_o``; pending: A OR B
                             ``pending_o``; pending bank: B's
                             ``pending_bank_o`` while B is pending, else A's;
                             banks of both machines
recovery load                switch A ``load_o`` AND switch B ``load_o`` AND
                             the latched fault
switch mismatch              ``status_o`` of A differs from B's; the
                             ``started`` fields are left out in a recovery
                             load
bank mismatch                pipeline ``imem_bank_o`` differs from the
                             checker's, in every cycle but a recovery load
fault mismatch_i             checker ``mismatch_o``, with the bank mismatch
                             ORed into ``pc_mismatch`` and the switch
                             mismatch into ``switch_mismatch``
fault clear_i                {switch B ``clear_o``, switch A ``clear_o``}
output port write            checker ``out_we_o``, ``out_idx_o``, ``out_data_o``
output port safe             the latched fault OR any mismatch bit OR either
                             clear
``fault_o``                  the latched fault (ec_fault_ctrl ``fault_o``) OR
                             the switch mismatch
cfg_ack_o                    switch A ``ack_o`` AND switch B ``ack_o``
============================ =====================================================

Every output of both switch copies drives logic, each combined on its
protective side (stop fetch, guard a bank); any difference between the
copies also shows in ``status_o`` and raises ``fault_o`` in the same
cycle.

Assertions
==========

Each module ends with its assertions on handshakes and invariants inside
```ifndef SYNTHESIS``: concurrent SVA in the sequential units, deferred
immediate assertions (``assert final``) in the combinational ones and on
combinational reads. Every signal that only an assertion reads is
declared inside that guard, so the synthesis view (``-DSYNTHESIS``) is
lint-clean on its own: Verilator ``-Wall`` and slang ``-Weverything`` pass
on both views. Elaboration and the proofs read the RTL with
``SYNTHESIS`` defined; the proofs carry their own single-expression
properties in the formal harness.
