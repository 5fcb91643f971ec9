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
                                 with its covergroups (``qei_top_pkg``), the pin
                                 interface and ``tb_qei``
tests/qei/top_board/             top bench ``qei_top_board``: the same bench
                                 built with a joint board's CFG (its ``tb.f``
                                 defines ``QEI_TB_BOARD_CFG`` and reads the top
                                 bench's)
tests/qei/coverage.vlt           coverage exclusions, each with its reason
tests/cases/qei_*.runs           run lists, one run a line, seed included
tests/cases/qei.mutants          the drawn mutant table
formal/qei/                      proof harness of the decoder and the counter
                                 (``qei_count_formal``), its prove and cover
                                 runs, and in ``sva/`` the concurrent twins of
                                 its properties, bound into both top benches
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

The bench is built twice, each build with one configuration struct
(``qei_top_pkg::TB_CFG``, chosen at compile time); neither is the
default, and the reset values are read back first in every run:

================ ============== ============== ====================================
field            ``qei_top``    ``qei_top_     why
                                board``
================ ============== ============== ====================================
max_reset        0xFFFF         9,999          test: a wrap the random traffic
                                               reaches; board: a 2,500-line
                                               encoder counted x4 wraps once a
                                               revolution from reset on
ut_period_reset  1,000          40,000         board: 100 us, a 10 kHz velocity
                                               loop
filt_presc_reset 1              3              board: P 4 and N 5, a 50 ns filter
filt_depth_reset 4              5              from reset
filt_depth_min   3              4              the safety floor; FILT writes below
                                               it are clamped (exercised by both)
pin_idle         001            011            A idles high; the board pulls A and
                                               B up (open-collector outputs)
================ ============== ============== ====================================

The board's run list (``tests/cases/qei_top_board.runs``) gives the
same reasons; it runs the same tests as ``qei_top.runs`` on seeds of its
own.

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
qei_top_board.runs  15    the same tests: ``random`` seeds 11 to 15, ``targets``
                          seeds 16 and 17, the directed tests on seed 11, ``all``
                          on seed 12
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

Second configuration (qei_top_board)
====================================

``make test-qei_top_board`` (part of ``make test``) builds the top bench
with the board's CFG (table in Top bench) and runs
``tests/cases/qei_top_board.runs``: the same random, target and directed
tests as ``qei_top`` on seeds of their own (81 s of CPU, build
included). All 15 runs passed. Figures, summed over the runs named:

=========== ============================================================
target      measured by ``make test-qei_top_board``
=========== ============================================================
transitions 0 missed, 0 extra of 88,934 counted transitions (random seeds
            11 to 15, targets seeds 16 and 17)
glitches    0 counted of 3,799 A/B glitches (the same seven runs)
reads       every read equal to the model: 3,758,581 of 3,758,581
            (random, targets and all runs), among them 3,667,315 of POS,
            IDX_POS and IDX_INFO, 5,671 of CAP, 11,663 of UT_POS and
            UT_DELTA
=========== ============================================================

All 15 board runs pass; the second configuration first found two
faults of the bench, none of the RTL. With ``pin_idle`` 011 the model's A filter took its reset level as
the value 3 (Verilator 5.052 passed the bit-select of the struct member
to the 1-bit argument with the bits above it), so it never compared equal
to a level of 1 and the model's filter ran two cycles ahead of the design
after each reset in operation; the model now takes its idle levels
through ``qei_tb_model_pkg::pin_bit``. And ``load_count`` met the index
only on every other offset of its sweep, and with the board's filter span
(4 instead of 3) never on the offset that puts a load against an index
reset; its sweep now has an odd number of offsets, so every offset meets
the index in one of the repetitions (the ``qei_top`` run is unchanged, its
span already gave an odd count).

Coverage
========

``make coverage-qei`` (part of ``make coverage``) rebuilds the three unit
benches and both top benches with the test flags plus
``--coverage-line --coverage-user`` in ``$(BUILD)/coverage/``, runs each
bench's whole run list (each run writes its own data file; 40 runs) and
merges the data of qei's benches with ``verilator_coverage``. The line
and branch figures of every file of ``rtl/qei/qei.f`` under ``rtl/qei/``
and the total come from lcov on the info file ``verilator_coverage
--write-info`` writes; the covergroup bins are read from the merged data
file. It fails when a run fails, when a data file is missing, when the
lines or the branches of any file or of the total fall below 90%, when a
file other than ``qei_pkg`` has no row, or when a bin is not hit. The
shared primitives of ``rtl/common/`` are not counted here.

Verilator counts the lines of procedural code and, as branches, every
``if``, ``else``, ``case`` arm and ``?:`` arm, continuous assignments
included; lcov counts a branch once per instance of its module in each
bench, and the board build's filters, with other reset levels, count as
instances of their own (95 filter branches instead of 57 without that
build). ``qei_pkg`` has nothing to count.

Figures of ``make coverage-qei``, against the RTL as it stands with this
page (all 40 runs passed; 183 s of wall time and 260 s of CPU from an
empty build folder, with the compiler cache warm, on the shared
machine):

================= ============== ==============
file              lines          branches
================= ============== ==============
qei.sv            27 of 27       (none)
qei_capture.sv    30 of 30       14 of 14
qei_compare.sv    34 of 34       14 of 14
qei_counter.sv    21 of 21       72 of 72
qei_decoder.sv    40 of 40       132 of 132
qei_filter.sv     17 of 17       95 of 95
qei_index.sv      34 of 34       8 of 8
qei_input_cond.sv 5 of 5         2 of 2
qei_regs.sv       98 of 98       16 of 16
qei_unit_timer.sv 18 of 18       6 of 6
total             324 of 324     359 of 359
                  (100.0%)       (100.0%)
================= ============== ==============

Exclusions
----------

``tests/qei/coverage.vlt`` holds every exclusion, each with its reason;
``make coverage-exclusions-qei`` checks that each range still starts and
ends where its reason says and that every ``ifndef SYNTHESIS`` section of
the file list has one.

================================ ================================================
excluded                         reason
================================ ================================================
the ifndef SYNTHESIS section of  assertion-only code: the checks and the
every file that has one (all     registers and decodes only they read;
but qei_pkg)                     synthesis never sees it
================================ ================================================

The same file waives one warning of the coverage build only: the
instrumented address decode of ``qei_regs`` calls ``word_of()`` in its
case items, which Verilator flags as a possible side effect; the function
is a pure shift. No default arm needed excluding: the decoder's (reserved
modes) is reached by its unit bench, the register decode's by unmapped
addresses.

Cover points
------------

The test plan's cover points are covergroups of the top bench
(``qei_cover`` in ``qei_top_pkg``), sampled every cycle from the model's
record of the cycle (``cycle_cover_t``; the model equals the design in
every compared cycle). A build without ``--coverage-user`` samples them
and records nothing. Bins: 57 of 57 hit (both top benches together).

=============== ===== ========================================================= =======
covergroup      bins  what                                                      fewest
                                                                                hits
=============== ===== ========================================================= =======
cg_count        10    a count of each mode in each direction it can take        3,137
                      (X4, X2, X1, DIRCNT up and down; UP up; DOWN down)
cg_phase_error  3     a phase error in X4, X2 and X1                            208
cg_reset_mode   5     a qualified index in NEVER, INDEX, FIRST_INDEX as the     461
                      first index and as a later one, MAX_WRAP
cg_wrap         8     a wrap up and down in each reset mode (at 2^32 - 1 in     27
                      NEVER, at MAX otherwise)
cg_gate         5     the gating state of an index event: ungated and each of   1,773
                      the four A/B states
cg_gate_blocked 4     a filtered Z rise held back by the gate, in each A/B      863
                      gating state
cg_cmp_wrap     4     a compare match at the wrap point, up (MAX to 0) and      5
                      down (0 to MAX), CMP written directly and through the
                      shadow
cg_capture      4     capture overflow: the timer saturating, a capture of a    4
                      saturated measurement, a capture in the saturation cycle
                      itself; a capture that records a direction change
cg_dir_chg      14    a direction change to each direction, in X4, X2, X1 and   549
                      DIRCNT, and their cross
=============== ===== ========================================================= =======

Proof
=====

``make formal-qei_count_prove`` (part of ``make formal``) proves, by
k-induction (smtbmc with bitwuzla, depth 4), qei_decoder and qei_counter
together in the harness ``formal/qei/qei_count_formal.sv``: the filtered A
and B (the filters' outputs), MODE (all eight codes), EN, RMODE, MAX, the
index reset and the POS load with its value are free in every cycle, and
the reset may come at any time. The properties, each one boolean
expression over the present cycle and the harness's registered copies:

========================== =====================================================
property                   statement
========================== =====================================================
a_no_count_without_edge    a decoder output (up, down, phase error) needs A or B
                           to have changed in the cycle before
a_move_needs_edge          the position moved only after a count made by a
                           filtered edge, a load or an index reset
a_at_most_one_step         without a load or an index reset the position moves
                           by at most one per cycle (or wraps at the wrap point)
a_wrap_up, a_wrap_down     up from the wrap point gives 0, down from 0 gives the
                           wrap point (MAX, or 2^32 - 1 in NEVER)
a_phase_error_no_count,    in a quadrature mode both lines changing in one
a_phase_error_no_move      filtered cycle gives no count and leaves the position
                           alone
a_phase_error_flagged,     ... and is flagged when the decoder is on; a phase
a_phase_error_quadrature   error only in a quadrature mode
a_one_outcome,             at most one decoder output at a time; none while off
a_disabled_silent
a_position_as_specified    the position equals the specification's counter
                           (base, step, wrap, index reset unless a load) in
                           every cycle
========================== =====================================================

``make formal-qei_count_cover`` (cover mode, depth 12) reaches every
cover of the harness: counts both ways, a wrap up and down at a MAX
other than 0 and 2^32 - 1, a wrap at 2^32 - 1, a phase error, a load and
an index reset each meeting a count. Both runs passed, 2 s and 2 s
of wall time. The proof fails, as it must, on a copy of the RTL with the
wrap compare ``>=`` instead of ``==``, with X1 counting every A edge,
with the down-wrap to MAX in NEVER, and with the phase error never
flagged (each tried once by hand, not part of ``make formal``).

The properties not already among the units' own assertions are written a
second time as concurrent SVA (``formal/qei/sva/qei_count_sva.sv``,
bound into every qei instance by ``qei_count_sva_bind.sv``) and run in
both top benches: no output without an edge, no count and a flag for a
phase error, the position equal to the specified counter, the wraps.

Not proved: the filter, the input conditioning and the index
qualification (the proof takes the index reset as free, a superset of
what ``qei_index`` sends), the compare, the velocity units and the
registers; they are covered by simulation only.

Netlist tests
=============

``make pnr-qei`` ends with ``netlist-qei`` (alone: ``make netlist-qei
GL_NETLIST=<netlist>``), on the flow's synthesized netlist of the default
CFG. Replay: a qei_top run (``+test=random +seed=5 +cycles=30000``, 31,432
cycles, three resets in operation) recorded at the pins of the RTL in the
default CFG is replayed against the netlist flattened with the cells'
Liberty functions (Verilator): 94,293 pin compares, 0 differences. From
unknown values (Icarus with the platform's cell models): every output is
known from the asynchronous reset on (226 of 226 checks), and ID, POS, an
unmapped read, four x4 counts and one 3-cycle ``cmp_o`` pulse equal hand
values from this specification. The recorded copy runs the default CFG,
not the bench's test CFG, so its expected values are the RTL's, not the
model's.

Mutants
=======

``make mutants-qei`` (part of ``make mutants``) applies the 20 one-line
RTL faults of ``tests/cases/qei.mutants``, each a deliberate test bug, to
its own copy of the tree (never to the product), builds the bench named
in its row there and runs the named line of its run list; a fault is
killed when that run fails by its own checks (a build error or a
wall-clock time-out is no kill). The lines were drawn once with ``shuf``
on a recorded seed from the candidate lines of ``tests/tools/mutant_lines
qei`` (synthesizable statement lines of ``rtl/qei``, classed control or
data; the command, the control words and the seed are in the table's
header): 10 control, 10 data, over qei_counter (7), qei_decoder (3),
qei_compare (3), qei_index (3), qei_filter (2) and qei_regs (2, one of
them a case label's argument on a line of its own).

Result: 20 of 20 killed, none survived, none waived. The killing runs:
the qei_counter unit bench (7), qei_decoder (3), qei_filter (2) and
qei_top (8: ``wrap`` for the three faults already visible in the
registers every run reads back after reset, ``bad_bus``, ``ut_one``, and
``random`` seed 1 for the compare register's read path, the compare
state while disabled and CMD.ARM). In 19 of the 20 killing runs the
first failure is the bench's comparison with the model; in the other
(d03, the filter's sample clock restarted at 1) the filter's own
assertion ``a_restart_on_return`` stops the run first. A first version
of one row (d05) did not build (a constant of the wrong width) and was
rewritten; a build error is no kill.

One row first named the ``cmp_wrap`` directed test, which survived it:
that test's values of CMP are hand-checked against the model, and CMP
equals CMP_SHADOW at each of its bus reads, so reading the shadow for CMP
goes unseen there. The random run, whose reads of CMP come while a
shadowed value is pending, kills it; the row names that run.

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
* One configuration struct per build: the top bench runs two non-default
  CFGs (``qei_top`` and ``qei_top_board``), not the default one, and no
  other value of MAX, UT_PERIOD or the filter at reset.
* The covergroups are read from the coverage data of ``make coverage``
  only (Verilator 5.052's ``get_coverage()`` returns 0); in ``make test``
  the directed tests and the unit benches fail instead when the model
  shows a corner was not reached. The bins are sampled from the model's
  record of each cycle, not from the design's internal signals.
* The directed tests check their hand-computed values against the model;
  the design is compared with the model at the bus reads of the run, so
  a register a directed test does not read over the bus is checked there
  by the model only (see Mutants).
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
18 with the assertions off. These 18 are hand-placed bugs, run once by
hand on an earlier RTL; the drawn campaign of ``make mutants-qei`` is on
the Mutants section above.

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

