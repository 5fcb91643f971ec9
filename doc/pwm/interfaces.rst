==========
Interfaces
==========

Types, constants and helpers come from ``pwm_pkg`` and ``cmn_pkg``;
modules name them with the package prefix and import nothing. Every
sequential unit has ``clk_i`` (rising edge) and ``rst_ni`` (active low,
asserted asynchronously); inside the block ``rst_ni`` is the output of the
reset synchronizer.

Top level: pwm
==============

Parameters
----------

========== ======================== ==========================================
parameter  default                  meaning
========== ======================== ==========================================
CFG        pwm_pkg::PWM_CFG_DEFAULT ``pwm_pkg::pwm_cfg_t``, below
reg_req_t  cmn_pkg::reg_req_t       type of ``reg_req_i``
reg_rsp_t  cmn_pkg::reg_rsp_t       type of ``reg_rsp_o``
========== ======================== ==========================================

A replacement bus type keeps the fields the RTL reads and writes, with the
same names and widths: valid, write, addr (12), wdata (32), wstrb (4);
valid, rdata (32), error.

``pwm_cfg_t`` (packed, every field ``int unsigned`` or 8 bits):

============== ======= ==================================================
field          default meaning
============== ======= ==================================================
num_ch         3       channel pairs, 1 to 8
num_trip       2       trip inputs, 1 to 8
min_dead       8       minimum dead time in clocks, 1 to 1023: the
                       interlock's floor and the dead-band clamp
trip_ost_en    0xFF    reset value of ``TZ_SEL.OST_EN`` (every trip
                       latches a one-shot trip out of reset)
trip_cbc_en    0x00    reset value of ``TZ_SEL.CBC_EN``
trip_async_en  0xFF    reset value of ``TZ_SEL.ASYNC_EN`` (the
                       asynchronous gate is on out of reset)
trip_lock      0x00    trip inputs software cannot disable: their
                       ``TZ_SEL.OST_EN`` and ``ASYNC_EN`` bits are set
                       out of reset and stay set (the register clamps)
============== ======= ==================================================

Ports
-----

=========== === =============== ============ ===========================================
port        dir type            bits         meaning
=========== === =============== ============ ===========================================
clk_i       in  logic           1            the one clock (400 MHz)
rst_ni      in  logic           1            reset, active low, asserted asynchronously
reg_req_i   in  reg_req_t       50           register bus request
reg_rsp_o   out reg_rsp_t       34           register bus response, registered
trip_i      in  logic           num_trip     trip inputs, active high, asynchronous
sync_i      in  logic           1            phase sync in, rising edge, asynchronous
sync_o      out logic           1            phase sync out, one-cycle pulse, registered
pwm_hi_o    out logic           num_ch       high-side outputs, 1 = on; registered, then
                                             gated by the asynchronous trip
pwm_lo_o    out logic           num_ch       low-side outputs, 1 = on; as pwm_hi_o
soc_o       out logic           2            ADC start of conversion A (bit 0) and B,
                                             one-cycle pulses, registered
irq_o       out logic           1            interrupt, OR of STATUS and IRQ_EN,
                                             registered
=========== === =============== ============ ===========================================

The outputs are active high (1 = switch on); a gate driver with active-low
inputs inverts on the board. Every output is 0 during reset.

Package pwm_pkg
===============

========================= =================================================
item                      content
========================= =================================================
widths                    ``CNT_W`` 16, ``PRESC_W`` 8, ``DEAD_W`` 10,
                          ``FILT_W`` 8, ``SOC_N_W`` 4, ``NUM_SOC`` 2,
                          ``MAX_CH`` 8, ``MAX_TRIP`` 8, ``SYNC_STAGES`` 2
codes                     ``dir_e`` (UP, DOWN), ``cnt_mode_e`` (UP, UPDOWN),
                          ``load_mode_e``, ``aq_act_e``, ``trip_act_e``,
                          ``soc_dir_e``, ``synco_sel_e``
registers                 byte offsets ``REG_*`` and ``CH_*``, ``CH_BASE``,
                          ``CH_STRIDE``; field structs ``ctrl_t``,
                          ``ch_ctrl_t``, ``aq_ctrl_t``, ``db_delay_t``,
                          ``tz_sel_t``, ``soc_ctrl_t``; STATUS bit
                          positions
configuration             ``pwm_cfg_t``, ``PWM_CFG_DEFAULT``
events                    ``tb_evt_t`` (entry, zero, period),
                          ``cmp_evt_t`` (CAU, CAD, CBU, CBD)
========================= =================================================

Unit interfaces
===============

==================== ===================================================================
unit                 ports (besides clk_i, rst_ni)
==================== ===================================================================
pwm_timebase         in: en, mode, lock, prd_imm, phsen, phsdir, synco_sel, prescale,
                     phase, prd_we, prd_wdata (the merged write), sync_async_i (the raw
                     pin, synchronized inside), swsync_i (the CMD write decode,
                     registered inside: high in c gives ``sync_evt`` in c + 1),
                     cmpb0_evt_i; out: cnt, dir, prd (active), prd_shadow, evt
                     (``tb_evt_t``), sync_o
pwm_compare          in: shadow_a_we, shadow_a_wdata, shadow_b_we, shadow_b_wdata,
                     loada, loadb, lock, cnt, dir, tb_evt; out: cmpa, cmpb (active),
                     shadow_a, shadow_b, evt (``cmp_evt_t``)
pwm_action           in: zero, period, cmp_evt, aq_a, aq_b (``aq_ctrl_t``); out: aq_a,
                     aq_b
pwm_deadband         in: aq_a, aq_b, db_dual, db_inv, db_src, red, fed; out: db_hi, db_lo
pwm_trip             parameter NUM_TRIP; in: trip_async_i (raw pins, synchronized
                     inside), ost_en, cbc_en, filt, frc_ost, frc_cbc, clr_ost, zero;
                     out: trip (comb.), ost, cbc, cbc_set (comb.), sync (``s``), hit
                     (comb.)
pwm_interlock        parameter MIN_DEAD; in: req_hi_i, req_lo_i; out: hi_o, lo_o,
                     suppress_o (comb.)
pwm_event            in: soc_val, soc_dir, soc_n, soc_we (any write to the SOC
                     register), cnt, dir, entry; out: soc_o (registered), fire_o
                     (comb., the cycle before the pulse, for the status bit)
pwm_regs             parameters CFG, reg_req_t, reg_rsp_t; in: the bus request, the
                     units' readback and status sources; out: the bus response, every
                     configuration field, write strobes and merged write data of the
                     shadows, command pulses, irq_o
==================== ===================================================================

``pwm_interlock`` stands alone: its rule uses only its inputs, its own
registers and ``MIN_DEAD``, so it can be proved on its own for any
request sequence.

Timing
======

One clock, ``clk_i``, 2,500 ps. I/O budget per port class (in the SDC,
``flow/pwm/constraint.sdc``), each with a maximum delay (setup side) and a
minimum (hold side):

============================ ============ =========== ========================================
port class                   max (setup)  min (hold)  what the figures stand for
============================ ============ =========== ========================================
``reg_req_i``                input delay  input delay a registered neighbour on the same
                             1,000 ps     0 ps        clock. Max: its clock-to-output and the
                             (40%)                    wiring. Min: its fastest
                                                      clock-to-output plus wiring, taken as
                                                      0 ps
``reg_rsp_o``, ``sync_o``,   output delay output      a neighbour's setup and the wiring
``soc_o``, ``irq_o``         1,000 ps     delay 0 ps  (max), minus its hold, taken as 0 ps
                             (40%)                    (min); every one is a flop
``pwm_hi_o``, ``pwm_lo_o``   output delay output      the same for a gate driver, from the
                             1,000 ps     delay 0 ps  clock through the output register and
                             (40%)                    the trip gate
``trip_i``, ``sync_i``       input delay  input delay asynchronous: the bus pins' delays (an
                             1,000 ps     0 ps        edge may come at any time, the clock
                             (40%)                    edge included), so no port is left
                                                      without both; their paths into flops
                                                      are false paths (the synchronizers'
                                                      first flops resolve them)
``trip_i`` to ``pwm_*_o``    max delay    the pins'   the asynchronous trip gate, a deliberate
                             3,000 ps,    0 ps        combinational pin-to-pin path, bounded
                             clock                    unclocked so the gate is short: STA
                             latency                  adds the trip pins' 1,000 ps input
                             ignored                  delay to the arrival and subtracts the
                                                      PWM pins' 1,000 ps output delay from
                                                      the bound, so the SDC writes the two
                                                      budgets plus the 1,000 ps pin-to-pin
                                                      bound
``rst_ni``                   false path               it reaches only the reset
                                                      synchronizer's clear pins; its release
                                                      is re-timed there
============================ ============ =========== ========================================

``rst_ni`` carries the synchronous inputs' maximum and minimum delays as
well, so no port is left without them; the false path leaves no check
that reads them.

Hold is checked at every timed port path against those minimums: an
input may change right at the clock edge, so the bus input paths must
hold off the block's own clock insertion delay at the capturing flops
(the flow's hold repair sees those paths), and an output may not change
before the clock edge at its pin. The trip and sync pins have no timed
path into a flop; on the trip gate the hold check is the gate's own
delay against the two 0 ps minimums. The pre-placement figures below
were taken before the minimums were set, when the one delay per port
applied to hold as well (every port hold check then started about
1,000 ps positive), so their hold slacks come from paths inside the
block, not from the ports; the routed figures are from a layout with the
minimums.

Pre-placement timing at the slow corner (WC), default CFG (3 channels, 2
trip inputs), from ``make timing-pwm`` (the stock OpenROAD flow through
floorplan, then the ten worst setup paths on data pins; the reset net is
unbuffered before placement):

======================================================= =============================
figure                                                  value
======================================================= =============================
worst setup slack at WC, data pins                      +759.1 ps (1,707.0 ps arrival)
ten worst paths                                         ``reg_req_i`` to the active
                                                        compare registers (the
                                                        immediate-mode write path),
                                                        +759.1 to +787.1 ps
every check: WC setup (worst: reset recovery)           +260.0 ps
every check: BC hold                                    +30.8 ps
======================================================= =============================

Routed (``make pnr-pwm``, through detailed route and the flow's final
report, both corners with extracted parasitics, a minimum and a maximum
delay on every port): 5,992 cells, 725.4 um2, 49.9% utilisation; every
one of 5,648 nets routed with 0 router DRC violations; worst setup slack
+589.0 ps at WC and +910.3 ps at BC, worst hold slack +36.8 ps at WC and
+8.3 ps at BC, TNS 0. The port paths, reported apart: input ports to
flops, worst hold slack +36.8 ps at WC and +8.3 ps at BC (``reg_req_i``
bits; 546 flop pins), the block's worst hold paths, which the flow's
hold repair now sees; flops to output ports +253.8 ps at WC and
+125.0 ps at BC (44 of 44 output ports).

The asynchronous trip gate, routed (``make pnr-pwm``, which reads the
bound from the flow's SDC and times every trip pin to PWM pin path with
the extracted parasitics): worst 195.0 ps at WC and 90.0 ps at BC, pin to
pin, against its 1,000 ps bound (Verification, Asynchronous trip gate).
Before placement a hand run of the stock flow had measured 91.98 ps at
WC; the routed path adds buffers and wire delay.
