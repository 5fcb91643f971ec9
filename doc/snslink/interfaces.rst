==========
Interfaces
==========

Types, constants and helpers come from ``snslink_pkg`` and ``cmn_pkg``;
modules name them with the package prefix and import nothing. Every
sequential unit has ``clk_i`` (rising edge) and ``rst_ni`` (the block
reset, active low, asserted asynchronously); the unit tables leave them
out. An output marked "comb." is combinational from the unit's inputs
and registers; every other output is a register.

Top level: snslink
==================

Parameters
----------

========== ================================ ========================================
parameter  default                          meaning
========== ================================ ========================================
CFG        snslink_pkg::SNSLINK_CFG_DEFAULT ``snslink_pkg::snslink_cfg_t`` (below)
reg_req_t  cmn_pkg::reg_req_t               type of ``reg_req_i``
reg_rsp_t  cmn_pkg::reg_rsp_t               type of ``reg_rsp_o``
========== ================================ ========================================

A replacement request or response type keeps the fields the RTL uses,
with the same names and widths: valid, write, addr (12), wdata (32),
wstrb (4); valid, rdata (32), error.

Ports
-----

============ === ===================== ===== ==============================================
port         dir type                  bits  meaning
============ === ===================== ===== ==============================================
clk_i        in  logic                 1     the clock, 400 MHz
rst_ni       in  logic                 1     reset, active low, asserted asynchronously
reg_req_i    in  reg_req_t             50    register bus request
reg_rsp_o    out reg_rsp_t             34    register bus response, a register
sck_o        out logic                 1     SPI clock, a register; idles at CPOL
cs_no        out logic                 1     chip select, active low, a register
mosi_o       out logic                 1     master out, a register; 0 outside frames
miso_i       in  logic                 1     master in, asynchronous (``cmn_sync``)
trig_i       in  logic                 1     external trigger, rising edge,
                                             asynchronous (``cmn_sync``)
irq_o        out logic                 1     OR of STATUS AND IRQ_EN, a register
link_fault_o out logic                 1     sticky link fault, a register
res_valid_o  out logic                 1     one-cycle strobe: ``res_o`` holds a new
                                             frame result, a register
res_o        out snslink_pkg::result_t 103   latest frame result, registers; holds
                                             until the next result
============ === ===================== ===== ==============================================

``result_t`` (packed, most significant first): ``count`` (16, the frame
number, first frame 1), ``data`` (64, the frame word right-aligned, 0 on
timeout), ``crc`` (16, the computed CRC of the covered bits, upper bits
0), ``flags`` (``res_flags_t``, 7 bits: ``sens_warn``, ``sens_err``,
``stuck_lo``, ``stuck_hi``, ``timeout``, ``crc_err``, ``ok``; ``ok`` is
bit 0). Logic beside the block takes ``res_o`` in the cycle of
``res_valid_o`` or any later cycle before the next strobe; a result is
good when ``flags.ok`` is 1. ``res_o`` holds its last value when polling
stops (``CTRL.EN`` cleared, every trigger missed): the block has no
freshness limit of its own, so logic that acts on ``res_o`` watches the
time since the last ``res_valid_o`` itself.

Reset
-----

``rst_ni`` low resets every flop at once; ``cmn_rst_sync`` releases the
block reset after two rising edges that see ``rst_ni`` high, and the
third such edge is the first to sample the bus and the pins. During reset
``cs_no`` is 1, ``sck_o``, ``mosi_o``, ``irq_o``, ``link_fault_o``,
``res_valid_o``, ``reg_rsp_o.valid`` and ``res_o`` are 0; a request
presented during reset or in the release edges gets no response. The
synchronizers reset to 0.

Configuration struct
====================

``snslink_pkg::snslink_cfg_t``, packed, most significant field first,
every field ``int unsigned``:

============== ======= ============================================================
field          default meaning
============== ======= ============================================================
sck_div_min    0       the lowest ``SCK.SCK_DIV`` software can set (the slowest
                       sensor's SCK limit, a safety floor); 0 to 255; a write below
                       it is stored as it
sck_div_reset  8       ``SCK.SCK_DIV`` after reset (H = 10, SCK = 20 MHz); stored as
                       at least ``sck_div_min``
err_thr_max    16      the highest ``ERR_THR`` software can set (a ceiling: the link
                       fault cannot be put off further); 1 to 255
err_thr_reset  3       ``ERR_THR`` after reset; 1 to ``err_thr_max``
============== ======= ============================================================

``snslink_regs`` checks the ranges at elaboration (simulation only).

Package snslink_pkg
===================

================== ======= ==========================================================
constant           value   meaning
================== ======= ==========================================================
DATA_W             64      frame word
RX_LEN_MIN, _MAX   8, 64   data bits of a frame
LEN_W, POS_W       7, 6    a length (0 to 64), a position in the frame word
TX_LEN_MAX         32      command word bits
TX_LEN_W           6       FRAME.TX_LEN
CRC_MIN_W,         3, 16   CRC width range
CRC_MAX_W
CRC_WIDTH_W        5       CRC_CFG.WIDTH
DIV_W, HALF_W      8, 9    SCK_DIV, the half period H
CS_W               8       SETUP, HOLD, GAP
TMO_W              8       START_TMO
COMP_W, COMP_MAX   5, 31   FRAME.COMP
PER_W              9       periods of a frame (up to 320)
TMR_W              24      periodic timer, PERIOD
FCNT_W             16      frame counter
MISS_W             16      MISS_CNT
ERR_CNT_W          8       consecutive-error counter, ERR_THR
SYNC_STAGES        2       synchronizer depth of ``miso_i`` and ``trig_i``
REG_* offsets      0x000.. byte offsets of the map (Registers), ``REG_<register>``
ST_* bits          0 .. 8  STATUS and IRQ_EN bit positions
================== ======= ==========================================================

Types: ``trig_src_e`` (TRIG_SW, TRIG_PERIODIC, TRIG_EXTERNAL,
TRIG_SW_SPARE); register structs ``ctrl_t``, ``format_t``, ``sck_t``,
``cs_timing_t``, ``frame_fmt_t``, ``crc_cfg_t`` (also the layout of
TXCRC_CFG, whose CRC_POS and CRC_SKIP are reserved), laid out as on the
Registers page; ``crc_par_t`` {width, poly, init, xorout, refout} (one
CRC definition, as on the Architecture page); ``res_flags_t``,
``frame_res_t`` {data, crc, flags} (a verdict), ``result_t`` {count,
data, crc, flags}; ``snslink_cfg_t`` and ``SNSLINK_CFG_DEFAULT``; the
reset values ``RX_LEN_RESET``, ``CRC_*_RESET``, ``TXCRC_*_RESET``.
Helpers (the register clamps): ``clamp_rx_len``, ``clamp_tx_len``,
``clamp_crc_width``, ``clamp_div``, ``clamp_thr``.

Units
=====

snslink_timing (timing generator and frame sequencer)
-----------------------------------------------------

============= === ====== ================================================================
port          dir bits   meaning
============= === ====== ================================================================
start_i       in  1      accept: start a frame (acted on only in a cycle with ready_o)
cpol_i        in  1      FORMAT.CPOL
cpha_i        in  1      FORMAT.CPHA
sck_div_i     in  8      SCK.SCK_DIV (H = value + 2)
setup_i       in  8      CS_TIME.SETUP (SU = value + 1)
hold_i        in  8      CS_TIME.HOLD (HO = value + 1)
gap_i         in  8      CS_TIME.GAP (GP = value + 1)
periods_i     in  9      P, read at each period decision (last LEAD cycle); at least 1
sck_o         out 1      SCK (the pin flop)
cs_no         out 1      CS, active low (the pin flop)
sample_o      out 1      1 in cycle S_j: SCK shows the sample edge of a period
tx_next_o     out 1      comb.: the MOSI flop takes the next slot at the end of this cycle
tx_clear_o    out 1      comb.: MOSI goes 0 at the end of this cycle (the end of the
                         last slot)
ready_o       out 1      comb.: IDLE, or the last GAP cycle
============= === ====== ================================================================

The inputs must hold from the start to the end of the frame (the register
lock sees to it). ``tx_next_o``: CPHA = 0 in the last LEAD cycle of every
period but the last; CPHA = 1 in the last TRAIL cycle of every period
but the last, which has no TRAIL (before the next leading edge): P - 1
strobes in both modes. ``tx_clear_o``: CPHA = 0 in the last LEAD
cycle of the last period; CPHA = 1 in the last HOLD cycle. ``sample_o``
is 1 in the first LEAD cycle of a period (CPHA = 0) or in the first cycle
after its trailing edge (CPHA = 1: the first TRAIL or, for the last
period, the first HOLD cycle).

snslink_crc (bit-serial CRC)
----------------------------

============= === ====== ================================================================
port          dir bits   meaning
============= === ====== ================================================================
load_i        in  1      load INIT at the end of this cycle (with bit_valid_i: the bit
                         is the first of a new message)
bit_valid_i   in  1      a message bit in this cycle
bit_i         in  1      the bit
par_i         in  54     ``crc_par_t``: width (3 to 16), poly, init, xorout, refout
crc_next_o    out 16     comb.: final value of the message including this cycle's bit
                         (of ``reg'``); in a cycle with no bit and no load, the final
                         value of the message so far
============= === ====== ================================================================

The register itself is not a port: a bench or proof sees it through
``crc_next_o`` in any cycle without a bit (a load alone shows the final
value of the empty message).

``par_i`` may change between messages; with a width outside 3 to 16 the
outputs are not specified (the registers clamp the width).

snslink_check (validity checks)
-------------------------------

============= === ====== ================================================================
port          dir bits   meaning
============= === ====== ================================================================
start_i       in  1      accept: clear the frame word, the CRC field and the stuck
                         flags at the end of this cycle
bit_valid_i   in  1      a data bit in this cycle
bit_i         in  1      the bit
idx_i         in  7      its data-bit index i (0 first), position ``N - 1 - i``
last_i        in  1      the frame's last sample is presented in this cycle (c_L)
timeout_i     in  1      with last_i: the frame timed out
rx_len_i      in  7      N
crc_en_i      in  1      FORMAT.CRC_EN
crc_width_i   in  5      W
field_lsb_i   in  1      CRC_CFG.FIELD_LSB
crc_pos_i     in  6      CRC_CFG.CRC_POS
crc_skip_i    in  6      CRC_CFG.CRC_SKIP
crc_next_i    in  16     the receive CRC unit's ``crc_next_o``
stuck_en_i    in  1      FORMAT.STUCK_EN
err_pol_i     in  1      FORMAT.ERR_POL
warn_pol_i    in  1      FORMAT.WARN_POL
err_mask_i    in  64     ERR_MASK_HI, ERR_MASK_LO
warn_mask_i   in  64     WARN_MASK_HI, WARN_MASK_LO
err_thr_i     in  8      ERR_THR (1 to 255)
link_clr_i    in  1      a write of 1 to STATUS.LINK_FAULT in this cycle
crc_bit_o     out 1      comb.: this data bit is covered (feed it to the CRC unit)
verdict_o     out 1      comb.: equal to last_i; the verdict is in frame_o
frame_o       out 87     comb.: ``frame_res_t``, data, crc, flags of the frame,
                         valid with verdict_o (``data`` includes this cycle's bit)
err_cnt_o     out 8      consecutive bad frames
link_fault_o  out 1      the sticky link fault
============= === ====== ================================================================

The CRC unit is outside the check: ``crc_bit_o`` goes to its
``bit_valid_i``, ``crc_next_o`` comes back as ``crc_next_i`` (no loop:
``crc_bit_o`` does not depend on ``crc_next_i``). A unit bench may drive
``crc_next_i`` from its own CRC model.

snslink_sampler
---------------

============== === ====== ================================================================
port           dir bits   meaning
============== === ====== ================================================================
miso_i         in  1      the raw pin (synchronized inside)
start_i        in  1      accept: clear the sample count, plan P
sample_i       in  1      snslink_timing's sample_o
timing_ready_i in  1      snslink_timing's ready_o (a frame with no sample left ends)
comp_i         in  5      D
rx_len_i       in  7      N
start_en_i     in  1      FORMAT.START_EN
start_pol_i    in  1      FORMAT.START_POL
start_tmo_i    in  8      FRAME.START_TMO (WS = value + 1)
bit_valid_o    out 1      comb.: a data bit is presented
bit_o          out 1      comb.: its value
idx_o          out 7      comb.: its data-bit index
last_o         out 1      comb.: the frame's last sample is presented (c_L)
timeout_o      out 1      comb.: with last_o, no start bit was found
periods_o      out 9      P for the timing generator
rx_free_o      out 1      comb.: no last bit is still to come (or it comes in this cycle)
============== === ====== ================================================================

snslink_tx
----------

============= === ====== ================================================================
port          dir bits   meaning
============= === ====== ================================================================
load_i        in  1      accept: load the command word, present slot 0 from next cycle
next_i        in  1      snslink_timing's tx_next_o
clear_i       in  1      snslink_timing's tx_clear_o
cmd_i         in  32     TX_CMD
tx_len_i      in  6      NT
txcrc_en_i    in  1      FORMAT.TXCRC_EN
par_i         in  54     ``crc_par_t`` of the TXCRC registers
field_lsb_i   in  1      TXCRC_CFG.FIELD_LSB
mosi_o        out 1      the MOSI flop
============= === ====== ================================================================

snslink_trigger
---------------

============= === ====== ================================================================
port          dir bits   meaning
============= === ====== ================================================================
en_i          in  1      CTRL.EN
trig_src_i    in  2      CTRL.TRIG_SRC
period_i      in  24     PERIOD
start_cmd_i   in  1      a write of 1 to CMD.START in this cycle (registered inside)
trig_i        in  1      the raw pin (synchronized inside)
ready_i       in  1      the block is ready (timing ready_o and sampler rx_free_o)
accept_o      out 1      comb.: a frame starts (CS low from next cycle)
miss_o        out 1      comb.: a trigger event is ignored in this cycle
============= === ====== ================================================================

snslink_result
--------------

============= === ====== ================================================================
port          dir bits   meaning
============= === ====== ================================================================
verdict_i     in  1      snslink_check's verdict_o
frame_i       in  87     snslink_check's frame_o (``frame_res_t``)
snap_i        in  1      a read of RES_STAT in this cycle
res_valid_o   out 1      the strobe, 1 in the cycle after verdict_i
res_o         out 103    the latest result (``result_t``)
snap_data_o   out 64     the snapshot's data
snap_crc_o    out 16     the snapshot's CRC
snap_count_o  out 16     the snapshot's frame count
new_o         out 1      the latest result is not snapshot yet
============= === ====== ================================================================

snslink_regs
------------

Parameters CFG, reg_req_t, reg_rsp_t. In: the bus request, ready and
accept (for the lock), the latest result's count and flags, the
snapshot's data and CRC and ``new``, the
check's ``err_cnt`` and ``link_fault``, the verdict (status sources),
``miss``. Out: the bus response, every configuration field, the
``CMD.START`` and ``STATUS.LINK_FAULT`` write pulses, the RES_STAT read
pulse, ``irq_o``.

Timing
======

One clock, ``clk_i``, 2,500 ps. I/O budget per port class (the SDC,
``flow/snslink/constraint.sdc``), each with a maximum delay (setup side)
and a minimum (hold side):

============================== ============ =========== ======================================
port class                     max (setup)  min (hold)  what the figures stand for
============================== ============ =========== ======================================
``reg_req_i``                  input delay  input delay a registered neighbour on the same
                               1,000 ps     0 ps        clock. Max: its clock-to-output and
                               (40%)                    the wiring. Min: its fastest
                                                        clock-to-output plus wiring, taken as
                                                        0 ps
``reg_rsp_o``, ``irq_o``,      output delay output      a neighbour's setup and the wiring
``link_fault_o``,              1,000 ps     delay 0 ps  (max), minus its hold, taken as 0 ps
``res_valid_o``, ``res_o``     (40%)                    (min); every one is a flop
``sck_o``, ``cs_no``,          output delay output      the same for the sensor cable; each is
``mosi_o``                     1,000 ps     delay 0 ps  a flop driving the pin directly, so
                               (40%)                    SCK, CS and MOSI leave with the same
                                                        clock-to-output
``miso_i``, ``trig_i``         input delay  input delay asynchronous: the bus pins' delays (an
                               1,000 ps     0 ps        edge may come at any time, the clock
                               (40%)                    edge included), so no port is left
                                                        without both; the path into each
                                                        synchronizer's first flop is a false
                                                        path (the synchronizer resolves it);
                                                        the sample delay D absorbs the
                                                        board's round trip
``rst_ni``                     false path               it reaches only the reset
                                                        synchronizer's clear pins; its release
                                                        is re-timed there
============================== ============ =========== ======================================

``rst_ni`` carries the synchronous inputs' maximum and minimum delays as
well, so no port is left without them; the false path leaves no check
that reads them.

Hold is checked at every timed port path against those minimums: a bus
input may change right at the clock edge, so the input paths must hold
off the block's own clock insertion delay at the capturing flops (the
flow's hold repair sees those paths), and an output may not change
before the clock edge at its pin. ``miso_i`` and ``trig_i`` reach only
their synchronizers' first flops, so no timed path starts at them. The
figures below give the hold of the port paths apart.

Pre-placement timing at the slow corner (WC), default CFG, from ``make
timing-snslink`` (the stock OpenROAD flow through floorplan, then the ten
worst setup paths on data pins; the reset net is unbuffered before
placement):

======================================================= =============================
figure                                                  value
======================================================= =============================
worst setup slack at WC, data pins                      +504.5 ps (1,959.0 ps arrival)
worst path                                              ``reg_req_i`` to the link-fault
                                                        flop
next nine                                               ``reg_req_i`` to the error
                                                        counter, the read data and the
                                                        miss counter, +728.3 to
                                                        +799.6 ps
every check: WC setup                                   +474.7 ps
every check: BC hold                                    -10.0 ps, a port path (below)
hold, input ports to flops (ideal clocks)               -18.9 ps at WC, -10.0 ps at BC,
                                                        TNS the same: one flop pin,
                                                        ``reg_req_i[49]`` to the bus
                                                        response's ``rsp_valid_q``
hold, flops to output ports (ideal clocks)              +80.3 ps at WC, +38.5 ps at BC
                                                        (``cs_no``); all 143 outputs
                                                        timed
port delays                                             a minimum and a maximum on
                                                        every port, ``rst_ni``
                                                        included (its false path
                                                        leaves them unused)
======================================================= =============================

Before the clock tree the clocks are ideal: the negative hold is a bus
pin that changes at the clock edge and reaches its flop sooner than the
flop's hold time. The stock flow repairs hold after building the clock
tree, a step not yet run for snslink, so the figure says only that the
repair has work to do: ``make timing-snslink`` fails on negative setup
slack or a port without both delays, not on hold.

The SDC's false paths from ``miso_i`` and ``trig_i`` name the first
flop of each synchronizer; the constraint file stops the flow if
synthesis has renamed them. Not yet run: placement, clock tree, routing
and sign-off at both corners.

