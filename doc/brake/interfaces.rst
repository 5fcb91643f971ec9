==========
Interfaces
==========

Types, constants and helpers come from ``brake_pkg`` and ``cmn_pkg``;
modules name them with the package prefix and import nothing. Every
sequential unit has ``clk_i`` (rising edge) and ``rst_ni`` (active low,
asserted asynchronously); inside the block ``rst_ni`` is the output of the
reset synchronizer.

Top level: brake
================

Parameters
----------

========== ============================ ==========================================
parameter  default                      meaning
========== ============================ ==========================================
CFG        brake_pkg::BRAKE_CFG_DEFAULT ``brake_pkg::brake_cfg_t``, below
reg_req_t  cmn_pkg::reg_req_t           type of ``reg_req_i``
reg_rsp_t  cmn_pkg::reg_rsp_t           type of ``reg_rsp_o``
========== ============================ ==========================================

A replacement bus type keeps the fields the RTL reads and writes, with the
same names and widths: valid, write, addr (12), wdata (32), wstrb (4);
valid, rdata (32), error.

Ports
-----

=========== === ========= ==== ==================================================
port        dir type      bits meaning
=========== === ========= ==== ==================================================
clk_i       in  logic     1    the one clock (400 MHz)
rst_ni      in  logic     1    reset, active low, asserted asynchronously
reg_req_i   in  reg_req_t 50   register bus request
reg_rsp_o   out reg_rsp_t 34   register bus response, registered
cmd_a_i     in  logic     1    command of source A: 1 release, 0 engage;
                               asynchronous
cmd_b_i     in  logic     1    command of source B, independent of A; as cmd_a_i
hb_i        in  logic     1    heartbeat from the controller, toggling;
                               asynchronous
fb_a_i      in  logic     1    feedback of the high-side switch: 1 conducting;
                               asynchronous; an open wire must read 0 (pull-down)
fb_b_i      in  logic     1    feedback of the low-side switch; as fb_a_i
sw_a_o      out logic     1    high-side switch (channel A): 1 on; a flop
sw_b_o      out logic     1    low-side switch (channel B): 1 on; a flop
fault_o     out logic     1    fault latched: OR of the two latch flops
irq_o       out logic     1    interrupt, OR of STATUS and IRQ_EN, registered
=========== === ========= ==== ==================================================

The coil is energized when ``sw_a_o`` and ``sw_b_o`` are both 1; the brake
is then released. Both switch outputs are 0 during reset and
``fault_o`` is 1. Source A and source B should be independent (for
example two echo-check output bits on different ports).

Configuration struct brake_cfg_t
================================

Every field is ``int unsigned``. For each timing register the struct
gives its reset value, floor and ceiling; a write is clamped into
[floor, ceiling], so software cannot set a value outside them. The
defaults are small so that simulation reaches every phase quickly; a
product sets CFG for its coil, switches and controller.

=============== ========= ====================================================
field           default   meaning
=============== ========= ====================================================
cmd_filt        4         command filter length ``F_c``, 1 to 15
fb_filt         2         feedback filter length ``F_f``, 1 to 15
disc_min        1         DISC_TIME floor
disc_max        4,096     DISC_TIME ceiling (the longest tolerated discrepancy)
disc_reset      64        DISC_TIME reset value
settle_min      4         SETTLE_TIME floor, at least ``F_f`` + 2
settle_max      100       SETTLE_TIME ceiling
settle_reset    32
pullin_min      128       PULLIN_TIME floor, above ``settle_max``
pullin_max      2^24      PULLIN_TIME ceiling (coil heating)
pullin_reset    256
step_min        16        HOLD_STEP floor (clocks per chop step)
step_max        65,535    HOLD_STEP ceiling
step_reset      16
duty_min        8         HOLD_DUTY floor, steps of 32 (25%)
duty_max        24        HOLD_DUTY ceiling (75%), at most 31
duty_reset      16        (50%)
tp_period_min   1,024     TP_PERIOD floor
tp_period_max   2^24      TP_PERIOD ceiling (the stuck-on detection time)
tp_period_reset 2,048
tp_width_min    2         TP_WIDTH floor, at least ``F_f``
tp_width_max    64        TP_WIDTH ceiling: below the coil's response
tp_width_reset  8
hb_min          16        HB_TIMEOUT floor
hb_max          2^24      HB_TIMEOUT ceiling
hb_reset        4,096
=============== ========= ====================================================

Rules (``brake_pkg::brake_cfg_ok``, checked at elaboration by a
generate-time ``$fatal`` in ``brake_regs`` that every tool runs,
synthesis and the flow included, so a CFG that breaks them is refused): every floor is at least 1 and at most its reset value,
every reset value at most its ceiling, every ceiling fits its register
(``TIME_W`` = 28 bits; HOLD_STEP 16 bits; HOLD_DUTY at most 31); and

- ``settle_min >= fb_filt + 2``: the feedback path inside the block takes
  2 + ``F_f`` cycles;
- ``tp_width_min >= fb_filt``: a test pulse passes the feedback filter;
- ``pullin_min > settle_max``: the feedback of a turn-on is compared in
  every cycle from the settle time on, before the chop starts;
- ``min(duty_min, 32 - duty_max) * step_min > settle_max``: every chop
  interval is longer than any settle time, so each ends in a compared
  stable point;
- ``(tp_period_min >> 2) >= tp_width_max + settle_max + 2``: a pulse and
  its feedback fit in its check window.

Package brake_pkg
=================

========================= =================================================
item                      content
========================= =================================================
widths                    ``TIME_W`` 28, ``STEP_W`` 16, ``DUTY_W`` 6,
                          ``CHOP_STEPS`` 32, ``PHASE_W`` 5, ``FILT_W`` 4,
                          ``SYNC_STAGES`` 2, ``NUM_CH`` 2, ``CH_A`` 0,
                          ``CH_B`` 1; types ``time_t``, ``step_t``,
                          ``duty_t``, ``phase_t``, ``filt_t``
states                    ``seq_state_e``: SEQ_OFF 0, SEQ_PULLIN 1, SEQ_HOLD 2
cause record              ``cause_t`` (10 bits, below), ``CAUSE_RESET``
timing set                ``timing_t``: disc, settle, pullin, hold_step,
                          hold_duty, tp_period, tp_width (one per channel)
registers                 byte offsets ``REG_*``, ``ID_VALUE``,
                          ``CLEAR_KEY`` = 0x5AFE_B4A7, ``CTRL_LOCK``,
                          ``STATE_*`` bit positions, write masks
configuration             ``brake_cfg_t``, ``BRAKE_CFG_DEFAULT``,
                          ``brake_cfg_ok()``, ``clamp_time()``,
                          ``timing_reset()``
========================= =================================================

Cause record ``cause_t`` (packed, bit 0 first); the same layout is used by
CAUSE, STATUS and IRQ_EN:

=== ====== ===============================================================
bit name   detection
=== ====== ===============================================================
0   por    reset (set by reset only; never a detection)
1   disc_a discrepancy longer than DISC_TIME in channel A's view
2   disc_b the same in channel B's view
3   rb_a   readback mismatch of the high-side switch
4   rb_b   readback mismatch of the low-side switch
5   tp_a   test pulse of the high side: its feedback did not fall
6   tp_b   test pulse of the low side: its feedback did not fall
7   hb     heartbeat: no toggle for longer than HB_TIMEOUT
8   cfg    the two channels' copies of the timing registers differ
9   latch  the two fault latches differ
=== ====== ===============================================================

Unit interfaces
===============

Exact behaviour of each unit: Architecture, timing rules (numbers in
brackets). "Comb." marks a combinational output of the unit's registers
and inputs; every other output is a register.

brake_filter (rule 2)
---------------------

========== === ========= ==================================================
port       dir bits      meaning
========== === ========= ==================================================
sample_i   in  1         synchronized pin
level_o    out 1         filtered level (register ``level``), reset 0
========== === ========= ==================================================

Parameter ``LEN`` (1 to 15; a generate-time ``$fatal`` refuses any other
length in every tool). Register ``run`` (``filt_t``).

brake_cmd_in (rules 1 to 4)
---------------------------

============== === ====== ================================================
port           dir bits   meaning
============== === ====== ================================================
cmd_i          in  2      raw command pins: bit 0 ``cmd_a_i``, bit 1
                          ``cmd_b_i``
disc_time_i    in  28     DISC_TIME of this channel's copy
cmd_o          out 2      this channel's view (filtered), bit 0 command A
release_o      out 1      comb.: both commands at release
engage_o       out 1      comb.: both commands at engage
disc_fault_o   out 1      comb.: discrepancy detection of this cycle
============== === ====== ================================================

Parameter ``CFG`` (uses ``cmd_filt``). Two ``cmn_sync`` and two
``brake_filter`` of its own, register ``dcnt``.

brake_seq (rule 5)
------------------

============== === ====== ================================================
port           dir bits   meaning
============== === ====== ================================================
release_i      in  1      ``release_X`` of this channel's view
kill_i         in  1      ``latch_X or det_any``: forces OFF
tp_i           in  1      this switch's test pulse (comb. from brake_tpulse)
pullin_i       in  28     PULLIN_TIME, this channel's copy
hold_step_i    in  16     HOLD_STEP, this channel's copy
hold_duty_i    in  6      HOLD_DUTY, this channel's copy
sw_o           out 1      the switch output register ``sw``
chop_o         out 1      register ``chop``: this cycle's switch value comes
                          from the hold chop
stable_o       out 1      register ``stable``: last cycle of a chop interval
run_o          out 1      comb.: state is PULLIN or HOLD
state_o        out 2      ``seq_state_e``, register ``state``
============== === ====== ================================================

Parameter ``CHOP``: 0 for channel A (full on in the hold), 1 for B.

brake_readback (rules 1, 2, 10)
-------------------------------

============== === ====== ================================================
port           dir bits   meaning
============== === ====== ================================================
fb_i           in  1      raw feedback pin
sw_i           in  1      this channel's switch output
chop_i         in  1      the sequencer's ``chop``
stable_i       in  1      the sequencer's ``stable``
settle_i       in  28     SETTLE_TIME, this channel's copy
fb_o           out 1      filtered feedback (the filter's register)
fault_o        out 1      comb.: ``rb_fault`` of this cycle
============== === ====== ================================================

Parameter ``CFG`` (uses ``fb_filt``). Registers ``sw_d``, ``age``.

brake_tpulse (rule 11)
----------------------

============== === ====== ================================================
port           dir bits   meaning
============== === ====== ================================================
run_i          in  1      the sequencer's ``run``
fb_i           in  1      filtered feedback of this switch
period_i       in  28     TP_PERIOD, this channel's copy
width_i        in  28     TP_WIDTH, this channel's copy
pulse_o        out 1      comb.: ``tp_X``, the switch is to be off next cycle
fault_o        out 1      comb.: ``tp_fault`` of this cycle
============== === ====== ================================================

Parameter ``SLOT``: 0 for channel A (start Q, check H - 1), 1 for B
(start Q + H, check T - 1). Registers ``tcnt``, ``pend``, ``fell``.

brake_heartbeat (rules 1, 12)
-----------------------------

============== === ====== ================================================
port           dir bits   meaning
============== === ====== ================================================
hb_i           in  1      raw heartbeat pin
timeout_i      in  28     HB_TIMEOUT
hb_o           out 1      synchronized heartbeat ``hs``
fault_o        out 1      comb.: ``hb_fault`` of this cycle
============== === ====== ================================================

brake_fault (rules 13 to 15)
----------------------------

============== === ========= =============================================
port           dir bits      meaning
============== === ========= =============================================
det_i          in  cause_t   detections of this cycle; its ``por`` and
                             ``latch`` bits are ignored
clear_i        in  1         the accepted keyed clear of this cycle
engage_i       in  2         ``engage_X`` of each channel's view (bit 0 A)
kill_o         out 2         comb.: ``latch_X or det_any`` (bit 0 A)
latch_o        out 2         the two latch registers, reset 1
det_o          out cause_t   comb.: ``det_i`` with ``latch`` = latch_a !=
                             latch_b and ``por`` = 0
cause_o        out cause_t   register CAUSE, reset ``CAUSE_RESET``
============== === ========= =============================================

brake_regs (Registers page)
---------------------------

================ === ========== ============================================
port             dir bits       meaning
================ === ========== ============================================
req_i            in  reg_req_t  bus request
rsp_o            out reg_rsp_t  bus response, registered
engage_i         in  2          ``engage_X`` of each view, for the clear
det_i            in  cause_t    ``det_o`` of brake_fault (STATUS sets)
cause_i          in  cause_t    CAUSE, for reading
state_i          in  16         the STATE word, for reading; bit 15 is
                                ignored (LOCK is filled in here)
timing_a_o       out timing_t   channel A's copy
timing_b_o       out timing_t   channel B's copy
hb_timeout_o     out 28         HB_TIMEOUT
cfg_mismatch_o   out 1          comb.: the two copies differ
clear_o          out 1          comb.: accepted keyed clear (rule 14)
irq_o            out 1          interrupt register
================ === ========== ============================================

Parameters ``CFG``, ``reg_req_t``, ``reg_rsp_t``.

Timing
======

One clock, ``clk_i``, 2,500 ps. I/O budget per port class (in the SDC,
``flow/brake/constraint.sdc``), each with a maximum delay (setup side) and
a minimum (hold side):

================================ ============ =========== ====================================
port class                       max (setup)  min (hold)  what the figures stand for
================================ ============ =========== ====================================
``reg_req_i``                    input delay  input delay a registered neighbour on the same
                                 1,000 ps     0 ps        clock. Max: its clock-to-output and
                                 (40%)                    the wiring. Min: its fastest
                                                          clock-to-output plus wiring, taken
                                                          as 0 ps
``reg_rsp_o``, ``irq_o``,        output delay output      a neighbour's or gate driver's setup
``sw_a_o``, ``sw_b_o``,          1,000 ps     delay 0 ps  and the wiring (max), minus its
``fault_o``                      (40%)                    hold, taken as 0 ps (min); the
                                                          switches and the response are
                                                          flops, ``fault_o`` is one OR gate
                                                          after two flops
``cmd_*_i``, ``fb_*_i``,         input delay  input delay asynchronous: the bus pins' delays
``hb_i``                         1,000 ps     0 ps        (an edge may come at any time, the
                                 (40%)                    clock edge included), so no port is
                                                          left without both; their paths into
                                                          flops are false paths (the
                                                          synchronizers' first flops resolve
                                                          them)
``rst_ni``                       false path               it reaches only the reset
                                                          synchronizer's clear pins; its
                                                          release is re-timed there
================================ ============ =========== ====================================

``rst_ni`` carries the synchronous inputs' maximum and minimum delays as
well, so no port is left without them; the false path leaves no check
that reads them.

Hold is checked at every timed port path against those minimums: a bus
input may change right at the clock edge, so the input paths must hold
off the block's own clock insertion delay at the capturing flops (the
flow's hold repair sees those paths), and an output may not change
before the clock edge at its pin. The asynchronous pins reach only their
synchronizers' first flops, so no timed path starts at them. The figures
below give the hold of the port paths apart.

Pre-placement timing at the slow corner (WC), default CFG, from ``make
timing-brake`` (the stock OpenROAD flow through floorplan, then the ten
worst setup paths on data pins; the reset net is unbuffered before
placement):

======================================================= =============================
figure                                                  value
======================================================= =============================
worst setup slack at WC, data pins                      +803.4 ps (1,663.0 ps arrival)
ten worst paths                                         ``reg_req_i`` to the timing
                                                        copies (decode, strobe merge,
                                                        clamp), +803.4 to +819.9 ps
every check: WC setup                                   +101.9 ps
every check: BC hold                                    -10.0 ps, a port path (below)
hold, input ports to flops (ideal clocks)               -18.9 ps at WC, -10.0 ps at BC,
                                                        TNS the same: one flop pin,
                                                        ``reg_req_i[49]`` to the bus
                                                        response's ``rsp_valid_q``
hold, flops to output ports (ideal clocks)              +80.3 ps at WC, +38.5 ps at BC
                                                        (``irq_o``); 35 of 38 outputs
                                                        timed, the other 3 are tied-low
                                                        read-data bits
port delays                                             a minimum and a maximum on
                                                        every port, ``rst_ni``
                                                        included (its false path
                                                        leaves them unused)
cells after synthesis                                   6,529, of them 751 flops
======================================================= =============================

Before the clock tree the clocks are ideal: the negative hold is a bus
pin that changes at the clock edge and reaches its flop sooner than the
flop's hold time. The stock flow repairs hold after building the clock
tree, a step not yet run for brake, so the figure says only that the
repair has work to do: ``make timing-brake`` fails on negative setup
slack or a port without both delays, not on hold.

Not yet run: placement, clock tree, routing and sign-off at both corners.
The flow's synthesized netlist (``1_2_yosys.v``) keeps every per-channel
twin: its 751 flops equal the generic synthesis's 751 (``make elab``,
``elab-redundancy-brake``); by name it holds both views' four command
synchronizers (two flops each), filters, discrepancy counters (28 each),
both sequencers' state (2), pull-in counters (28) and switches, both
readback ages and test-pulse timers (28 each) and both latches. Of the
timing copies 158 + 158 flops carry their names and 8 more (bits 62 to
65 of each copy, HOLD_STEP bits 3 to 0, by the missing indices) are
unnamed in that netlist: 324 in all, as in the RTL. The netlist is counted by hand after ``make
timing-brake``; no make target checks it.
