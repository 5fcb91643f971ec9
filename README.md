# echo-check

echo-check is a self-checking control sequencer for a robot joint, in
synthesizable SystemVerilog. A small five-stage pipelined engine runs the
joint's safety program; a non-pipelined shadow of the same machine
re-executes every retired instruction and compares write address, write
data and PC before any result may reach a pin. The machine and its
pipeline follow the Bronstein–Talcott pipelined-CPU stuttering proof
(Nqthm-1992 event script, 1994): the pipeline is its sy-I, the checker its
sy-S.

Around the two machines: a two-bank program store (2 x 64 x 32 bits)
loaded through pins into the inactive bank only, eight input and eight
output ports, a run-time bank switch with a fixed six-cycle handshake, and
fault handling that latches any mismatch, stops fetch and forces the
outputs to their safe values.

The same joint boards use companion blocks, each a block of its own with
its own specification, file list, tests and flow settings, sharing only
the primitives in `rtl/common/` and nothing with echo_check:

| block | what it is | specification |
|---|---|---|
| echo_check | the self-checking sequencer | [doc/echo_check/](doc/echo_check/index.rst) |
| qei | quadrature encoder interface with glitch filter, position counter, index capture, compare and velocity timers | [doc/qei/](doc/qei/index.rst) |
| pwm | PWM generator with dead band, shoot-through interlock, trip zones and ADC events | [doc/pwm/](doc/pwm/index.rst) |
| wdog | windowed watchdog with its own clock, keyed service, lock, reset cause and clock monitors | [doc/wdog/](doc/wdog/index.rst) |
| brake | dual-channel holding-brake driver with readback, test pulses, heartbeat and restart interlock | [doc/brake/](doc/brake/index.rst) |
| snslink | SPI sensor link with delay compensation, start-bit wait and bit-serial CRC | [doc/snslink/](doc/snslink/index.rst) |

echo_check, qei and pwm are released as version 1.0 (layout and netlist
tests included, each with a minimum and a maximum delay on every port); wdog,
brake and snslink are built and verified before
layout: their layouts come with their releases.

## Layout

| folder | content |
|---|---|
| rtl/<block>/ | RTL, one module a file; `<block>.f` is the file list every tool reads, `lint.vlt` the lint waivers |
| rtl/common/ | shared primitives of the companion blocks: register-bus structs (`cmn_pkg`), synchronizer and reset synchronizer wrappers |
| tests/<block>/unit/, tests/<block>/top/ | one self-checking bench per unit; the block's class-based top-level bench |
| tests/<block>/top_<name>/ | the top bench built with another CFG (bench `<block>_top_<name>`) |
| tests/echo_check/upset/, tests/brake/upset/ | the single-bit upset campaigns; their flop lists are made at build time (`mk/upset.mk`, `mk/brake.mk`) |
| tests/<block>/netlist/ | netlist tests of the flow's synthesized netlist (echo_check, qei, pwm; run by `make pnr` and `make pnr-<block>`) |
| tests/common/ | bench code shared by the blocks (register-bus driver, report, watchdog, the VPI upset machinery and the flop lister); `unit/cmn_rst_sync/` the reset synchronizer's unit bench |
| tests/cases/ | run lists (`<bench>.runs`: one run a line, seed included), workloads, the mutant tables (`<block>.mutants`) |
| tests/fixtures/ | files from elsewhere (none yet) |
| tests/tools/ | the bench runner, the mutant runner and its candidate-line lister |
| formal/<block>/ | SymbiYosys proofs and their harnesses; `formal/echo_check/sva/` the concurrent SVA twins bound into the benches |
| flow/<block>/ | OpenROAD flow settings (`config.mk`) and constraints (`constraint.sdc`) for ASAP7; `flow/tools/` the flow report script |
| mk/ | make fragments: upset campaigns, coverage, mutants, flow, and the block checks of wdog (CDC, redundancy) and brake (redundancy) |
| doc/<block>/ | the specifications (reStructuredText) |

## Build and test

Tools: Verilator 5.052 (with verilator_coverage), slang, Verible
(verible-verilog-format), Yosys with read_slang, SymbiYosys with bitwuzla,
lcov, ccache (optional), Python 3, GNU make, a C++ compiler; for `make pnr`,
`make pnr-<block>` and `make timing-<block>` the OpenROAD flow (`FLOW_HOME`) with its ASAP7
platform, and Icarus Verilog.

The test command (what CI runs; the same targets as `make lint test elab
coverage formal mutants`, with coverage and the proofs side by side):

    make -k lint test elab; make -k -j2 coverage formal; make -k mutants

| target | what it does |
|---|---|
| `make lint` | per block: Verilator `-Wall` and slang `-Weverything -Werror` on both views (simulation, and `-DSYNTHESIS`), waivers in `lint.vlt` and the Makefile; Verible format check of every `.sv` file |
| `make test` | builds and runs every bench on every line of its run list, benches side by side, with assertions on and random initial state; prints `test: N passed, N failed` and every `TARGET` figure the benches measured |
| `make test-<bench>` | one bench, e.g. `make test-ec_pipe`, `make test-echo_check_top`, `make test-qei_top_board`, `make test-brake_upset` |
| `make elab` | Yosys reads every block; fails on any latch, combinational loop, undriven or multiply driven net; checks that generic synthesis keeps the redundant flops of echo_check, brake (every per-channel twin) and wdog (counter and enable pairs); and wdog's structural CDC check (`elab-wdog-cdc`) |
| `make coverage` | per block with `tests/<block>/coverage.vlt` (echo_check, qei, pwm, wdog): Verilator line and branch coverage of rtl/<block> over the block's unit and top benches (figures by lcov from the merged data) and its top benches' covergroups; fails below 90% on any file or in total, on a missing figure, on an unhit bin or on a failed run; `make coverage-<block>` does one block |
| `make formal` | every proof in `formal/*/`, as many side by side as the machine has cores; prints mode, depth, engine, result and time of each |
| `make mutants` | the one-line RTL faults of every `tests/cases/<block>.mutants` (echo_check 30, qei 20, pwm 20), deliberate test bugs each applied to its own copy of the tree and run against the test named in its row; `make mutants-<block>` does one block |
| `make timing-<block>` | (outside CI) the stock flow through floorplan for a block with `flow/<block>/`; ten worst setup paths at WC before placement |
| `make pnr` | (outside CI) echo_check through detailed route; cells, area, utilisation, setup and hold WNS/TNS at WC and BC, routed nets, router DRC count; redundancy of the flow's netlist; netlist tests |
| `make pnr-<block>` | (outside CI) a companion block through detailed route with the same figures, then its netlist tests (pwm also the routed delay of its asynchronous trip gate); a block without `tests/<block>/netlist/` fails there |
| `make netlist-<block> GL_NETLIST=<netlist>` | (outside CI; the last step of `make pnr` and `make pnr-<block>`) a passing top-bench run replayed at the pins of the flow's synthesized netlist against the RTL's recorded outputs (Verilator, cells from the Liberty functions), and a run from unknown values with the platform's cell models (Icarus) with every output known from reset on |

`.ci/run` installs the build prerequisites from Debian's packages, checks
the tools, runs the test command (every step even if one before it
failed) and ends with one `N passed, N failed` line; the run fails if any
step failed.

## echo_check

Version 1.0: every feature of the specification is built, and the
requirement's targets, coverage, the proofs, the mutants and `make pnr`
pass (figures below).

### Ports

| port | dir | type | meaning |
|---|---|---|---|
| clk_i | in | logic | the one clock |
| rst_ni | in | logic | asynchronous reset, active low, released through a synchronizer; program writes during reset are dropped |
| prog_req_i | in | prog_req_t | program write: valid, bank, addr[5:0], data[31:0] |
| prog_err_o | out | logic | one-cycle pulse: a write aimed at an active or pending bank was dropped |
| cfg_req_i | in | cfg_req_t | switch request: valid, bank, entry_pc[5:0], clear |
| cfg_ack_o | out | logic | switch done; high from cycle 6 until valid is sampled low |
| in_i | in | [8][16] | input ports, sampled every cycle |
| out_o | out | [8][16] | output ports: voted registers behind a commit stage; a checked write shows two cycles after its retirement; SAFE_OUT at reset, from the second cycle after a mismatch, and at a clearing switch |
| fault_o | out | logic | a mismatch was latched (the cycle after it), or the two switch copies differ (the same cycle) |
| fault_cause_o | out | fault_cause_t | causes of the first mismatching cycle: switch, PC (or bank select), write data, write address |

Parameters: `CFG` (`ec_pkg::ec_cfg_t`, with `safe_out[k]` per output
port), and the type parameters `prog_req_t` and `cfg_req_t`, defaulting to
the package's structs.

### Targets

The requirement's figures; each measured figure names the make target
that measured it.

| target | required | measured |
|---|---|---|
| cycles to the n-th retirement | exactly n + fill latency (3) + 4 per taken branch | exact on every retirement: 112,034 retirements over the 8 random top-level runs (`make test`, bench echo_check_top), and every retirement of the 10 ec_pipe runs (`make test`, bench ec_pipe) |
| cfg_ack_o after cfg_req_i | within 6 cycles | worst 6 cycles over 1,583 switches in the 8 random top-level runs (`make test`, bench echo_check_top) and over every switch of the ec_switch_ctrl unit bench (`make test`) |
| single-bit upsets masked or flagged | at least 99% of 2,000, misses printed | 2,000 of 2,000 (100.00%), 0 misses, 22 of the masked latent; a focused run of 1,800 upsets on the rarely drawn windows (bank selects in a switch, switch copies, fault flops) has no miss (`make test`, bench echo_check_upset) |
| clock | 400 MHz on ASAP7, slow and fast corners, routed, no DRC, no negative setup or hold slack | met on the layout with a minimum and a maximum delay on every port: every one of 33,163 nets routed, 0 router DRC violations, worst setup slack +87.4 ps at WC (checker PC to checker PC) and +1,080.0 ps at BC, worst hold slack +56.6 ps at WC and +21.4 ps at BC (input ports to flops +138.3 and +42.1 ps, flops to output ports +340.8 and +185.2 ps); 34,738 cells (2,970 of them hold buffers on the input paths), 4,855.5 um2, 48.6% utilisation; the flow's netlist keeps every redundant flop and passes the replay (100,195 pin compares, 0 differences) and start-from-unknown tests (`make pnr`); the layout before the store's write register missed WC setup by 3.3 ps |

### What works now

- Every unit of the specification is in RTL: ec_pkg, ec_alu, ec_regarray,
  ec_prog_store, ec_vpc, ec_pipe, ec_shadow, ec_switch_ctrl (two copies),
  ec_fault_ctrl, ec_out_ports (three copies, each behind its own commit
  register), ec_rst_sync (one synchronizer of `rst_ni`: three chains, one
  vote for the block reset and one for the program-write ready flag, so
  both leave reset at the same edge) and the echo_check top level with
  the ports above.
- `make test`: ten unit benches and the class-based top-level bench, all
  self-checking against independent models on fixed seeds
  (`tests/cases/`), from random initial state with assertions on. The top
  bench runs constrained-random programs weighted toward hazards at
  distance one to three, dense branching, inputs changing every cycle,
  switches at random cycles (with and without clear, either bank, during
  branches and program loads), resets in operation, protocol violations
  on `cfg_req_i` and writes aimed at the active or pending bank; and the
  directed tests of the specification (branch to itself, OUT write in a
  squashed slot, switch as a branch resolves, same-cycle read and write,
  IN write then read, guarded writes, fields changing while pending, a
  forced fault with non-clearing and clearing switches, program writes
  during reset, the same with late-resolving synchronizer first stages
  forced in one, two or three chains, program writes just before a reset
  asserts, which land and run after it, a reset pulse shorter than a cycle
  in either clock phase, a reset in every switch state, a fault of each
  cause, and recovery by one clearing switch from a bank-select or
  switch-copy upset).
- The upset campaign (`make test`, bench echo_check_upset): 2,000 upsets
  drawn over the 1,365 flop bits of the synthesized netlist that the
  specification does not exclude, injected through VPI with no hook in
  the RTL, each classed against the upset-free run (specification, Upset
  campaign).
- `make coverage`: 83 runs (55 unit-bench, 28 top-level), all pass;
  lines 224 of 224 (100.0%) and branches 735 of 735 (100.0%) of
  rtl/echo_check by lcov, every file at 100% (ec_pkg has nothing to count);
  86 of 86 covergroup bins hit. Exclusions (tests/echo_check/coverage.vlt,
  each with its reason): the assertion-only `ifndef SYNTHESIS` sections and
  the switch controller's unreachable default arm.
- `make formal`: 12 echo_check runs pass (k-induction, smtbmc with
  bitwuzla, with arbitrary program contents, inputs, fetch-stop patterns,
  loads and program writes within the store's rules):
  - `ec_core_mismatch`: without an upset the checker never reports a
    mismatch, for ec_pipe, ec_shadow, ec_prog_store and ec_vpc together,
    strengthened by the reference's per-level invariants sy-i-inv-1 to
    sy-i-inv-4 restated for this design;
  - `ec_vpc_slots`, `ec_vpc_shadow_pc`: the restated virtual PC, and the
    checker's PC equal to it in every cycle;
  - `ivpc_no_bubble`: the reference's ivpc is right when fetch never
    stops; `ivpc_reference_xfail`: it fails with a drain bubble (the
    solver must find the counterexample);
  - `ec_top_switch`, `ec_top_fault`, `ec_top_out`, `ec_top_guard`,
    `ec_top_compare`: on the whole top level with the checker's verdict
    free, the switch timeline, the fault latch, the output ports, the
    store guard and the compares;
  - `ec_core_cover`, `ec_top_cover`: every cover reached (non-vacuity).
  Each control property is also a concurrent SVA twin bound into the unit
  and top-level benches.
- `make mutants`: 30 one-line faults (15 control, 15 data) drawn with
  `shuf` on a recorded seed: all 30 killed by the test named in their row,
  none waived.

## qei

Version 1.0. A quadrature encoder interface: synchronized, inverted and
swapped A, B and Z lines, a glitch filter (prescaler 1 to 256, depth 2 to
16), x1, x2, x4, direction, up and down counting with phase-error
detection, a 32-bit position with wrap at a maximum and four reset modes,
gated index capture, a shadowed compare with an output pulse, a unit timer
and an edge-period capture timer, all on the companion blocks' register bus
with write-one-to-clear status and an interrupt. Specification:
[doc/qei/](doc/qei/index.rst).

| target | required | measured |
|---|---|---|
| legal transitions counted | every one, when each A/B state lasts at least N x P + 2 clocks; zero missed or extra over the random runs | 0 missed and 0 extra over 85,854 transitions (bench qei_top) and 88,934 (bench qei_top_board, a 2,500-line encoder's CFG) (`make test`) |
| glitches | none shorter than N x P clocks counted | 0 of 3,933 (qei_top) and 0 of 3,799 (qei_top_board) glitches counted (`make test`); the filter alone passed 0 of 18,809 short pulses and missed 0 of 29,992 long levels (`make test`, bench qei_filter) |
| position, captures and velocity | equal to the model in every cycle they are read | 3,701,689 of 3,701,689 (qei_top) and 3,758,581 of 3,758,581 (qei_top_board) reads equal (`make test`) |
| decoder and counter | no count without a filtered edge, at most one step a cycle, wrap both ways, phase errors never count | proved by k-induction with the filter's outputs free (`make formal`, qei_count_prove); every cover reached (qei_count_cover) |
| coverage | 90% of lines and branches per file and in total; the test plan's cover points | lines 324 of 324, branches 359 of 359 of rtl/qei; 57 of 57 covergroup bins (`make coverage`) |
| mutants | 20 one-line faults, at most 2 waived | 20 of 20 killed (`make mutants`) |
| clock | 400 MHz on ASAP7, slow and fast corners, routed, no DRC, no negative setup or hold slack | met, with a minimum and a maximum delay on every port: 4,893 nets routed, 0 router DRC violations, worst setup slack +654.9 ps at WC and +1,123.5 ps at BC, worst hold slack +32.0 ps at WC and +6.8 ps at BC (input ports to flops, the worst hold paths; flops to output ports +246.0 and +120.7 ps); 5,198 cells, 630.2 um2, 50.8% utilisation (`make pnr-qei`) |
| netlist | the flow's netlist passes a top-level test and starts from X with every output known | replay of a qei_top run: 94,293 pin compares, 0 differences; from unknown values in Icarus every output known from reset (`make pnr-qei`) |

## pwm

Version 1.0. A PWM generator: `CFG.num_ch` channel pairs (default 3) from
one 16-bit time base (up or up-down, period shadow, phase load from
`sync_i`), shadowed compares A and B per channel with a global update
lock, action qualifiers, a dead band per channel clamped to
`CFG.min_dead`, a shoot-through interlock as the last stage of every pair,
trip zones (one-shot and cycle-by-cycle on a synchronized, filtered path,
plus an asynchronous path that forces the outputs off with no clock), a
software force and ADC start-of-conversion events. Specification:
[doc/pwm/](doc/pwm/index.rst).

| target | required | measured |
|---|---|---|
| duty and dead time | exact to one clock against the model in every cycle | pins equal to the model in all 1,404,559 cycles of the default CFG's runs (bench pwm_top) and all 1,626,587 of the widest proved CFG's (bench pwm_top_wide) (`make test`); time base, dead band and interlock equal to their models in every cycle of their unit benches (`make test`) |
| trip, synchronized path | outputs off in at most 3 clocks | worst 3 clocks beyond the trip filter's own length over 542 measured trips (`make test`, benches pwm_top and pwm_top_wide) |
| trip, asynchronous path | outputs off with no clock edge | 4 of 4 with the clock stopped in each directed run (`make test`); routed pin to pin worst 195.0 ps at WC and 90.0 ps at BC against the SDC's 1,000 ps bound (`make pnr-pwm`) |
| shoot-through | high and low side never on together, by assertion in every cycle of every test and by proof | 0 cycles with both sides on, and 0 with a side on within the minimum dead time, in every run of both CFGs (`make test`); proved by k-induction for any register contents and inputs, for the interlock alone and for the whole block at the default and the widest CFG (`make formal`, the pwm_*_prove runs) |
| coverage | 90% of lines and branches per file and in total; the test plan's cover points | lines 335 of 335, branches 503 of 503 of rtl/pwm; 180 of 180 covergroup bins (`make coverage`) |
| mutants | 20 one-line faults, at most 2 waived | 19 killed, 1 waived as equivalent (a default assignment every path overwrites; proved by eqy), 0 survived (`make mutants`) |
| clock | 400 MHz on ASAP7, slow and fast corners, routed, no DRC, no negative setup or hold slack | met, with a minimum and a maximum delay on every port: 5,648 nets routed, 0 router DRC violations, worst setup slack +589.0 ps at WC and +910.3 ps at BC, worst hold slack +36.8 ps at WC and +8.3 ps at BC (input ports to flops, the worst hold paths; flops to output ports +253.8 and +125.0 ps); 5,992 cells, 725.4 um2, 49.9% utilisation (`make pnr-pwm`) |
| netlist | the flow's netlist passes a top-level test and starts from X with every output known | replay of a pwm_top run: 184,236 pin compares, 0 differences; from unknown values in Icarus every side off at the asynchronous reset and every output known (`make pnr-pwm`) |

## wdog

A windowed watchdog with its own clock: a 24-bit down-counter in the
watchdog domain (50 MHz, independent oscillator, power-on reset), held
twice with the second copy inverted and compared every watchdog clock;
service by a two-key sequence valid only inside the window; early warning;
a reset-request output held for a programmable number of watchdog clocks;
a reset-cause register that survives the system reset; a lock that only a
power-on reset opens; clock monitors on both sides; registers on the
companion blocks' bus in the bus domain (400 MHz, system reset). Commands
cross by a toggle handshake and the whole watchdog state comes back as a
handshake snapshot, both through `cmn_sync`; nothing else crosses.
Specification: [doc/wdog/](doc/wdog/index.rst).

| target | required | measured |
|---|---|---|
| violation response | within 2 watchdog clocks of the violating event | worst 1 watchdog clock over 6,083 violations (`make test`, bench wdog_top); proved by k-induction for any crossing input (`make formal`, wdog_core_prove) |
| service crossing | at most 4 watchdog clocks | worst 3 over 5,175 services (`make test`, bench wdog_top); 3 for every command of the unit bench (bench wdog_cmd_cdc) |
| counter readback | never torn | 0 torn of 49,508 COUNT reads, none older than the specification's bound (`make test`, bench wdog_top) |
| structural CDC check | every flop with the other domain in its input cone is a synchronizer's first stage or a listed handshake-enable register; a direct crossing fails | passes on the design (229 bus and 332 watchdog flops; 29 and 125 of them see the other domain, all allowed) (`make elab`, elab-wdog-cdc); each of 14 deliberate crossings on copies fails it |
| clocks | 400 MHz bus and 50 MHz watchdog clock on ASAP7, no negative slack before placement | worst setup slack +974.3 ps at WC on data pins, every check (crossings' 2,500 ps bounds included) +974.3 ps, BC hold -10.0 ps at one bus input pin with ideal clocks, before the flow's hold repair, so not met for hold (`make timing-wdog`); not placed or routed |

Also in `make test`: unit benches of the counter pair, the key and window
logic and both crossings (ratios 1:20 to 20:1, phase sweeps); the top
bench runs the two clocks at random ratios with drift, stops and restarts
each clock, asserts each reset alone and together, and runs the work
order's directed corners. `make coverage`: lines 225 of 225, branches 198
of 198 of rtl/wdog, 34 of 34 covergroup bins.

## brake

A dual-channel holding-brake driver: two command inputs, each channel
holding its own synchronized and filtered view of both; a discrepancy
timer; a high-side and a low-side sequencer (pull-in, then the low side
chops at the hold duty); readback of each switch within a settle time and
at the chop's stable points; periodic test pulses on each switch in turn;
a heartbeat monitor; two fault latches that turn both switches off the
clock after a detection and clear only by a keyed write while both
commands ask for engage (restart interlock); timing registers held once
per channel and compared, clamped to CFG floors and ceilings, with a
configuration lock. The two channels share no flop from command to
switch. Specification: [doc/brake/](doc/brake/index.rst).

| target | required | measured |
|---|---|---|
| fault to both switches off | at most 2 clocks | 1 clock, proved (`make formal`, brake_fault_prove); worst 1 clock over 257,146 detections in the random runs (`make test`, bench brake_top) |
| stuck-on switch | found within one test period | 39 of 39 stuck from the turn-on found within one period (`make test`, bench brake_top); a switch that sticks later in a release is found within T + (check - start), about 1.25 T (specification, Architecture rule 11) |
| stuck-off switch, broken feedback wire | found within the settle time | 25 of 25 exactly SETTLE_TIME after the turn-on (`make test`, bench brake_top) |
| no release without both commands | asserted every cycle of every test; proved by k-induction for any register contents and inputs | 0 of 1,286,560 cycles (`make test`, bench brake_top); proved (`make formal`, brake_safety_prove and brake_safety_prove_small) |
| one upset never energizes the coil uncommanded | zero cycles with both switches on while a command asks for engage, over every flop bit at several points or 2,000 draws; a proof where the solver manages | 0 of 6,048 upsets, every one of 756 flop bits at 8 workload points (`make test`, bench brake_upset); proved with one free single-bit upset of any of the block's 71 registers at any cycle (`make formal`, brake_oneflip_prove and _small, RTL level), and per channel with its own and every shared flop free (brake_upset_a_prove, brake_upset_b_prove) |
| discrepancy, settle, pull-in, hold duty, heartbeat times | exact to one clock against the model | every switch edge (3,220) and every `fault_o` rise (227) at the model's cycle (`make test`, bench brake_top) |
| clock | 400 MHz on ASAP7, no negative slack before placement | worst setup slack +803.4 ps at WC on data pins; BC hold -10.0 ps at one bus input pin with ideal clocks, before the flow's hold repair, so not met for hold (`make timing-brake`); not placed or routed |

## snslink

An SPI master that polls an absolute encoder or another sensor: SCK
divider (down to clk/4), CPOL and CPHA, chip select with programmable
setup, hold and gap, frames of 8 to 64 bits, an optional command word with
its own CRC, an optional start-bit wait with timeout (BiSS-like sensors),
MISO through the synchronizer and sampled a programmable number of clocks
after the SCK edge, a bit-serial CRC (width 3 to 16, polynomial, initial
value, final XOR, bit order and field position programmable), validity
checks (CRC, timeout, stuck MISO, sensor error and warning bits) with a
consecutive-error counter and a sticky link fault, single, periodic and
external triggers, and a double-buffered result with a frame counter.
Specification: [doc/snslink/](doc/snslink/index.rst).

| target | required | measured |
|---|---|---|
| CRC verdict | in the cycle after the last bit | 4,346 of 4,346 frames of the random runs (`make test`, bench snslink_top) |
| frame timing | setup, bits, hold, gap exact to one clock against the model in every mode | SCK, CS and MOSI equal to the model in 4,093,685 of 4,093,685 cycles, 4,348 frames and 4,295 gaps timed with 0 mismatches (`make test`, bench snslink_top); 1,949,124 cycles of the timing unit, 0 mismatches (bench snslink_timing) |
| corrupted frames | every one flagged in the random tests, no clean frame flagged | 1,425 of 1,425 corrupted frames flagged (bit flips, stuck MISO, no answer, missing and late start bit, sensor error bits), 0 of 2,762 clean frames flagged (`make test`, bench snslink_top) |
| CRC proof | the bit-serial CRC equals a behavioural CRC for every width and polynomial, frames up to 64 bits | equal for every width 3 to 16, polynomial, initial value, final XOR, reflection and message of 0 to 64 bits: a bounded check of depth 66 that covers every state of the harness (`make formal`, snslink_crc_equiv_load and snslink_crc_equiv_load_bit), and idle cycles change nothing (k-induction, snslink_crc_hold_prove) |
| clock | 400 MHz on ASAP7, no negative slack before placement | worst setup slack +504.5 ps at WC on data pins, every check +474.7 ps, BC hold -10.0 ps at one bus input pin with ideal clocks, before the flow's hold repair, so not met for hold (`make timing-snslink`); not placed or routed |

## Known issues

| item | reason |
|---|---|
| wdog, brake and snslink have no layout, no netlist tests and no mutant table; brake and snslink have no coverage figures | they are built and verified up to timing before placement (`make timing-<block>`); layout, netlist tests and mutants come with their releases, so `make pnr-<block>` fails for them at the netlist step; coverage of brake and snslink comes with their releases too (wdog's is in `make coverage`); brake's counters saturate at 2^28 - 1 clocks, which no run reaches, so its coverage needs an exclusion or a deposit bench first |
| echo_check 1.1 (program-store ECC, input-operand parity, diagnostics bus, comparator self-test, error forcing, program signature) is not built | release 1.0 leaves the program store and the forwarded input operands uncovered, as its specification documents |
| Verilator 5.052's `randomize()` with `dist` constraints depends on `+verilator+seed` as well as the object's seed | the same build and run line reproduce, but a random top-level run's stimulus can shift when the RTL changes (seed 3 of the top bench went from 6,348 to 6,203 retirements with the commit stage) |
| Concurrent assertions see reset only at clock edges | the two reset synchronizers (`ec_rst_sync`, `cmn_rst_sync`) track a raw reset between edges with a flag the reset sets at once; every other assertion is disabled by a synchronized reset, which stays low through the next edge after any pulse, or checks only states the reset forces (a future look-back deeper than the synchronizer's two stages under a synchronized reset could misfire after a pulse); pulses between edges are exercised in the cmn_rst_sync, ec_rst_sync, ec_out_ports and pwm_interlock benches and the reset_glitch cases of every top bench (por_glitch too for wdog); the companion top benches' models take a reset only at an edge, so those cases bring the model in line themselves |
| Verilator ignores the scope of `$assertoff` | the top bench's deliberate upsets turn all assertions off for the one edge after each flip |
| wdog, brake and snslink: hold is negative before placement | with a 0 ps minimum delay on the bus inputs and ideal clocks, one bus pin reaches its flop 10.0 ps sooner than the flop's hold time at BC (`make timing-<block>`); the stock flow repairs hold after the clock tree, which `make timing-<block>` does not reach, as the layouts of qei and pwm show (their input paths end at +6.8 and +8.3 ps at BC) |
| `ec_rst_sync`'s release assertion counts exactly two edges | a first stage that resolves late is legal in silicon but not in simulation; the top bench's reset_late_release forces it and turns all assertions off for the two edges around it (Verilator ignores `$assertoff`'s scope), so the write path is checked there by the bench's store and retirement checks alone |
| pwm's and brake's asynchronous pins are false-pathed to every register | `set_false_path -from <pins> -to [all_registers]` is wider than the first synchronizer flops it is for: a future direct use of such a pin in clocked logic would go untimed without a warning (snslink names the flops and stops the flow if they are missing) |
| The ec_pipe bench never has a load meet a taken branch in BR | the switch's drain guarantees BR is empty at a load, so the load-over-redirect priority is not exercised |
| Upsets while a fault is latched, during reset and its release, and in a run with a reset in operation are not drawn by the campaign | its upset-free workloads never fault and have no reset in operation; the recovery-load cases are covered by the top bench's directed upsets instead; the campaign's simulation is two-state |
| Two deliberate test bugs go unseen by the upset campaign: the checker's zero-flag compare removed, and `cfg_ack_o` taken from one switch copy | by design a single upset is caught by another compare first (the taken-flag compare one cycle later; the live switch-copy compare on `fault_o`); the unit benches catch both |
| Behaviour after a switch-copy upset, `ec_rst_sync`, and the two machines together with the control are not proved | the proofs cover the machines without upsets and the control units with the checker's verdict free; two planted bugs that only matter when the switch copies differ are caught only by `ec_top_compare` |
| `fault_o` and `cfg_ack_o` are compares of flops that change at the same edge | they may glitch for tens of picoseconds after an edge with no upset; both are synchronous outputs, timed against the next edge (specification, Interfaces) |
| A program write in the cycle reset asserts may leave one word undefined | the arrays and the store's write register have no reset and the ready flag that gates writes is cleared asynchronously, so the register may take that write in part (its address may mix with the previous write's); the host reloads after reset; simulation and the proofs do not model a partial take |
| The program store's write register has no reset | a deviation from the rule that every control flop is reset, for its valid bit and its two bank bits: with a reset, a write accepted in the cycle before a reset asserts would be lost without `prog_err_o` (the top bench's reset_after_write fails on such a copy); the masked request empties it at the first edge in reset, so every release finds it empty whatever its power-up value (assertion `a_register_empty_in_reset`, the guard proof) |
| The write register's bank-bit compare is checked by the unit bench alone | the upset campaign excludes the register with the program store, and no proof covers an upset in it; the ec_prog_store bench flips one bank bit through VPI between judgement and write and sees the write dropped with `prog_err_o` |
| Coverage exclusions are line ranges | an RTL edit that moves an assertion section or a default arm makes `make coverage` fail until `tests/echo_check/coverage.vlt` is updated; line coverage counts procedural code only |
| qei's missed/extra-count figure is taken on the target stretches only | free stretches (loads, index resets, reconfiguration) are judged by the model comparison alone; pin edges are applied only just after a clock edge, so metastability is not simulated; the directed `cmp_wrap` never reads CMP while it differs from CMP_SHADOW (mutant d06 is killed by a random run instead) |
| pwm's `CFG.trip_lock` defaults to 0 and no bench or proof sets it | with the default CFG software can disable every trip input (the board's CFG sets the floor); the model has no term for it; a default of 1 (trip input 0 locked) would need a model term and a third top-level CFG |
| The replay netlist tests compare the flow's netlist with the RTL in the default configuration, not with the bench's model | the flow synthesizes the default `CFG`; echo_check's and qei's top benches run another CFG, so their expected pins are recorded from an RTL copy in the default CFG (pwm's bench runs the default CFG); a flop whose reset was dropped is caught only by the start-from-unknown test |
| The store guard takes copy B's pending bank while B is pending | an upset of that captured bank leaves the real pending bank writable until the load: writes to it in drain cycles 1 to 4 land without `prog_err_o`, while `fault_o` is high from the upset on (switch-copy compare); a load-cycle write is dropped by the second check |
| brake: no cross-check of the two sequencers | a flip in a pull-in, chop or phase counter can shorten channel B's pull-in or shift its chop (the coil may not pull in and the brake drags); availability, not safety: no single flip energizes the coil (specification, Architecture) |
| brake: the upset campaign flips flops of the RTL, not of the synthesized netlist | a merge of per-channel twins in synthesis would be invisible to it; `elab-redundancy-brake` counts every twin after generic synthesis instead, and the flow's netlist keeps all 751 flops (counted by hand, not by a make target) |
| brake: 3,430 of 6,048 upset replays have not settled when their 1,500-cycle window ends | most latched a fault that the workload does not clear within the window; what those upsets do later is not observed |
| brake: the `cfg` and `latch` causes are reachable only by the unit bench and the upset campaign | they need two register copies or two latches to differ, which no pin or bus sequence makes |
| brake: the default-CFG proofs end undecided, not failed, on a planted fault | their first switch-on lies beyond the base case; the `_small` proofs on CFG_SMALL reach it at step 9 and give the counterexamples; the one-flip proof covers the RTL, not the netlist |
| brake: a switch that sticks on late in a release is found within T + (check - start), about 1.25 test periods | one check per period cannot do better; a switch stuck from its turn-on is found within one period, as required |
| wdog: a synchronizer's first stage never resolves late in simulation | the upper ends of the crossings' latency ranges (4 clocks) are accepted by the benches but never reached; the system reset's command window may in silicon be one cycle longer than simulated (specification, Architecture, Resets) |
| wdog: the two-clock SDC does not use `set_clock_groups -asynchronous` | in OpenSTA the clock groups cancel the crossings' `set_max_delay` bounds ("No paths found"); the crossings are bounded with `set_max_delay -ignore_clock_latency` both ways and hold between the clocks is false-pathed (specification, Interfaces) |
| wdog: only the counter and the enable are held twice | the configuration, the cause register, the reset-request and remaining-length registers are single flops; the CDC check looks at clocks, not at resets |
| wdog: RELOAD has no floor; a stopped watchdog clock only raises a status bit and an interrupt; COUNT reads 0 until the first snapshot after power-on | stated in the specification; RELOAD = 0 holds the reset request until a power-on reset |
| `cmn_tb_pkg`'s bus driver drives one cycle late after a wait other than its clocking block, and its watchdog counts bus edges | wdog's bench realigns on the clocking block and uses a reference-clock watchdog of its own |
| snslink: only the CRC unit is proved, by a bounded check, and its reference loop follows the RTL's algorithm | which frame bits reach the CRC (skip count, field position) is tested, not proved; a differently written reference did not finish in 5 minutes; the catalogue check values of the CRC bench cover the definition |
| snslink: software can turn off every check, and SCK resets low whatever the sensor's CPOL | no CFG floor holds the CRC, stuck or mask enables; a CPOL write just before a periodic tick or an external trigger can change SCK's idle level at the edge CS falls (specification, Registers: change CPOL with EN = 0) |
| snslink: one upset kind is exercised (the sampler's period count, in the directed orphan-frame runs) | the other counters' upsets are not defined by the specification; the design assertion that flags an orphan frame is off in those runs, and `a_timeout_needs_start_mode` also fires on an orphan verdict outside start-bit mode (only after an upset) |

## Tools

Verilator 5.052, slang 11, Verible, Yosys 0.69 with read_slang, SymbiYosys
0.68 with bitwuzla, lcov 2, OpenROAD and its flow scripts with the ASAP7
platform, Icarus Verilog 13. `.ci/run` installs make, gawk, g++, ccache
and lcov from Debian's packages and checks that the EDA tools are on PATH;
a missing tool fails the run.
