==========
Interfaces
==========

Types, constants and helpers come from ``qei_pkg`` and ``cmn_pkg``;
modules name them with the package prefix and import nothing. Every
sequential unit has ``clk_i`` (rising edge) and ``rst_ni`` (the block
reset, active low, asserted asynchronously); the unit tables leave them
out. An output marked "comb." is combinational from the unit's inputs
and registers; every other output is a register.

Top level: qei
==============

Parameters
----------

============== ======================== ========================================
parameter      default                  meaning
============== ======================== ========================================
CFG            qei_pkg::QEI_CFG_DEFAULT ``qei_pkg::qei_cfg_t``, sizes and reset
                                        values (below)
reg_req_t      qei_pkg::reg_req_t       type of ``reg_req_i`` (``qei_pkg::reg_req_t``
                                        is ``cmn_pkg::reg_req_t``)
reg_rsp_t      qei_pkg::reg_rsp_t       type of ``reg_rsp_o`` (``cmn_pkg::reg_rsp_t``)
============== ======================== ========================================

A replacement request or response type must keep the fields the RTL
uses, with the same names and widths: valid, write, addr (12), wdata
(32), wstrb (4); valid, rdata (32), error.

Ports
-----

============== === ========= ===== =============================================
port           dir type      bits  meaning
============== === ========= ===== =============================================
clk_i          in  logic     1     the clock, 400 MHz
rst_ni         in  logic     1     reset, active low, asserted asynchronously
enc_a_i        in  logic     1     encoder A, asynchronous
enc_b_i        in  logic     1     encoder B, asynchronous
enc_z_i        in  logic     1     encoder index Z, asynchronous
reg_req_i      in  reg_req_t 50    register bus request
reg_rsp_o      out reg_rsp_t 34    register bus response, a register
irq_o          out logic     1     OR of STATUS AND IRQ_EN, a register
cmp_o          out logic     1     compare output pulse, a register
============== === ========= ===== =============================================

Reset
-----

``rst_ni`` low resets every flop of the block at once through
``cmn_rst_sync``, whose output is the block reset. The release takes two
rising edges that see ``rst_ni`` high; the third such edge is the first
to sample the pins and the bus. In reset ``reg_rsp_o.valid``, ``irq_o``
and ``cmp_o`` are 0; a request presented during reset or in the release
edges gets no response.

Configuration struct
====================

``qei_pkg::qei_cfg_t``, packed, most significant field first:

================= ===== ============ =====================================================
field             bits  default      meaning
================= ===== ============ =====================================================
max_reset         32    0xFFFF_FFFF  MAX after reset
ut_period_reset   32    400,000      UT_PERIOD after reset (1 ms at 400 MHz)
filt_presc_reset  8     0            FILT.PRESC after reset (P = 1)
filt_depth_reset  5     3            N after reset (FILT.DEPTH = N - 1); 2 to 16, at
                                     least filt_depth_min
filt_depth_min    5     2            the lowest N software can set (safety floor); 2 to
                                     16
pin_idle          3     0            reset level of the synchronizers and filters, bit
                                     0 A, 1 B, 2 Z
================= ===== ============ =====================================================

``qei_regs`` checks the two depth ranges at elaboration (simulation
only).

Package qei_pkg
===============

================== ============ ==========================================
constant           value        meaning
================== ============ ==========================================
POS_W              32           position, compare, MAX, UT registers
PRESC_W            8            FILT.PRESC
DEPTH_W            4            FILT.DEPTH
FILT_DEPTH_MIN     2            smallest N the block supports
FILT_DEPTH_MAX     16           largest N
IDX_CNT_W          16           IDX_INFO.COUNT
CMP_PW_W           16           CMP_PW.WIDTH
CAP_TMR_W          16           capture timer
CAP_CLK_PS_W       3            CAP_CTRL.CLK_PS
CAP_EDGE_PS_W      4            CAP_CTRL.EDGE_PS
CAP_PRE_W          7            capture clock prescaler counter
CAP_EDGE_W         15           capture edge counter
NUM_PINS           3            A, B, Z
PIN_A, PIN_B,      0, 1, 2      bit of each line in 3-bit vectors
PIN_Z
STATUS_W           10           STATUS and IRQ_EN bits
QEI_ID             0x5145_0100  ID register
REG_CTRL ...       0x00 ...     byte offsets of the map (Registers), named
REG_ID                          REG_<register>
================== ============ ==========================================

Types: ``mode_e`` (3 bits: MODE_X4, MODE_X2, MODE_X1, MODE_DIRCNT,
MODE_UP, MODE_DOWN), ``rmode_e`` (2 bits: RMODE_NEVER, RMODE_INDEX,
RMODE_FIRST_INDEX, RMODE_MAX_WRAP), and one packed 32-bit struct per
register with fields (``ctrl_t``, ``filt_t``, ``cmd_t``, ``cap_ctrl_t``,
``cap_t``, ``idx_info_t``, ``state_t``), each laid out as on the
Registers page; ``status_t`` is the 10-bit event struct (bit 0
``idx`` ... bit 9 ``dir_chg``). Helper ``mode_valid(logic [2:0])`` is 1
for the six defined codes.

Units
=====

qei_input_cond #(PIN_IDLE)
--------------------------

=========== === ====== ==================================================
port        dir bits   meaning
=========== === ====== ==================================================
pins_i      in  3      raw A, B, Z (asynchronous)
invert_i    in  3      CTRL.INV_A/B/Z
swap_i      in  1      CTRL.SWAP
cond_o      out 3      conditioned levels (comb. from the synchronizer)
=========== === ====== ==================================================

qei_filter #(RESET_LEVEL)
-------------------------

=========== === ====== ==================================================
port        dir bits   meaning
=========== === ====== ==================================================
level_i     in  1      conditioned level
presc_i     in  8      FILT.PRESC
depth_i     in  4      FILT.DEPTH
level_o     out 1      filtered level
=========== === ====== ==================================================

qei_decoder #(IDLE_AB)
----------------------

``IDLE_AB`` is the reset value of the previous-level copy: bit 0 A, bit 1
B (the filters' reset levels).

=========== === ====== ==================================================
port        dir bits   meaning
=========== === ====== ==================================================
a_i, b_i    in  1      filtered A, B
mode_i      in  3      CTRL.MODE (a reserved code counts nothing)
enable_i    in  1      CTRL.EN
count_up_o  out 1      count up, cycle t + 1
count_dn_o  out 1      count down
phase_err_o out 1      phase error
=========== === ====== ==================================================

qei_index
---------

============== === ====== ===============================================
port           dir bits   meaning
============== === ====== ===============================================
a_i, b_i, z_i  in  1      filtered lines
enable_i       in  1      CTRL.EN
gate_en_i      in  1      CTRL.GATE_EN
gate_a_i       in  1      CTRL.GATE_A
gate_b_i       in  1      CTRL.GATE_B
rmode_i        in  2      CTRL.RMODE
arm_i          in  1      CMD.ARM written this cycle
through_i      in  32     the counter's ``through`` (comb.)
dir_next_i     in  1      the counter's ``dir_next`` (comb.)
max_i          in  32     MAX
idx_reset_o    out 1      index reset request to the counter (comb.)
idx_evt_o      out 1      qualified index event (register)
idx_err_o      out 1      index-position error event (comb.)
idx_pos_o      out 32     IDX_POS
idx_info_o     out 32     IDX_INFO
============== === ====== ===============================================

qei_counter
-----------

============== === ====== ===============================================
port           dir bits   meaning
============== === ====== ===============================================
count_up_i     in  1      decoder
count_dn_i     in  1      decoder
rmode_i        in  2      CTRL.RMODE
max_i          in  32     MAX
idx_reset_i    in  1      from qei_index
load_i         in  1      POS write this cycle
load_value_i   in  32     merged write data
pos_o          out 32     position
through_o      out 32     comb.
dir_o          out 1      direction of the last count
dir_next_o     out 1      comb.
ovf_o          out 1      OVF event (comb.)
unf_o          out 1      UNF event (comb.)
dir_chg_o      out 1      DIR_CHG event (comb.)
============== === ====== ===============================================

qei_compare
-----------

=============== === ====== ===============================================
port            dir bits   meaning
=============== === ====== ===============================================
pos_i           in  32     position
enable_i        in  1      CTRL.CMP_EN
shadow_mode_i   in  1      CTRL.CMP_SHD
shadow_write_i  in  1      CMP_SHADOW write this cycle
shadow_value_i  in  32     merged write data
width_i         in  16     CMP_PW.WIDTH
cmp_o           out 32     CMP
shadow_o        out 32     CMP_SHADOW
pending_o       out 1      STATE.CMP_PEND
match_o         out 1      match event (comb.)
pulse_o         out 1      ``cmp_o`` of the top
=============== === ====== ===============================================

qei_unit_timer
--------------

=============== === ====== ===============================================
port            dir bits   meaning
=============== === ====== ===============================================
pos_i           in  32     position
count_up_i      in  1      decoder
count_dn_i      in  1      decoder
enable_i        in  1      CTRL.UT_EN
period_i        in  32     UT_PERIOD
ut_pos_o        out 32     UT_POS
ut_delta_o      out 32     UT_DELTA
timeout_o       out 1      unit timeout event (comb.)
=============== === ====== ===============================================

qei_capture
-----------

=============== === ====== ===============================================
port            dir bits   meaning
=============== === ====== ===============================================
count_up_i      in  1      decoder
count_dn_i      in  1      decoder
dir_chg_i       in  1      DIR_CHG event of the counter
enable_i        in  1      CTRL.CAP_EN
clk_ps_i        in  3      CAP_CTRL.CLK_PS
edge_ps_i       in  4      CAP_CTRL.EDGE_PS
cap_o           out 32     CAP
capture_o       out 1      capture event (comb.)
overflow_o      out 1      CAP_OVF event (comb.)
=============== === ====== ===============================================

qei_regs #(CFG, reg_req_t, reg_rsp_t)
-------------------------------------

Bus in and out; the RW registers (CTRL, FILT, IRQ_EN, MAX, CMP_PW,
UT_PERIOD, CAP_CTRL) and STATUS live here and go out as ``ctrl_o``,
``filt_o``, ``max_o``, ``cmp_pw_o``, ``ut_period_o``, ``cap_ctrl_o``;
the write strobes ``load_o``, ``shadow_write_o``, ``arm_o`` with the
merged data ``load_value_o``, ``shadow_value_o``; the event inputs
(``status_t``) and the read-only values in; ``irq_o`` out.

Timing
======

One clock of 2,500 ps (400 MHz) in ``flow/qei/constraint.sdc``. Every
port class has a maximum delay, the setup side, and a minimum, the hold
side:

================= ============ =========== =============================================
port class        max (setup)  min (hold)  why
================= ============ =========== =============================================
reg_req_i         input delay  input delay from a registered neighbour on the same clock.
                  1,000 ps     0 ps        Max: its clock-to-output and the wiring take
                  (40%)                    40% of the period. Min: its fastest
                                           clock-to-output plus wiring, taken as 0 ps
reg_rsp_o, irq_o, output delay output      into a registered neighbour; every output is
cmp_o             1,000 ps     delay 0 ps  a flop. Max: its setup and the wiring take
                  (40%)                    40%. Min: minus its hold time, taken as 0 ps
enc_a_i, enc_b_i, input delay  input delay asynchronous, with no phase relation to the
enc_z_i           1,000 ps     0 ps        clock. The only path is pad to the first
                  (40%)                    synchronizer flop. It is timed (no false
                                           path) with the bus pins' delays so it stays
                                           short: the three lines keep their skew to
                                           well under a clock and the synchronizer keeps
                                           its full period for settling. An edge may
                                           come at any time, the clock edge included,
                                           hence the 0 ps minimum. A violation of it by
                                           the real pin is what the synchronizer is
                                           there for.
rst_ni            false path               reaches only the clear pins of the reset
                                           synchronizer's flops; assertion is
                                           asynchronous by design, release is re-timed
                                           by the synchronizer
================= ============ =========== =============================================

``rst_ni`` carries the synchronous inputs' maximum and minimum delays as
well, so no port is left without them; the false path leaves no check
that reads them.

Hold is checked at every port against those minimums: an input may
change right at the clock edge, so the input paths, the encoder lines'
included, must hold off the block's own clock insertion delay at the
capturing flop, and the flow's hold repair sees those paths; an output
may not change before the clock edge at its pin. The figures under
Measured were taken before the minimums were set, when the one delay per
port applied to hold as well (every port hold check then started about
1,000 ps positive), so their hold slacks come from paths inside the
block, not from the ports; the ``make pnr-qei`` figures below are from a
layout with the minimums.

Before placement the flow's resets are unbuffered, so the figures below
time data pins only.

Measured
--------

``make timing-qei`` (the stock OpenROAD flow through floorplan, ten worst
setup paths at the slow corner WC, data pins): worst setup slack
+824.5 ps; every one of the ten worst paths runs from the bus address
(``reg_req_i``) through the decode into STATUS or the compare register.
No register-to-register, output or encoder-pin path is among them. All
checks of that run, recovery and removal
included: WC setup +499.1 ps (the unbuffered reset net), BC hold
+30.8 ps.

``make pnr-qei`` (the stock flow through detailed route, with a minimum
and a maximum delay on every port, on the RTL as it stands with this
page): 5,198 cells, 630.2 um2, utilisation 50.8%; worst setup slack
+654.9 ps at WC and +1,123.5 ps at BC, worst hold slack +32.0 ps at WC
and +6.8 ps at BC, no negative slack (WNS and TNS 0 at both corners);
4,893 nets routed, none unrouted, no detailed-router DRC violation. The
port paths, reported apart: input ports to flops, worst hold slack
+32.0 ps at WC and +6.8 ps at BC (both at a ``reg_req_i`` address bit;
288 flop pins), the block's worst hold paths, which the flow's hold
repair now sees; flops to output ports +246.0 ps at WC and +120.7 ps at
BC (36 of 36 output ports).
