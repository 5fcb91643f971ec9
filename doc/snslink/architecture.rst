============
Architecture
============

Cycle c is the clock period that ends with a rising edge. A value "in
cycle c" is a register's output during c, or a combinational function of
such outputs and of the inputs sampled at the edge that ends c. A
register "written at the end of c" shows its new value in cycle c + 1.
A pin "shows" a value from cycle c on when the flop that drives it was
written at the end of c - 1.

Names used throughout (all in clocks unless said otherwise):

========= ======================================================================
name      value
========= ======================================================================
H         SCK half period, ``SCK.SCK_DIV + 2`` (2 to 257): SCK is clk / (2 H),
          at most clk / 4
SU        CS setup, ``CS_TIME.SETUP + 1`` (1 to 256)
HO        CS hold, ``CS_TIME.HOLD + 1`` (1 to 256)
GP        inter-frame gap, ``CS_TIME.GAP + 1`` (1 to 256)
N         data bits of a frame, ``FRAME.RX_LEN`` (8 to 64)
NT        command word bits, ``FRAME.TX_LEN`` (0 to 32)
WS        start-bit window, ``FRAME.START_TMO + 1`` SCK periods (1 to 256)
D         MISO sample delay, ``FRAME.COMP`` (0 to 31)
W         receive CRC width, ``CRC_CFG.WIDTH`` (3 to 16); WT the transmit CRC's
P         SCK periods of a frame (below)
========= ======================================================================

Block diagram
=============

::

   reg_req_i ──► snslink_regs ──► reg_rsp_o, irq_o
                   │ config (locked while BUSY), CMD.START, W1C, snapshot read
                   ▼
   trig_i ─► cmn_sync ─► snslink_trigger ◄── timer (PERIOD)
                          │ accept (EN, source, ready)      miss count, TRIG_MISS
                          ▼
              ┌──── snslink_timing ─────────────────┐
              │ IDLE SETUP LEAD TRAIL HOLD GAP       ├──► sck_o, cs_no (flops)
              │ sample strobe, MOSI next / clear     │
              └──┬──────────────────────▲───────────┘
                 │ tx_next, tx_clear    │ periods (P)
                 ▼                      │
            snslink_tx ────────────────────────────────► mosi_o (flop)
            (command shifter + snslink_crc, transmit CRC)
                 sample strobe          │
                 ▼                      │
   miso_i ─► snslink_sampler (cmn_sync, delay line D, start bit, bit position)
                 │ bit, pos, last, timeout
                 ▼
            snslink_check ◄──► snslink_crc (receive CRC)
            (frame word, CRC field, stuck, sensor bits,
             consecutive errors, link fault) ──────────────► link_fault_o (flop)
                 │ verdict (in the last-bit cycle)
                 ▼
            snslink_result (latest result, frame counter, read snapshot)
                 ├──► res_valid_o, res_o (flops)
                 └──► RES_STAT, RES_DATA_LO/HI, RES_CRC (bus)

Every output pin is a flop. The only asynchronous inputs, ``miso_i``
and ``trig_i``, enter through ``cmn_sync`` and nowhere else.

Units
=====

================= ======= =======================================================
unit              copies  job
================= ======= =======================================================
snslink_pkg       package widths, register offsets and fields, CRC parameter
                          struct, result structs, CFG and its default, clamps
snslink_timing    1       timing generator and frame sequencer: the state machine
                          (IDLE, SETUP, LEAD, TRAIL, HOLD, GAP), SCK divider,
                          CPOL/CPHA, CS setup/hold/gap, period count, sample
                          strobes, MOSI launch strobes, ready
snslink_tx        1       transmit shifter of the command word and its CRC
                          (one snslink_crc), the MOSI flop
snslink_sampler   1       MISO synchronizer, sample-delay line (compensation),
                          start-bit search and timeout, the data-bit position,
                          the frame's period count, the last-bit strobe
snslink_crc       2       bit-serial CRC, width 3 to 16, any polynomial, initial
                          value, final XOR, output reflection
snslink_check     1       validity: frame word, CRC coverage and field, stuck
                          line, sensor error and warning bits, the verdict, the
                          consecutive-error counter and the link fault
snslink_trigger   1       single shot, periodic timer, external trigger
                          (synchronized, rising edge), accept, missed triggers
snslink_result    1       latest result with frame counter and valid strobe,
                          the bus read snapshot (never torn)
snslink_regs      1       bus decode, registers, clamps, lock, status (W1C),
                          interrupt, read mux, bus errors
snslink           top     wiring and the reset synchronizer
================= ======= =======================================================

A frame, end to end
===================

::

   cycle      t    F=t+1        E0=F+SU       E0+H        E1     ...  T=E(P-1)+H       T+HO       T+HO+GP-1
   accept     ▲
   cs_no  ‾‾‾‾‾‾‾‾‾‾|____________________________________________________________|‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾
   sck_o  CPOL      CPOL         ‾‾‾‾‾‾‾‾‾‾‾‾‾|___________|‾‾‾‾‾ ... ‾‾|  CPOL (idle)
                                 (CPOL = 0 drawn; leading edge to 1)
   state  IDLE      SETUP x SU   LEAD x H     TRAIL x H    LEAD  ...   HOLD x HO   GAP x GP   IDLE
   ready  1         0 ...                                                          1 in the last GAP cycle

Trigger and start
-----------------

A frame starts when its trigger is *accepted* in cycle ``t``: ``CTRL.EN``
is 1, a trigger event is present (below) and the block is *ready*. CS is
low at the pin from ``F = t + 1``.

``ready(c)`` is 1 when both hold:

- the timing generator is in IDLE, or in the last cycle of GAP;
- no frame's last bit is still to come: the previous frame's last bit
  (``c_L``, below) was presented in cycle ``c`` or earlier.

``STATE.BUSY`` is ``not ready``. Out of reset the block is ready.

SCK and CS
----------

The state machine, with a cycle counter ``cnt`` (0 in the first cycle of
each state) and a period index ``j`` (0 in the first period):

================= =============================================== ===================
state (cycles)    leaves when                                     next
================= =============================================== ===================
IDLE              a start is accepted                             SETUP, CS low
SETUP (SU)        ``cnt = SU - 1``                                LEAD, SCK to !CPOL
LEAD (H)          ``cnt = H - 1`` and ``j + 1 < P``               TRAIL, SCK to CPOL
                  ``cnt = H - 1`` and ``j + 1 >= P``              HOLD, SCK to CPOL
TRAIL (H)         ``cnt = H - 1``                                 LEAD, SCK to !CPOL,
                                                                  ``j + 1``
HOLD (HO)         ``cnt = HO - 1``                                GAP, CS high
GAP (GP)          ``cnt = GP - 1``: IDLE, or SETUP if a start is  IDLE or SETUP
                  accepted in this cycle
================= =============================================== ===================

The resulting times, exact to the clock:

- SCK idles at ``CPOL`` (outside frames and in SETUP and HOLD). Outside
  frames ``sck_o`` follows ``FORMAT.CPOL`` one cycle after the register
  (written at the end of w, the pin changes in w + 2).
- Leading edge of period j (SCK to ``not CPOL``): ``E_j = F + SU + 2 H j``.
  Trailing edge (back to ``CPOL``): ``E_j + H``.
- Last SCK edge: ``T = E_(P-1) + H``, the trailing edge of the last
  period. CS setup is SU clocks from CS low to the first SCK edge; CS hold
  is HO clocks from the last SCK edge to CS high: ``cs_no`` is 1 from
  ``T + HO``.
- Gap: CS stays high at least GP clocks; the earliest next accept is the
  last GAP cycle ``T + HO + GP - 1`` (so the next ``F`` is at least
  ``T + HO + GP``), later if the last bit is still to come.
- A frame's length in clocks, CS low: ``SU + (2 P - 1) H + HO``.

The period decision of period j is taken in its last LEAD cycle,
``E_j + H - 1``, from the period count P the sampler gives in that cycle.

Periods of a frame (P)
----------------------

- ``FORMAT.START_EN = 0``: ``P = N``. Sample j is data bit j.
- ``FORMAT.START_EN = 1``: the sampler plans ``P = WS + N`` at the
  accept and lowers it to ``P = k + 1 + N`` when it finds the start bit
  in sample k (below). A frame without start bit (timeout) has exactly
  ``WS + N`` periods.

MOSI and the command word
-------------------------

The transmit sequence is the low NT bits of ``TX_CMD``, most significant
first (``TX_CMD[NT-1]`` first), followed, when ``FORMAT.TXCRC_EN`` is 1
and NT is at least 1, by the WT bits of the command word's CRC (Transmit
CRC, below). Slot i carries bit i of the sequence, 0 past its end.

========== ========================================= =======================
mode       slot i on ``mosi_o`` from cycle           after the last slot
========== ========================================= =======================
CPHA = 0   i = 0: F (with CS low); 1 <= i <= P - 1:  0 from T (the last
           ``E_(i-1) + H`` (trailing edges)          trailing edge)
CPHA = 1   i = 0: F; 1 <= i <= P - 1: ``E_i``        0 from ``T + HO`` (CS
           (leading edges)                           high)
========== ========================================= =======================

``mosi_o`` is 0 outside frames and during reset. A sequence longer than
P is cut at P slots. ``TX_CMD`` is read in the accept cycle (a write in
that cycle applies to the next frame); it is not locked.

MISO sampling and delay compensation
------------------------------------

The *sample edge* of period j is ``S_j = E_j`` (CPHA = 0, leading edge)
or ``S_j = E_j + H`` (CPHA = 1, trailing edge).

- The bit of period j is the level of ``miso_i`` at the clock edge that
  ends cycle ``S_j + D``: D + 1 clock periods after the SCK edge left its
  flop.
- ``miso_i`` enters through ``cmn_sync`` (2 flops): its output in cycle c
  is the pin level at the edge that ends ``c - 2``.
- The sampler presents the bit of period j in cycle ``S_j + D + 2``
  (a 33-flop delay line of the sample strobe, tap D + 1). The accept
  clears the line, so strobes of an earlier frame that are still in it
  (after D was raised, or the extra periods of an out-of-range start-bit
  frame) are never taken as samples.

Choosing D: a sensor launches bit j at its launch edge ``L_j`` (CPHA = 0:
CS low for j = 0, else the trailing edge of period j - 1; CPHA = 1: the
leading edge of period j) and the bit reaches ``miso_i`` between
``d_min`` and ``d_max`` clocks later (output delay and cable, both ways).
Since ``S_j = L_j + H`` for every j past the first, the bit is sampled
right when ``d_max < H + D + 1 < 2 H + d_min``, each side with the margin
of one clock that the asynchronous sampling needs. With CPHA = 0 bit 0
is launched at the CS fall, SU clocks before its sample edge, so it also
needs ``d_max < SU + D + 1`` where d_max here includes the sensor's
CS-to-output time (often longer than its clock-to-output): SU must cover
it. The last bit must stay
on the line until it is sampled: with CPHA = 1, ``D + 1 < HO + d_min``.

Valid range: 0 to 31, every value, except in start-bit mode (next
section).

Start bit and timeout (FORMAT.START_EN = 1)
-------------------------------------------

For sensors that answer with an acknowledge and a start bit (BiSS-like):
the sampler compares every sample with the one before. Sample k is the
start bit when it is the first sample with

- ``1 <= k <= WS - 1``,
- sample k equal to ``FORMAT.START_POL`` and sample k - 1 not equal to it
  (the acknowledge before the start bit).

The N samples after it, k + 1 to k + N, are data bits 0 to N - 1; P is
lowered to ``k + 1 + N`` at the end of the cycle that presents sample k.
A line that idles at the start level is therefore never taken for a start
bit: an acknowledge must come first. Any acknowledge length works.

With ``START_TMO`` = 0 (WS = 1) no sample can be a start bit and every
frame times out; software programs at least 1 in this mode.

If no sample from 0 to WS - 1 is a start bit, the frame times out: it
keeps its planned ``WS + N`` periods, no data bit is taken, and its last
sample is sample ``WS + N - 1``.

Valid range of D in this mode: the start bit must be known before the
last period's decision, ``S_k + D + 3 <= E_(k+N) + H - 1``:

- CPHA = 0: ``D <= 2 H N + H - 4``; CPHA = 1: ``D <= 2 H N - 4``.
- Every D from 0 to 31 is in range except with H = 2 and N = 8 (then
  D <= 30 with CPHA = 0, D <= 28 with CPHA = 1).

Out of range the frame ends at the first period decision after the start
bit is known (more than ``k + 1 + N`` periods); the data bits are still
samples k + 1 to k + N. The tests stay in range.

Frame word and bit positions
----------------------------

Data bit i (i = 0 first to arrive) is stored at position
``pos = N - 1 - i`` of the 64-bit frame word ``DATA``: the frame is right
aligned, the last bit at ``DATA[0]``, ``DATA[63:N]`` are 0. Every
programmable position (CRC field, masks) is a position in ``DATA``.

The last bit ``c_L``
--------------------

The frame's last sample is sample ``P - 1`` (``WS + N - 1`` on timeout);
``c_L = S_(P-1) + D + 2`` is the cycle that presents it.

A frame whose last sample can no longer come (the timing generator is
ready again and no sample strobe is on its way) ends at once with a
timeout verdict. In operation this never happens (an assertion checks
it); only an upset of the sampler's counters leads there, and then the
block reports a bad frame instead of staying busy. Its ``crc`` is formed
from the CRC register as it stands, over the covered bits the frame took
before it ended (as for a timeout when it took none). The verdict is
formed in ``c_L`` and registered: ``res_valid_o``, ``res_o``, ``STATUS``
and ``link_fault_o`` show it in ``c_L + 1``, ``irq_o`` in ``c_L + 2``.
This is the block's "CRC verdict in the cycle after the last bit".

CRC
===

Definition
----------

The CRC of a message of bits ``m_0 .. m_(n-1)`` (in arrival order) with
width W, polynomial POLY (the W low coefficients, the x^W term implied),
initial value INIT, output reflection REFOUT and final XOR XOROUT::

  mask = 2^W - 1
  reg  = INIT & mask
  for i in 0 .. n-1:
      fb  = bit (W-1) of reg  XOR  m_i
      reg = (reg << 1) & mask
      if fb: reg = reg XOR (POLY & mask)
  crc  = (REFOUT ? reflect_W(reg) : reg) XOR (XOROUT & mask)

``reflect_W`` reverses the W low bits. Bits of POLY, INIT and XOROUT at W
and above are ignored.

Relation to the usual catalogue parameters (width, poly, init, refin,
refout, xorout) for a message of bytes: with refin = false the bytes go
on the line most significant bit first, with refin = true least
significant bit first; the register's POLY, INIT, XOROUT and REFOUT are
the catalogue's poly, init, xorout and refout. Examples:

==================== ===== ====== ====== ===== ====== ====== ==============
name                 W     POLY   INIT   refin REFOUT XOROUT line order
==================== ===== ====== ====== ===== ====== ====== ==============
CRC-3/GSM            3     0x3    0x0    false 0      0x7    MSB first
CRC-6 of BiSS        6     0x03   0x00   false 0      0x3F   MSB first
CRC-8/SMBUS          8     0x07   0x00   false 0      0x00   MSB first
CRC-16/IBM-3740      16    0x1021 0xFFFF false 0      0x0000 MSB first
(CCITT-FALSE)
CRC-16/KERMIT        16    0x1021 0x0000 true  1      0x0000 LSB first
==================== ===== ====== ====== ===== ====== ====== ==============

The CRC unit has no message-length limit; the frame limits the receive
message to at most 64 bits.

Bit-serial unit (snslink_crc)
-----------------------------

The register ``reg`` takes one step of the loop per presented bit, in
the cycle the bit is presented:

- ``load`` alone: ``reg' = INIT & mask``.
- ``load`` with a bit: ``reg' = step(INIT & mask, bit)`` (the bit is the
  message's first).
- a bit alone: ``reg' = step(reg, bit)``; neither: ``reg`` holds.

``crc_next_o`` is the final value of ``reg'``,
``(REFOUT ? reflect(reg') : reg') ^ XOROUT`` (masked): the message's
CRC including the bit presented in this cycle, and in a cycle without a
bit or load the CRC of the message so far. Bits of ``reg`` at W and above
are 0 after a load.

Receive CRC: coverage and field
-------------------------------

With ``CRC_CFG.CRC_POS = p`` the CRC field is ``DATA[p + W - 1 : p]``.
Bits of the field at position N or above are never received and read 0.

- Covered: every data bit that is not in the field, except the first
  ``CRC_CFG.CRC_SKIP`` data bits to arrive (a start-of-data bit such as
  BiSS's CDS bit). The message is the covered bits in arrival order; it
  may continue after the field (a field first or in the middle).
- The received value: ``field = DATA[p + W - 1 : p]`` read as a number if
  ``CRC_CFG.FIELD_LSB`` is 0 (the field's first bit to arrive is its most
  significant), ``reflect_W(field)`` if 1.
- The computed value is the CRC of the message with the receive
  parameters. ``crc_err = FORMAT.CRC_EN and computed != received``.
- The CRC register is loaded with INIT in the cycle after the accept
  (the frame's first bit comes later), so an accept in the last-bit cycle
  of the frame before leaves that frame's verdict its own CRC; a
  timed-out frame reports ``crc`` = the final value of INIT and no CRC
  error.

A BiSS frame (start bit, CDS ``0``, 26 position bits, error, warning,
CRC-6): ``START_EN = 1``, ``N = 1 + 26 + 2 + 6 = 35``, ``CRC_SKIP = 1``,
``CRC_POS = 0``, W = 6 with the BiSS parameters above, error mask bit 7
with ``ERR_POL = 0`` (nE, active low), warning mask bit 6 with
``WARN_POL = 0``.

Transmit CRC
------------

The command word's CRC uses its own register set (``TXCRC_*``: width WT,
POLY, INIT, XOROUT, REFOUT, FIELD_LSB) and its own snslink_crc. The
message is the NT command bits. The CRC is loaded with INIT and takes the
first command bit in the accept cycle, then each command bit as it is
presented on MOSI. Its WT bits follow the command word on MOSI, most
significant first (``FIELD_LSB`` = 0) or least significant first (1).
With NT = 0 no CRC is sent.

Validity
========

At the last bit (``c_L``) snslink_check forms the verdict of the frame:

============ ==================================================================
flag         rule
============ ==================================================================
timeout      start-bit mode and no start bit in the window (then every other
             flag is 0, ``sens_warn`` and ``stuck_lo`` included, and ``DATA``
             is 0)
crc_err      ``CRC_EN`` and the computed CRC differs from the field
stuck_hi     ``FORMAT.STUCK_EN`` and all N data bits are 1
stuck_lo     ``FORMAT.STUCK_EN`` and all N data bits are 0
sens_err     some position b < N with ``ERR_MASK[b] = 1`` and
             ``DATA[b] = FORMAT.ERR_POL``
sens_warn    the same with ``WARN_MASK`` and ``WARN_POL``; a warning is not an
             error
ok           none of timeout, crc_err, stuck_hi, stuck_lo, sens_err
============ ==================================================================

Mask bits at N and above are ignored. A frame that is not ok is *bad*.

Consecutive errors and link fault
---------------------------------

``err_cnt`` (8 bits, saturating at 255) counts consecutive bad frames;
``link`` is the sticky link-fault flop, ``link_fault_o`` and
``STATUS.LINK_FAULT``. With ``thr = ERR_THR`` (1 to ``CFG.err_thr_max``)
and ``clr`` a write of 1 to ``STATUS.LINK_FAULT`` in the cycle::

  base     = clr ? 0 : err_cnt
  err_cnt' = verdict ? (bad ? min(base + 1, 255) : 0) : base
  link'    = (link and not clr) or (verdict and bad and err_cnt' >= thr)

So a set wins over a clear in the same cycle, a clear also restarts the
count, and a good frame resets the count but never the link fault. The
block keeps polling while the link fault is set.

Triggers
========

Trigger events (any number of them in one cycle make one event):

- Single shot: a write of 1 to ``CMD.START`` in cycle c is an event in
  c + 1 (registered), in every trigger mode.
- Periodic (``CTRL.TRIG_SRC = 1``): a 24-bit timer ``tmr``. With
  ``run = CTRL.EN and TRIG_SRC = 1``::

    tick  = run and tmr >= PERIOD
    tmr'  = 0 if not run or tick, else tmr + 1

  A tick is an event. Ticks come every ``PERIOD + 1`` clocks; the first
  ``PERIOD + 1`` cycles after the write that sets ``run``. The timer is
  never restarted by a frame, so a periodic frame starts exactly one
  clock after its tick: no jitter.
- External (``TRIG_SRC = 2``): ``trig_i`` through ``cmn_sync`` (2 flops)
  and an edge flop; a rising edge is an event. The edge flop follows
  ``trig_i`` in every mode, so a level already high when TRIG_SRC becomes
  2 is no event. ``trig_i`` first sampled high at the edge that ends
  cycle c gives the event in c + 2 and CS low in c + 3.

An event in cycle c with ``CTRL.EN = 1``:

- if ``ready(c)``: accepted, CS low from c + 1;
- otherwise it is *ignored and counted*: ``STATUS.TRIG_MISS`` is set and
  ``MISS_CNT`` counts 1 (saturating at 0xFFFF). A missed trigger is never
  queued, so no frame starts late.

With ``CTRL.EN = 0`` events are dropped and not counted. Clearing EN
lets a running frame end normally.

Results
=======

snslink_result holds the *latest* result (``result_t``: frame count,
data, CRC, flags), written at the end of ``c_L`` with the verdict and the
frame count + 1 (16 bits, wrapping; the first frame after reset is 1).
``res_valid_o`` is 1 in the one cycle ``c_L + 1``; ``res_o`` is the
latest result and holds until the next one. A timed-out frame is a
result too.

Bus reads, never torn: the second buffer is the *snapshot*. A read of
``RES_STAT`` in cycle c returns the latest result's count and flags of
cycle c, and copies that result's data, CRC and count into the snapshot
at the end of c. ``RES_DATA_LO``, ``RES_DATA_HI`` and ``RES_CRC`` read
the snapshot (RES_CRC with the snapshot's count in its upper half). Reading ``RES_STAT`` first and the other
words after gives one frame's words, whatever frames end in between.
A frame result written at the end of the same cycle c goes to the latest
result only (the snapshot takes the one before). ``RES_STAT.NEW`` is 1
when the latest result has not been snapshot yet: set with every result,
cleared by a ``RES_STAT`` read (a result in the same cycle wins).

Status and interrupt
====================

``STATUS`` bits are sticky, cleared by writing 1 (a set in the same cycle
wins). At the end of ``c_L``: DONE always; OK, CRC_ERR, TIMEOUT, STUCK
(``stuck_hi`` or ``stuck_lo``), SENS_ERR, SENS_WARN from the verdict;
LINK_FAULT is the link flop itself. TRIG_MISS at the end of the cycle of
the missed event. ``irq_o' = OR (STATUS and IRQ_EN)``.

Register lock
=============

The frame registers (FORMAT, SCK, CS_TIME, FRAME, the CRC and TXCRC
registers, the masks, ERR_THR) are locked while a frame owns them: a
write in a cycle with ``BUSY = 1`` or with an accept is a bus error and
changes nothing. So every frame runs with one configuration from its
accept to its last bit. CTRL, CMD, STATUS, IRQ_EN, PERIOD, MISS_CNT and
TX_CMD are never locked.

Reset
=====

``rst_ni`` low resets every flop at once; the block's reset is released
through ``cmn_rst_sync`` two rising edges after ``rst_ni`` rises. In
reset ``cs_no`` = 1, ``sck_o`` = 0 (CPOL resets to 0), ``mosi_o``,
``irq_o``, ``link_fault_o``, ``res_valid_o`` = 0; a reset in a frame
raises CS at once (the sensor sees an aborted frame).

Latencies
=========

============================================== =====================================
from                                           to
============================================== =====================================
``CMD.START`` written in c, block ready        accept c + 1, CS low c + 2
periodic tick in c, ready                      CS low c + 1; ticks PERIOD + 1 apart
``trig_i`` first sampled high at end of c      event c + 2, CS low c + 3
accept t                                       CS low F = t + 1, first SCK edge
                                               F + SU
last SCK edge T                                CS high T + HO; next accept
                                               earliest T + HO + GP - 1
sample edge S_j                                pin sampled at end of S_j + D; bit
                                               presented S_j + D + 2
last bit presented c_L                         ``res_valid_o``, ``res_o``,
                                               ``STATUS``, ``link_fault_o`` in
                                               c_L + 1; ``irq_o`` c_L + 2
register write request in c                    register holds it in c + 1,
                                               response in c + 1
============================================== =====================================

The cycle model
===============

A cycle-accurate model evaluates, in every cycle, from the current
register values and the inputs:

1. bus decode (strobes, read data, error, lock from BUSY and accept);
2. synchronizer outputs (``miso_i``, ``trig_i``), trigger events, timer
   tick, ready, accept, missed trigger;
3. the sampler's strobe from the delay line, the presented bit, start-bit
   search, position, last bit, timeout;
4. the CRC units' next values, the check's verdict on ``c_L``;
5. the next values of every register: timing state, counter, period
   index, SCK, CS, MOSI and the transmit shifter, delay line, sampler
   counters and period count, frame word, CRC registers, consecutive-error
   counter, link fault, latest result, snapshot, status, configuration,
   ``irq_o``, bus response;

and then updates them all at once.
