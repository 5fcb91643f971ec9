============
Verification
============

The benches, the models and the sensor model are written from this
specification (Architecture, Registers, Interfaces), not from the RTL;
the RTL is only instantiated. Every expected value comes from a model or
from an independent implementation (for the CRC also the published check
values of the catalogue). Every run is self-checking on a fixed seed,
runs with the RTL's assertions on, starts from random initial state
(``--x-assign unique --x-initial unique``, ``+verilator+rand+reset+2``),
has a cycle watchdog and ends with ``TEST PASSED`` or ``TEST FAILED``; a
run that makes no check or misses a corner it was written to reach
fails. ``make test`` builds and runs the benches, ``make formal`` the
proofs.

Plan
====

::

          spec (cycle rules, CRC definition, register map, latencies)
               │
     ┌─────────┼──────────────────┬──────────────────┬────────────────────┐
     ▼         ▼                  ▼                  ▼                    ▼
  timing     crc_model          check_model       block_model          sensor model
  model      (loop over the     (frame word,      (registers, lock,    (SPI slave: every
     │       message; catalogue  field, stuck,     triggers, timing,    CPOL/CPHA, output
     │       check values)       sensor bits,      sampler, CRC, check, delay, start-bit
     │         │                 counter, link)    results, snapshot)   latency, CRC, faults)
     ▼         ▼                  ▼                  ▼                    │
  snslink_   snslink_crc        snslink_check     snslink_top ◄───────────┘
  timing     bench              bench             bench
  bench

============== ================ ======================================================
bench          unit             compared
============== ================ ======================================================
snslink_timing snslink_timing   every cycle: ``sck_o``, ``cs_no``, ``sample_o``,
                                ``tx_next_o``, ``tx_clear_o``, ``ready_o``
snslink_crc    snslink_crc      every cycle: ``crc_next_o``; at message ends: the
                                catalogue check values
snslink_check  snslink_check    every cycle: ``crc_bit_o``, ``verdict_o``; in verdict
                                cycles ``frame_o``; every cycle ``err_cnt_o``,
                                ``link_fault_o``
snslink_top    snslink          every cycle: every output pin and the bus response;
                                every frame's result and verdict timing
============== ================ ======================================================

Unit benches
============

snslink_timing
  Random SCK_DIV (weighted to 0, 1 and 255), SETUP, HOLD, GAP (0, small,
  255), CPOL, CPHA, P from 1 to 320, starts in IDLE, in the last GAP
  cycle and not (``start_i`` high when not ready must do nothing), and
  ``periods_i`` lowered in mid-frame (before and after the decision of a
  period), inputs changed only between frames.

snslink_crc
  The catalogue parameter sets (at least CRC-3/GSM, CRC-3/ROHC,
  CRC-4/G-704, CRC-5/USB, CRC-6/G-704, the BiSS CRC-6, CRC-8/SMBUS,
  CRC-16/IBM-3740, CRC-16/KERMIT, CRC-16/XMODEM) over the nine bytes
  "123456789" in the line order of their refin, each against its published
  check value; then random width 3 to 16, polynomial, initial value, final
  XOR, reflection, message lengths 0 to 80 with random gaps between bits,
  a load with a bit, a load alone, back-to-back messages, against the
  bench's own loop implementation.

snslink_check
  Random frames (N 8 to 64) with ``crc_next_i`` from the bench's CRC
  model, random CRC position (first, last, middle, partly outside the
  frame), skip count, field order, masks and polarities, stuck frames,
  timeouts, threshold 1 to 255, ``link_clr_i`` at random cycles including
  the verdict cycle.

Top bench
=========

Environment: the register driver (``cmn_tb_pkg``), the model
(``block_model``) stepped every cycle with the bench's inputs, and the
sensor model on the pins.

Sensor model (SPI slave), per frame, from its own random settings:

- CPOL/CPHA as programmed (or deliberately wrong, as a fault), output
  delay of ``d`` clocks plus a fraction (the edge at which it changes is
  never the sampling edge), the same for every bit of a frame, swept
  against COMP;
- answer: a frame of N bits (position, error and warning bits at the
  programmed positions, CRC over the covered bits with the programmed
  parameters, computed by the sensor model's own CRC); in start-bit mode
  an idle level, an acknowledge of random length and a start bit within or
  beyond the window;
- receives MOSI and checks the command word and its CRC;
- faults: a bit flip (any bit, CRC field included), MISO stuck at 0 or 1,
  no answer (idle line: a timeout in start-bit mode, stuck otherwise),
  error and warning bits set, a late start bit.

Stimulus: random configurations (every CPOL/CPHA, SCK_DIV 0 to 20 and
some large, CS times, N 8 to 64, NT 0 to 32, TX CRC on and off, start-bit
mode with window 1 to 40, COMP 0 to 31 within its valid range, CRC widths
3 to 16 with random and catalogue polynomials, CRC first, last and in the
middle, masks, threshold), trigger sources (single shot, periodic with
periods shorter and longer than a frame, external pulses at random
times), bus reads of the result words during frames (RES_STAT then the
data words, with frames ending between the reads), writes to locked
registers while busy (expected errors), resets in operation, bad
accesses.

Checks in every cycle against the model: ``sck_o``, ``cs_no``, ``mosi_o``,
``irq_o``, ``link_fault_o``, ``res_valid_o``, ``res_o``, the bus response.
Per frame: the sensor model's verdict (clean or which fault) against
``res_o.flags`` (every corrupted frame flagged, no clean frame flagged),
and ``res_valid_o`` in the cycle after the last bit.

Cover points (each run fails if one is missing): every CPOL/CPHA; H = 2;
N = 8 and N = 64; COMP 0 and 31; NT 0 and 32 with TX CRC; start bit found
at the first possible sample (k = 1) and at the last (``k = WS - 1``);
timeout; CRC field at the first and the last position; each flag; the
error counter reaching the threshold; link fault cleared; triggers during
a frame (ignored and counted) for each source; a periodic tick in the last
GAP cycle; an accept in the cycle of the last bit; a snapshot read in a
verdict cycle; a locked write error; a reset in a frame.

Directed corners
================

======================================= =========================================================
corner                                  check
======================================= =========================================================
shortest and longest frame              N = 8 and N = 64, both CPHA, against the model
SCK at clk/4                            SCK_DIV = 0: H = 2, every CPOL/CPHA, the pins cycle by
                                        cycle
compensation at its limits              COMP 0 and 31 with the sensor delay at the edges of the
                                        good window (Architecture, MISO sampling); one clock
                                        outside it the frame is flagged (CRC)
trigger during a frame                  single shot, periodic tick and external edge while BUSY:
                                        no frame starts late, TRIG_MISS set, MISS_CNT counts each
error counter at its threshold          ERR_THR = 1, 3 and ``CFG.err_thr_max``: the link fault
                                        rises with the bad frame that reaches it, a good frame
                                        before it restarts the count, a clear in the verdict cycle
CRC field first and last                CRC_POS = N - W and CRC_POS = 0, with CRC_SKIP 0 and 1
start-bit window                        start at k = 1, k = WS - 1, none (timeout, WS + N
                                        periods)
never torn                              RES_STAT read in the cycle a frame ends, then the data
                                        words: all from the frame RES_STAT named
register clamps                         RX_LEN 0 and 127, TX_LEN 63, WIDTH 0 and 31, ERR_THR 0
                                        and 255, SCK_DIV below ``CFG.sck_div_min``
bad accesses                            every unmapped word, writes to each read-only register,
                                        writes to every locked register while BUSY
======================================= =========================================================

Targets
=======

========================================= ================================================
target                                    measured by
========================================= ================================================
CRC verdict in the cycle after the last   snslink_top: ``res_valid_o`` and the verdict in
bit                                       ``c_L + 1`` for every frame (TARGET line)
frame timing exact to one clock           snslink_top: ``sck_o``, ``cs_no``, ``mosi_o`` equal
                                          to the model in every cycle; snslink_timing the
                                          same on the unit (TARGET lines)
every corrupted frame flagged, no clean   snslink_top: counts of corrupted frames flagged,
frame flagged                             clean frames passed (TARGET line)
bit-serial CRC equal to a behavioural     ``make formal``: the CRC proofs (below)
CRC for every width and polynomial, up
to 64 bits
400 MHz on ASAP7                          ``make timing-snslink``: worst setup slack, WC
========================================= ================================================

Measured figures
================

From ``make test`` on the run lists ``tests/cases/snslink_*.runs`` (24
runs of snslink_top, 4 of snslink_top_floor, 2 each of the unit benches),
printed by the benches as TARGET lines; the snslink_top figures are the
totals of its 10 random runs:

================================== =============================== ==========================================
figure                             required                        measured
================================== =============================== ==========================================
CRC verdict in the cycle after     every frame                     4,346 of 4,346 frames: ``res_valid_o``
the last bit                                                       and the verdict in ``c_L + 1``
                                                                   (snslink_top)
frame timing exact to one clock    the model in every cycle        snslink_top: ``sck_o``, ``cs_no``,
                                                                   ``mosi_o`` equal to the model in
                                                                   4,093,685 of 4,093,685 cycles, 4,348
                                                                   frames and 4,295 gaps timed (setup, half
                                                                   periods, hold, periods, gaps), 0
                                                                   mismatches; snslink_timing: 1,949,124
                                                                   cycles of the unit's six outputs, 0
                                                                   mismatches
corrupted frames flagged           all, and no clean frame         1,425 of 1,425 corrupted frames flagged
                                                                   (bit flips 686, stuck MISO 238, no
                                                                   answer 164, missing start bit 91, late
                                                                   start bit 60, sensor error bits 186); 0
                                                                   of 2,762 clean frames flagged
                                                                   (snslink_top)
================================== =============================== ==========================================

The directed runs ``miss_cnt_write``, ``res_crc_count`` and
``orphan_upset`` check the MISS_CNT write rule, the frame count in
``RES_CRC[31:16]`` (a second reader moving the snapshot shows) and the
orphan-frame verdict: one forced upset of the sampler's period count
makes the last sample unreachable; the verdict (timeout only, DATA 0, the
CRC of the covered bits taken) comes in the cycle this specification
gives, and two clean frames follow. The design's assertions are off from
the forced upset until three cycles after its verdict.

Proofs
======

``formal/snslink/``, run by ``make formal`` (each a SymbiYosys run
through ``read_slang``):

================================== =================================== ====== ===== ================ ====== ======
proof                              scope                               mode   depth engine           result time
================================== =================================== ====== ===== ================ ====== ======
``snslink_crc_equiv_load``         snslink_crc, a lone load, then the  bmc    66    smtbmc bitwuzla  PASS   46 s
                                   message one bit a cycle
``snslink_crc_equiv_load_bit``     the same with the first bit in the  bmc    66    smtbmc bitwuzla  PASS   61 s
                                   load cycle
``snslink_crc_hold_prove``         snslink_crc, free inputs: a cycle   prove  4     smtbmc bitwuzla  PASS   1 s
                                   with no load and no bit changes
                                   nothing (k-induction)
``snslink_crc_cover``              6 covers of the harness             cover  66    smtbmc bitwuzla  PASS   19 s
================================== =================================== ====== ===== ================ ====== ======

What is proved. The harness (``snslink_crc_formal``) holds a free width
(3 to 16), polynomial, initial value, final XOR, reflection, message
length (0 to 64) and 64 message bits, constant over the trace. The unit
gets a load in cycle 0 and bit i of the message in cycle i + 1 (or i,
with the load) while i is below the length. In cycle 65, after the last
possible bit, the unit's ``crc_next_o`` must equal the harness's own
function of the whole message: the loop of the Definition above over the
first ``length`` bits, the reflection by index and the final XOR. The
harness stops in cycle 65, so the bounded check at depth 66 covers every
state the harness can reach: the result holds for every width and
polynomial and every message of up to 64 bits, exactly as the target
asks; it is a bounded check, not a k-induction proof. Messages with gaps
between bits are covered by ``snslink_crc_hold_prove``: a cycle without
load or bit leaves the output unchanged in every reachable state, so the
gaps do not change the CRC.

The reference function is written in the harness, with no RTL function
or package helper; its loop body is the Definition's, the same algorithm
the RTL implements, so the proof shows that the RTL's register, load and
bit control, width masks, feedback tap and output reflection realise the
definition for every parameter set. Whether the definition matches the
published CRCs is the CRC unit bench's job (catalogue check values).

Planted faults, each on a copy of the tree: the output reflection
shifted by one bit (``snslink_crc_equiv_load`` fails in 65 s with a
counterexample); the register shifted in a cycle without a bit
(``snslink_crc_hold_prove`` fails in 1 s).

In simulation the same property is checked by the snslink_crc bench,
which compares ``crc_next_o`` with its own CRC model in every cycle and
with the catalogue check values; the harness itself is not run in
Verilator (its free constants need the solver).

The covers reach the check cycle with an empty and a full 64-bit
message, reflected and not, at widths 3 and 16, and a 37-bit message with
a non-zero CRC. Times are wall-clock on a shared machine, one core each.
