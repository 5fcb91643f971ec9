==========
Interfaces
==========

All types come from ``ec_pkg``; modules name them with the package
prefix (``ec_pkg::pc_t``) and use no wildcard import. Every module has
``clk_i`` and ``rst_ni`` (active-low, asynchronous assert) unless it is
combinational. Outputs of sequential units are registered unless the
table says "comb.".

Top level: echo_check
=====================

Parameters:

============ ================== =============================================
parameter    default            meaning
============ ================== =============================================
CFG          EC_CFG_DEFAULT     ``ec_cfg_t``: ``safe_out[k]`` for each output
prog_req_t   ec_pkg::prog_req_t type of the program write request
cfg_req_t    ec_pkg::cfg_req_t  type of the switch request
============ ================== =============================================

Ports:

============== ===== ================= ===========================================
port           dir   type              meaning
============== ===== ================= ===========================================
clk_i          in    logic             the one clock
rst_ni         in    logic             asynchronous reset, active low
prog_req_i     in    prog_req_t        valid, bank, addr[5:0], data[31:0]
prog_err_o     out   logic             one-cycle pulse: a write was dropped
cfg_req_i      in    cfg_req_t         valid, bank, entry_pc[5:0], clear
cfg_ack_o      out   logic             switch done; held until valid is low
in_i           in    in_vec_t          [8][16] input ports, sampled each cycle
out_o          out   out_vec_t         [8][16] output ports, voted registers
fault_o        out   logic             a mismatch was latched
fault_cause_o  out   fault_cause_t     causes of the first mismatching cycle
============== ===== ================= ===========================================

Packed layout of the request structs, most significant field first:

* ``prog_req_t``: valid, bank, addr (6), data (32): 40 bits.
* ``cfg_req_t``: valid, bank, entry_pc (6), clear: 9 bits.
* ``fault_cause_t``: switch_mismatch, pc_mismatch, wd_mismatch,
  wa_mismatch: 4 bits.

ec_alu (comb.)
==============

============ ===== ================= ===================================
port         dir   type              meaning
============ ===== ================= ===================================
func_i       in    alu_func_e        function
operand_i    in    data_t            register operand
imm_i        in    imm_t             12-bit immediate
result_o     out   data_t            result, per the ALU table
zero_o       out   logic             result == 0
============ ===== ================= ===================================

ec_regarray
===========

Flop array with one write port and NUM_READ combinational read ports.

Parameters: ``DEPTH``, ``WIDTH``, ``NUM_READ``, ``HAS_RESET`` (bit),
``RESET_VALUE`` (``logic [DEPTH-1:0][WIDTH-1:0]``); ``IDX_W =
$clog2(DEPTH)`` is derived.

============ ===== ============================== ==================================
port         dir   type                           meaning
============ ===== ============================== ==================================
clk_i        in    logic
rst_ni       in    logic                          with HAS_RESET: entries to
                                                  RESET_VALUE asynchronously
clear_i      in    logic                          with HAS_RESET: entries to
                                                  RESET_VALUE at the edge; wins
                                                  over a write
we_i         in    logic                          write at the edge
waddr_i      in    [IDX_W-1:0]                    write index; >= DEPTH is ignored
wdata_i      in    [WIDTH-1:0]
raddr_i      in    [NUM_READ-1:0][IDX_W-1:0]      read indexes
rdata_o      out   [NUM_READ-1:0][WIDTH-1:0]      comb.; 0 for an index >= DEPTH
============ ===== ============================== ==================================

Without HAS_RESET the array has no reset and ``rst_ni`` and ``clear_i``
are unused (the program banks).

ec_prog_store
=============

Parameter: ``prog_req_t`` (type).

====================== ===== ============ ============================================
port                   dir   type         meaning
====================== ===== ============ ============================================
prog_req_i             in    prog_req_t   write request
prog_err_o             out   logic        one-cycle pulse after a dropped write
a_bank_i, a_addr_i     in    logic, pc_t  read port A: the pipeline's bank and pc
a_data_o               out   instr_t      comb.
b_bank_i, b_addr_i     in    logic, pc_t  read port B: the checker's bank and PC
b_data_o               out   instr_t      comb.
guard_started_i        in    logic        engine started: a_bank_i and b_bank_i
                                          are active banks
guard_pending_i        in    logic        a switch is in its cycles 1 to 5
guard_pending_bank_i   in    logic        the bank that switch will activate
====================== ===== ============ ============================================

ec_vpc (comb.)
==============

============ ===== ======= ===========================================
port         dir   type    meaning
============ ===== ======= ===========================================
pc_i         in    pc_t    the pipeline's fetch pc
br_taken_i   in    logic   BR holds a taken branch
br_target_i  in    pc_t    its target
valid_p3_i   in    logic   slot valid bits
valid_p2_i   in    logic
valid_rt_i   in    logic
vpc_o        out   pc_t    restated virtual PC
============ ===== ======= ===========================================

ec_pipe
=======

Parameter: ``CFG`` (``ec_cfg_t``, for the OUT reset values).

============== ===== ============ =================================================
port           dir   type         meaning
============== ===== ============ =================================================
fetch_stop_i   in    logic        EX makes a drain bubble; pc holds
load_i         in    logic        pc <- load_pc_i, bank <- load_bank_i at the edge;
                                  only with fetch stopped and the pipe empty
load_pc_i      in    pc_t
load_bank_i    in    logic
clear_i        in    logic        register file to reset values at the edge
imem_bank_o    out   logic        bank register (port A bank; also the guard)
imem_addr_o    out   pc_t         pc register (port A address)
imem_data_i    in    instr_t      port A word, comb. from the store
in_sample_i    in    in_vec_t     the registered input sample
retire_o       out   retire_t     comb. from the RT slot and the BR squash
vpc_o          out   pc_t         comb., from ec_vpc inside
============== ===== ============ =================================================

Internal register names fixed for the formal harness and the testbenches
(hierarchical references): ``pc_q``, ``bank_q``; slot registers
``p3_q``, ``p2_q``, ``rt_q`` of type ``ec_pkg::pipe_slot_t`` (valid, wa,
wd, zero, target, in_operand); ``br_taken_q``,
``br_target_q``; register file instance ``u_rf`` (ec_regarray, array
``mem_q``).

ec_shadow
=========

Parameter: ``CFG`` (``ec_cfg_t``).

============== ===== ============= ================================================
port           dir   type          meaning
============== ===== ============= ================================================
load_i         in    logic         PC <- load_pc_i, bank <- load_bank_i at the edge
load_pc_i      in    pc_t
load_bank_i    in    logic
clear_i        in    logic         register file to reset values at the edge
imem_bank_o    out   logic         bank register (port B bank; also the guard)
imem_addr_o    out   pc_t          PC register (port B address)
imem_data_i    in    instr_t       port B word, comb. from the store
retire_i       in    retire_t      the pipeline's retire slot
vpc_i          in    pc_t          the pipeline's virtual PC
mismatch_o     out   fault_cause_t comb.: wa, wd and pc bits of this cycle;
                                   switch_mismatch is always 0
out_we_o       out   logic         comb.: checked retirement to an OUT address
out_idx_o      out   [2:0]         comb.: its port index
out_data_o     out   data_t        comb.: its value (the checker's result)
============== ===== ============= ================================================

Internal names: ``pc_q``, ``bank_q``, register file instance ``u_rf``.
A load in the same cycle as a retirement takes priority for the PC.

ec_switch_ctrl
==============

Parameter: ``cfg_req_t`` (type).

================ ===== ================ ==========================================
port             dir   type             meaning
================ ===== ================ ==========================================
cfg_req_i        in    cfg_req_t        the request pins
ack_o            out   logic            state is ACK
fetch_stop_o     out   logic            not started, or state DRAIN or LOAD
load_o           out   logic            state is LOAD (cycle 5)
load_pc_o        out   pc_t             captured entry PC
load_bank_o      out   logic            captured bank
clear_o          out   logic            load_o and the captured clear
pending_o        out   logic            state DRAIN or LOAD (cycles 1-5)
pending_bank_o   out   logic            captured bank
started_o        out   logic            a switch has loaded since reset
status_o         out   switch_status_t  the whole state, for the copy compare
================ ===== ================ ==========================================

``started`` is set at the edge that ends the LOAD cycle. All outputs are
decodes of registered state.

ec_fault_ctrl
=============

=============== ===== ============== ============================================
port            dir   type           meaning
=============== ===== ============== ============================================
mismatch_i      in    fault_cause_t  this cycle's mismatch causes, all sources
clear_i         in    [1:0]          clearing load of switch copy A (bit 0) and
                                     copy B (bit 1)
fault_o         out   logic          OR of the two fault flops
fault_cause_o   out   fault_cause_t  causes of the first mismatching cycle
=============== ===== ============== ============================================

Each fault flop is set by any mismatch and cleared by its clear bit in a
cycle without mismatch. The cause register loads the mismatch bits when a
mismatch arrives while ``fault_o`` is low, and clears with a clearing
load (both clear bits).

ec_out_ports
============

Parameter: ``CFG`` (``ec_cfg_t``).

========== ===== ============ ==============================================
port       dir   type         meaning
========== ===== ============ ==============================================
we_i       in    logic        checked write
idx_i      in    [2:0]        port index
data_i     in    data_t       value
safe_i     in    logic        all ports to SAFE_OUT; wins over we_i
out_o      out   out_vec_t    bitwise majority of the three copies
========== ===== ============ ==============================================

Reset loads SAFE_OUT into all three copies asynchronously.

ec_rst_sync
===========

Parameter: ``STAGES`` (default 2).

======== ===== ======= =====================================================
port     dir   type    meaning
======== ===== ======= =====================================================
clk_i    in    logic
rst_ni   in    logic   asynchronous reset in
rst_no   out   logic   asserted asynchronously, released after STAGES edges
======== ===== ======= =====================================================

Top-level wiring
================

=========================== ===================================================
signal                      source
=========================== ===================================================
fetch stop of the pipeline  switch A ``fetch_stop_o`` OR ``fault_o``
pipeline load, pc, bank     switch A ``load_o``, ``load_pc_o``, ``load_bank_o``
pipeline clear              switch A ``clear_o``
checker load, PC, bank      switch B ``load_o``, ``load_pc_o``, ``load_bank_o``
checker clear               switch B ``clear_o``
store guard                 switch B ``started_o``, ``pending_o``,
                            ``pending_bank_o``; banks from both machines
switch mismatch             ``status_o`` of A differs from B's
fault mismatch_i            checker ``mismatch_o`` OR the switch mismatch bit
fault clear_i               {switch B ``clear_o``, switch A ``clear_o``}
output port write           checker ``out_we_o``, ``out_idx_o``, ``out_data_o``
output port safe            ``fault_o`` OR any mismatch bit OR either clear
cfg_ack_o                   switch A ``ack_o`` AND switch B ``ack_o``
=========================== ===================================================

Assertions
==========

Each module ends with its assertions on handshakes and invariants, as
concurrent SVA inside ```ifndef SYNTHESIS``; synthesis, elaboration and
the proofs read the RTL with ``SYNTHESIS`` defined. The proofs carry their
own single-expression properties in the formal harness.
