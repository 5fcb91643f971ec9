============
Verification
============

The benches and their reference model are written from the pages of this
specification (Architecture, Registers, Interfaces), not from the RTL;
every expected value comes from the model or, in the directed tests, from
a value computed by hand from the specification. Every run is
self-checking on a fixed seed, runs with the RTL's assertions on, and
starts from random initial state (Verilator ``--x-assign unique
--x-initial unique``, ``+verilator+rand+reset+2``). A run ends with
``TEST PASSED`` or ``TEST FAILED`` (non-zero exit); a run that makes no
check, or misses a corner it was written to reach, fails. Every bench has
a cycle watchdog.

Layout
======

================================ =================================================
folder                           content
================================ =================================================
tests/common/                    bench code shared by the companion blocks:
                                 ``cmn_bus_if`` (register bus with a clocking
                                 block), ``cmn_tb_pkg`` (check report with the
                                 verdict and TARGET lines, bus driver, watchdog),
                                 ``cmn_tb_watchdog`` (watchdog for benches with
                                 no bus)
tests/qei/unit/qei_filter/       unit bench of the glitch filter
tests/qei/unit/qei_decoder/      unit bench of the decoder
tests/qei/unit/qei_counter/      unit bench of the position counter
tests/qei/top/                   top bench ``qei_top``: the model
                                 (``qei_tb_model_pkg``), the encoder waveform
                                 generator (``qei_tb_enc_pkg``), the environment
                                 (``qei_top_pkg``), the pin interface and
                                 ``tb_qei``
tests/cases/qei_*.runs           run lists, one run a line, seed included
================================ =================================================

Bus driver
==========

``cmn_bus_driver`` drives ``cmn_pkg::reg_req_t`` through the clocking
block of ``cmn_bus_if`` and checks, on every cycle it runs, the bus rule
of the companion blocks: a valid response exactly one cycle after each
request and none otherwise, ``rdata`` 0 on a write or an error. It offers
``write``, ``read``, ``read_check``, ``expect_write_error``,
``expect_read_error`` and the per-cycle ``drive_cycle`` that back-to-back
traffic uses. The top bench also compares every response field with the
model, so the rule is checked twice there; around a reset, when the
block's reset synchronizer swallows requests, only the model judges.

Models
======

``qei_tb_model_pkg`` holds the reference model, written in plain class
code (no RTL shared, its own byte merge and register offsets):

* ``decode``: the decoder table of Architecture, Decoder, as a function
  of the previous and present filtered {A, B} and the mode;
* ``qei_filter_model``: the filter's ``pre``/``smp`` rule of Architecture,
  Glitch filter;
* ``qei_decoder_model``: ``decode`` with its output register and the
  enable;
* ``qei_counter_model``: ``base``, ``through``, wrap at ``top``, OVF, UNF,
  DIR_CHG, load and index reset (Architecture, Position counter);
* ``qei_model``: the whole block, cycle by cycle: reset synchronizer (two
  release edges), pin synchronizer, inversion and swap, three filters,
  decoder, index qualification and captures, counter, compare with shadow
  and pulse, unit timer, edge-period capture, STATUS with W1C and event
  priority, IRQ, the register map with its reserved bits, FILT clamp,
  bus errors and the registered response. A bench calls its output
  values (response, ``irq_o``, ``cmp_o``, any register) for the cycle that
  ends at an edge, then ``edge_step`` with the reset, pins and request of
  that cycle.

The model also counts the corners it passes through (index with a wrap,
load with a count, match at the wrap point, saturated capture, and so on)
so that a directed test can prove it reached its corner.

Unit benches
============

=============== =====================================================================
bench           what it checks
=============== =====================================================================
qei_filter      ``level_o`` against the filter model in every cycle, with levels and
                pulses drawn around N x P (1 to N x P - 1, N x P - 1, N x P,
                N x P + 1, N x P + 2, longer), PRESC 0 to 255 (0 and 255 weighted),
                N from 2 to 16, settings changed at random also while a level is
                being counted, asynchronous resets in operation. On the design's
                output alone (no model): no level shorter than N x P passes, every
                level of N x P or longer passes, under steady settings.
qei_decoder     ``count_up_o``, ``count_dn_o``, ``phase_err_o`` of two instances
                (``IDLE_AB`` 00 and A idling high) against the model in every
                cycle; single-line steps, holds and both-line changes in all
                eight mode codes (the two reserved ones must count nothing), enable
                toggled, resets in operation; at most one output high; the run
                fails unless every one of the 16 transitions was met in every mode
                with the decoder enabled.
qei_counter     ``pos_o``, ``dir_o`` and the combinational ``through_o``,
                ``dir_next_o``, ``ovf_o``, ``unf_o``, ``dir_chg_o`` against the model
                in every cycle; counts in direction runs, loads and index resets at
                random in all four reset modes, MAX of 0, 1, 2 to 12, random and all
                ones, MAX below the position; resets in operation. The run fails
                unless it saw overflows, underflows, a load with a count, a load
                with an index reset, an index reset with a count and a count above
                MAX.
=============== =====================================================================

Top bench (qei_top)
===================

A class-based environment (plain SystemVerilog classes) drives the pins
and the bus once a cycle and compares, in every cycle, the bus response
(valid, error, rdata), ``irq_o`` and ``cmp_o`` with the model, with
four-state compares (an X fails). A read is therefore compared with the
model's register value of the very cycle it was issued in.

Encoder waveform generator
--------------------------

``qei_enc_gen`` plans raw A, B and Z levels clock by clock and keeps a
ledger of what it meant: speed ramps (dwell moving linearly, with
jitter), reversals, stops at an edge (the line chattering across it, with
legal steps and glitches mixed), stops, glitches on A, B or Z shorter
than N x P (half of them exactly N x P - 1), pulses of N x P or longer,
phase errors (A and B changing in one clock), steps faster than the
filter allows, and index pulses once a revolution in five widths (inside
one state, one whole state, two states across an edge, four states, and
shorter than the filter). The gating state, inversion and swap are drawn
by the register program, so the index meets the gate in and out of its
state, at random.

Stretches
---------

A random run is a sequence of stretches, each from a new register program
drawn by the constraint solver (``randomize()`` of a class with
constraints, once a stretch; the per-cycle traffic uses ``$urandom``, as
``randomize()`` is slow in this simulator): FILT, MAX, CMP_PW, UT_PERIOD,
CAP_CTRL, IRQ_EN, STATUS clear, CMD.ARM, POS load, CMP_SHADOW, CTRL last.
A program the solver cannot draw fails the run.

* target stretch: counting on, RMODE NEVER or MAX_WRAP, at least half
  of them in X4, spans mostly short; every state lasts at least
  N x P + 2 clocks and every glitch is shorter than N x P, with N x P + 2 clocks of the state before and after
  it; POS is read in every cycle. The bench pairs each transition that
  the mode counts (decoded from the logical levels the generator meant)
  with a one-count step of the read POS due N x P + 4 cycles later (Latency
  table), within two cycles and in the same direction; a transition
  without a step is missed, a step without a transition is extra, an
  extra step within 2 x N x P + 10 cycles of an A or B glitch counts that
  glitch as counted. A POS step of more than one count fails the run.
* free stretch: any motion of the generator, random bus traffic at 10 to
  70 percent of cycles in random order (reads of every register at any
  byte offset, POS and CMP_SHADOW writes near the position, W1C writes,
  CMD, CTRL and FILT reprogramming while counting, writes with partial
  and zero strobes, unmapped reads and writes, read-only writes, reserved
  MODE codes), and in one stretch out of six an asynchronous reset in
  operation, with requests still arriving during the reset and its
  release.

``+test=targets`` runs target stretches only.

The configuration under test is not the default: ``pin_idle`` 001 (A idles
high), ``filt_depth_min`` 3 (FILT writes below it are clamped),
``filt_presc_reset`` 1, ``filt_depth_reset`` 4, ``max_reset`` 0xFFFF and
``ut_period_reset`` 1,000; the reset values are read back first.

Directed corners
----------------

Each is a run of its own (``+test=<name>``) and all seven run again in
one run with a reset between them (``+test=all``). Besides the model
comparison in every cycle, each checks hand-computed values and fails if
the model did not pass through its corner.

============ ==========================================================================
test         corner
============ ==========================================================================
wrap         MAX 5 in MAX_WRAP: 14 counts up from 0 give 2 with OVF, 14 down give 0
             with UNF; NEVER: 3 up from 2^32 - 2 give 1, 3 down give 2^32 - 2
idx_max      MAX 3 and a gated index one revolution (4 states) apart, so the index
             event and the wrap at MAX fall in one cycle, up and down, with INDEX and
             MAX_WRAP, loads between revolutions to shift the alignment; IDX_POS and
             IDX_INFO read
load_count   a POS write at every offset 0 to N x P + 9 from a pin step, so the write
             and the applied load each meet a count, and a load meets an index reset
             (gated index every two states, INDEX), with full and one-byte strobes
cmp_wrap     CMP 0 and MAX 7: match at MAX to 0 going up; CMP 7: match at 0 to MAX
             going down; once with direct compare writes, once through the shadow
ut_one       UT_PERIOD 1, then 0, then 2, during motion, UT_POS and UT_DELTA read in
             every cycle; a timeout every cycle (every other one for 2)
cap_ovf      k = 0, m = 0: 70,000 cycles between two counts, captured as PERIOD
             65,535 with CAP.OVF and STATUS.CAP_OVF; a count swept over five
             cycles around the saturation cycle, so that one capture takes the
             saturation in its own cycle; then ordinary captures with k = 2, m = 1
bad_bus      every unmapped word (0x4C to 0xFFC, random byte offset) read and
             written, every read-only register written with each of the 16 strobe
             values, MODE 6 and 7 with full and byte-0 strobes (errors) and a byte-1
             strobe (no error); the number of error responses must be exact; then
             requests during a reset and its release (no response) and every register
             read back
============ ==========================================================================

Run lists
=========

=================== ===== ============================================================
run list            runs  content
=================== ===== ============================================================
qei_filter.runs     4     seeds 1 to 4, 400,000 cycles each
qei_decoder.runs    3     seeds 1 to 3, 200,000 cycles each
qei_counter.runs    3     seeds 1 to 3, 200,000 cycles each
qei_top.runs        15    ``random`` seeds 1 to 5 (500,000 cycles each),
                          ``targets`` seeds 6 and 7 (1,000,000 cycles each), the
                          seven directed tests one a run, ``all``
=================== ===== ============================================================

Measured
========

Figures from ``make test`` (benches qei_filter, qei_decoder, qei_counter,
qei_top, also run one at a time as ``make test-<bench>``) on the run lists
above, against the RTL as it stands with this page. A figure is the sum
over the runs named; each run prints its own TARGET lines and fails on
any miss.

=========== ====================================== ============================================
target      required                               measured by ``make test``
=========== ====================================== ============================================
transitions every legal transition counted when    0 missed, 0 extra of 85,854 counted
            each A/B state lasts at least          transitions (qei_top: random seeds 1 to 5,
            N x P + 2 clocks; 0 missed, 0 extra    targets seeds 6 and 7)
glitches    none shorter than N x P counted        0 counted of 3,933 A/B glitches (the same
                                                   seven runs)
reads       position, captures and velocity equal  every read equal: 3,701,689 of 3,701,689
            to the model in every cycle they are   (random, targets and all runs), among them
            read                                   3,590,239 of POS, IDX_POS and IDX_INFO,
                                                   6,958 of CAP, 14,292 of UT_POS and UT_DELTA
filter      (qei_filter) no pulse shorter than     0 passed of 18,809 shorter pulses; 0 missed
            N x P passes; every level of N x P or  of 29,992 levels of N x P or longer (seeds
            longer passes                          1 to 4)
=========== ====================================== ============================================

Every run of the four run lists passed (qei_filter 4 of 4, qei_decoder 3
of 3, qei_counter 3 of 3, qei_top 15 of 15). The qei_top runs made 33
resets in operation; the random runs drew about 8,000 to 10,000 counts,
800 to 900 index events, 300 to 500 compare matches, 2,500 to 4,400
captures and 60 to 95 phase errors each. CPU time of the runs, without
the builds, on a shared machine: qei_filter 3.7 s, qei_decoder 3.7 s,
qei_counter 4.2 s, qei_top 52.0 s.

What is not covered
===================

* The count and glitch targets are measured in the target stretches only
  (no loads, no index resets, no reconfiguration while traced); the free
  stretches are judged by the model comparison alone. Z glitches are
  judged by the model (IDX_INFO, IDX_POS, STATUS), not by the trace.
* The pairing of transitions with POS steps allows two cycles either side
  of the specified latency; the exact latency is checked by the model
  comparison, not by the target figure.
* Pins change once a clock, just after an edge: the benches do not model
  a pin edge close to a clock edge (metastability settling either way).
* One configuration struct per build: the top bench runs the non-default
  CFG above only.
* No functional coverage is collected (Verilator 5.052's
  ``get_coverage()`` returns 0); the directed tests and the unit benches
  instead fail when the model shows a corner was not reached.
* The unit benches never drive FILT.DEPTH 0 (below the block's smallest
  N) or both count inputs of the counter at once (the decoder never does).
* The model is a second reading of this specification, independent of
  the RTL; a wrong reading shared by both would go unseen. Two points the
  specification left open (a write with no byte enabled, the pulse width
  written during a pulse) were settled in it; the first had made the RTL
  and the model differ, and the RTL was changed to the specification.
* The capture saturation is run with k = 0 only (65,535 cycles); the
  largest prescaler would need 8.4 million cycles.

Deliberate test bugs
====================

To show that the benches fail when the design is wrong, the deliberate
test bugs below were each applied, one at a time, to a copy of the RTL
outside the repository (never to the product), and the bench's whole run
list was run against the copy, first with the RTL's assertions on (as in
``make test``), then with them off (``+dut_assertions_off``) so that the
bench's own checks alone are measured. Each cell names, per bench, the
first run that failed and what failed first in it.

All 18 fail their benches, with the RTL's assertions on and with the
bench's checks alone. M12 survived the first version of the qei_top run
list (the bench then never had a count in the very cycle the capture
timer saturates); the cap_ovf test gained the sweep over that cycle and
now catches it. No bug was left standing and none was waived. With its
assertions on, the RTL itself stops first on M2 (in qei_filter and
qei_top), M5, M11 and M14 (in qei_top); the bench's own checks catch all
18 with the assertions off. These are 18 hand-placed bugs, not the
requirement's campaign of 30 lines drawn at random, which is not run
here.

==== ============================== ====================================== ======================================== ========================================
bug  deliberate test bug            change in the copy                     first failure, RTL assertions on         first failure, bench checks alone
==== ============================== ====================================== ======================================== ========================================
M1   filter passes a level one      ``qei_filter.sv``: ``if (smp_q >=      qei_filter seed 1: model compare,        qei_filter seed 1: model compare,
     sample early                   depth_i) begin`` to ``if (smp_q >=     level_o, cycle 513                       level_o, cycle 513
                                    depth_i - 1'b1) begin``                qei_top random seed 1: model compare,    qei_top random seed 1: model compare,
                                                                           read STATE (rdata), cycle 75             read STATE (rdata), cycle 75
M2   sample clock not restarted     ``qei_filter.sv``: ``end else if       qei_filter seed 1: RTL assertion         qei_filter seed 1: model compare,
     when the line returns (free-   (level_i == level_q) begin pre_q <=    a_restart_on_return                      level_o, cycle 6287
     running prescaler)             '0;`` to ``end else if (level_i ==     qei_top random seed 1: RTL assertion     qei_top random seed 1: model compare,
                                    level_q) begin pre_q <= pre_q;``       a_restart_on_return                      irq_o, cycle 973
M3   X4 counts B edges in the wrong ``qei_decoder.sv``: ``assign b_edge_up qei_decoder seed 1: model compare,       qei_decoder seed 1: model compare,
     direction                      = ~(a_i ^ b_i);`` to ``assign          count_up, cycle 12                       count_up, cycle 12
                                    b_edge_up = (a_i ^ b_i);``             qei_top random seed 1: model compare,    qei_top random seed 1: model compare,
                                                                           read POS (rdata), cycle 331              read POS (rdata), cycle 331
M4   X1 counts every A edge (acts   ``qei_decoder.sv``: ``if (a_changed && qei_decoder seed 1: model compare,       qei_decoder seed 1: model compare,
     as X2)                         !b_changed && !b_i) begin`` to ``if    count_dn, cycle 1579                     count_dn, cycle 1579
                                    (a_changed && !b_changed) begin``      qei_top random seed 1: model compare,    qei_top random seed 1: model compare,
                                                                           read POS (rdata), cycle 2877             read POS (rdata), cycle 2877
M5   wrap when above MAX instead of ``qei_counter.sv``: ``assign           qei_counter seed 1: model compare,       qei_counter seed 1: model compare,
     at MAX only                    base_at_top = (base == top);`` to      through_o, cycle 59                      through_o, cycle 59
                                    ``assign base_at_top = (base >=        qei_top random seed 1: RTL assertion     qei_top random seed 1: model compare,
                                    top);``                                a_single_step                            irq_o, cycle 1316
M6   index reset wins over a        ``qei_counter.sv``: ``pos_q <=         qei_counter seed 1: model compare,       qei_counter seed 1: model compare,
     pending load                   (idx_reset_i && !load_pend_q) ? '0 :   pos_o, cycle 1022                        pos_o, cycle 1022
                                    through;`` to ``pos_q <= idx_reset_i ? qei_top random seed 2: model compare,    qei_top random seed 2: model compare,
                                    '0 : through;``                        read POS (rdata), cycle 193384           read POS (rdata), cycle 193384
M7   direction forgotten in a cycle ``qei_counter.sv``: ``dir_q <=         qei_counter seed 1: model compare,       qei_counter seed 1: model compare,
     without a count                counting ? count_up_i : dir_q;`` to    dir_o, cycle 8                           dir_o, cycle 8
                                    ``dir_q <= count_up_i;``               qei_top random seed 1: model compare,    qei_top random seed 1: model compare,
                                                                           read STATE (rdata), cycle 26             read STATE (rdata), cycle 26
M8   FIRST_INDEX resets at every    ``qei_index.sv``:                      qei_top random seed 1: model compare,    qei_top random seed 1: model compare,
     index                          ``qei_pkg::RMODE_FIRST_INDEX:          cmp_o, cycle 1683                        cmp_o, cycle 1683
                                    idx_reset_o = idx_evt_q && !seen_q;``
                                    to ``qei_pkg::RMODE_FIRST_INDEX:
                                    idx_reset_o = idx_evt_q;``
M9   compare pulse one cycle short  ``qei_compare.sv``: ``if (pulse_left_q qei_top random seed 1: model compare,    qei_top random seed 1: model compare,
                                    == '0) begin`` to ``if (pulse_left_q   cmp_o, cycle 456                         cmp_o, cycle 456
                                    <= 1) begin``
M10  W1C wins over an event of the  ``qei_regs.sv``: ``status_q <=         qei_top random seed 1: model compare,    qei_top random seed 1: model compare,
     same cycle                     (status_q & ~status_clear) |           irq_o, cycle 52703                       irq_o, cycle 52703
                                    events_i;`` to ``status_q <= (status_q
                                    | events_i) & ~status_clear;``
M11  unit timer period one cycle    ``qei_unit_timer.sv``: ``assign        qei_top random seed 1: RTL assertion     qei_top random seed 1: model compare,
     long                           timeout = enable_i && (ut_cnt_q >=     a_period_respected                       irq_o, cycle 145
                                    period_i);`` to ``assign timeout =
                                    enable_i && (ut_cnt_q > period_i);``
M12  capture misses a saturation in ``qei_capture.sv``: ``cap_q.ovf <=     qei_top cap_ovf seed 1: model compare,   qei_top cap_ovf seed 1: model compare,
     its own cycle                  ovf_q || sat;`` to ``cap_q.ovf <=      read CAP (rdata), cycle 332212           read CAP (rdata), cycle 332212
                                    ovf_q;``
M13  write to ID accepted without   ``qei_regs.sv``: ``read_only = 1'b1;   qei_top random seed 1: model compare,    qei_top random seed 1: model compare,
     an error                       read_value = qei_pkg::QEI_ID;`` to     write ID (error), cycle 107              write ID (error), cycle 107
                                    ``read_only = 1'b0; read_value =
                                    qei_pkg::QEI_ID;``
M14  swap takes B before its        ``qei_input_cond.sv``:                 qei_top random seed 1: RTL assertion     qei_top random seed 1: model compare,
     inversion                      ``cond_o[qei_pkg::PIN_A] =             a_swap_permutes                          read POS (rdata), cycle 217
                                    inverted[qei_pkg::PIN_B];`` to
                                    ``cond_o[qei_pkg::PIN_A] =
                                    synced[qei_pkg::PIN_B];``
M15  index-position error also at   ``qei_index.sv``: ``(through_i != '0)  qei_top random seed 1: model compare,    qei_top random seed 1: model compare,
     MAX                            && (through_i != max_i);`` to          read STATUS (rdata), cycle 115258        read STATUS (rdata), cycle 115258
                                    ``(through_i != '0);``
M16  interrupt ignores IRQ_EN       ``qei_regs.sv``: ``irq_q <= |(status_q qei_top random seed 1: model compare,    qei_top random seed 1: model compare,
                                    & irq_en_q);`` to ``irq_q <=           irq_o, cycle 81                          irq_o, cycle 81
                                    |status_q;``
M17  count of the timeout cycle     ``qei_unit_timer.sv``: ``acc_q <=      qei_top random seed 1: model compare,    qei_top random seed 1: model compare,
     lost from the next delta       step;`` to ``acc_q <= '0;``            read UT_DELTA (rdata), cycle 5380        read UT_DELTA (rdata), cycle 5380
M18  shadow pending flag lost after ``qei_compare.sv``: ``pending_q <=     qei_top random seed 1: model compare,    qei_top random seed 1: model compare,
     one cycle                      shadow_write_i || (pending_q &&        read STATE (rdata), cycle 220            read STATE (rdata), cycle 220
                                    !match);`` to ``pending_q <=
                                    shadow_write_i;``
==== ============================== ====================================== ======================================== ========================================

