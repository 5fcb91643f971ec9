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

The watchdog, brake driver and sensor link companions are not built yet.

## Layout

| folder | content |
|---|---|
| rtl/<block>/ | RTL, one module a file; `<block>.f` is the file list every tool reads, `lint.vlt` the lint waivers |
| rtl/common/ | shared primitives of the companion blocks: register-bus structs (`cmn_pkg`), synchronizer and reset synchronizer wrappers |
| tests/<block>/unit/, tests/<block>/top/ | one self-checking bench per unit; the block's class-based top-level bench |
| tests/echo_check/upset/ | the single-bit upset campaign; its flop list is made at build time by `mk/upset.mk` |
| tests/echo_check/netlist/ | netlist tests of the flow's synthesized netlist (run by `make pnr`) |
| tests/common/ | bench code shared by the companion blocks (register-bus driver, report, watchdog) |
| tests/cases/ | run lists (`<bench>.runs`: one run a line, seed included), workloads, the mutant table |
| tests/fixtures/ | files from elsewhere (none yet) |
| tests/tools/ | the bench runner, the mutant runner and its candidate-line lister |
| formal/<block>/ | SymbiYosys proofs and their harnesses; `formal/echo_check/sva/` the concurrent SVA twins bound into the benches |
| flow/<block>/ | OpenROAD flow settings (`config.mk`) and constraints (`constraint.sdc`) for ASAP7; `flow/tools/` the flow report script |
| mk/ | make fragments: upset campaign, coverage, mutants, flow |
| doc/<block>/ | the specifications (reStructuredText) |

## Build and test

Tools: Verilator 5.052 (with verilator_coverage), slang, Verible
(verible-verilog-format), Yosys with read_slang, SymbiYosys with bitwuzla,
lcov, ccache (optional), Python 3, GNU make, a C++ compiler; for `make pnr`
and `make timing-<block>` the OpenROAD flow (`FLOW_HOME`) with its ASAP7
platform, and Icarus Verilog.

The test command (what CI runs):

    make lint test elab coverage formal mutants

| target | what it does |
|---|---|
| `make lint` | per block: Verilator `-Wall` and slang `-Weverything -Werror` on both views (simulation, and `-DSYNTHESIS`), waivers in `lint.vlt` and the Makefile; Verible format check of every `.sv` file |
| `make test` | builds and runs every bench on every line of its run list, benches side by side, with assertions on and random initial state; prints `test: N passed, N failed` and every `TARGET` figure the benches measured |
| `make test-<bench>` | one bench, e.g. `make test-ec_pipe`, `make test-echo_check_top`, `make test-qei_top`, `make test-echo_check_upset` |
| `make elab` | Yosys reads every block; fails on any latch, combinational loop, undriven or multiply driven net; and checks that generic synthesis keeps echo_check's redundant flops |
| `make coverage` | Verilator line and branch coverage of rtl/echo_check over every echo_check unit bench and the top bench (figures by lcov from the merged data), and the top bench's covergroups; fails below 90% on any file or in total, on a missing figure, on an unhit bin or on a failed run |
| `make formal` | every proof in `formal/*/`, four side by side; prints mode, depth, engine, result and time of each |
| `make mutants` | the 30 one-line RTL faults of `tests/cases/echo_check.mutants`, deliberate test bugs each applied to its own copy of the tree and run against the test named in its row |
| `make timing-<block>` | (outside CI) the stock flow through floorplan for a block with `flow/<block>/`; ten worst setup paths at WC before placement |
| `make pnr` | (outside CI) echo_check through detailed route; cells, area, utilisation, setup and hold WNS/TNS at WC and BC, routed nets, router DRC count; redundancy of the flow's netlist; netlist tests |

`.ci/run` installs the build prerequisites from Debian's packages, checks
the tools, runs the test command with `make -k` and ends with one
`N passed, N failed` line.

## echo_check

Version 1.0: every feature of the specification is built, and the
requirement's targets, `make pnr`, coverage, the proofs and the mutants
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
| single-bit upsets masked or flagged | at least 99% of 2,000, misses printed | 2,000 of 2,000 (100.00%), 0 misses, 30 of the masked latent; a focused run of 1,800 upsets on the rarely drawn windows (bank selects in a switch, switch copies, fault flops) has no miss (`make test`, bench echo_check_upset) |
| clock | 400 MHz on ASAP7, slow and fast corners, routed, no DRC, no negative setup or hold slack | met on the landed RTL: every one of 30,308 nets routed, 0 router DRC violations, worst setup slack +43.3 ps at WC and +1,104.6 ps at BC, worst hold slack +63.0 ps at WC and +26.6 ps at BC, TNS 0; 31,698 cells, 4,640.2 um2, 46.7% utilisation (`make pnr`); the flow's netlist keeps every redundant flop and passes the replay and start-from-unknown tests (`make pnr`) |

### What works now

- Every unit of the specification is in RTL: ec_pkg, ec_alu, ec_regarray,
  ec_prog_store, ec_vpc, ec_pipe, ec_shadow, ec_switch_ctrl (two copies),
  ec_fault_ctrl, ec_out_ports (three copies, each behind its own commit
  register), ec_rst_sync and the echo_check top level with the ports
  above.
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
  during reset, a reset in every switch state, a fault of each cause, and
  recovery by one clearing switch from a bank-select or switch-copy
  upset).
- The upset campaign (`make test`, bench echo_check_upset): 2,000 upsets
  drawn over the 1,371 flop bits of the synthesized netlist that the
  specification does not exclude, injected through VPI with no hook in
  the RTL, each classed against the upset-free run (specification, Upset
  campaign).
- `make coverage`: 80 runs (55 unit-bench, 25 top-level), all pass;
  lines 217 of 217 (100.0%) and branches 719 of 719 (100.0%) of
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

A quadrature encoder interface: synchronized, inverted and swapped A, B
and Z lines, a glitch filter (prescaler 1 to 256, depth 2 to 16), x1, x2,
x4, direction, up and down counting with phase-error detection, a 32-bit
position with wrap at a maximum and four reset modes, gated index capture,
a shadowed compare with an output pulse, a unit timer and an edge-period
capture timer, all on the companion blocks' register bus with
write-one-to-clear status and an interrupt. Specification:
[doc/qei/](doc/qei/index.rst).

| target | required | measured |
|---|---|---|
| legal transitions counted | every one, when each A/B state lasts at least N x P + 2 clocks; zero missed or extra over the random runs | 0 missed and 0 extra over 85,854 transitions in the 7 random and target runs (`make test`, bench qei_top) |
| glitches | none shorter than N x P clocks counted | 0 of 3,933 glitches counted (`make test`, bench qei_top); the filter alone passed 0 of 18,809 short pulses and missed 0 of 29,992 long levels (`make test`, bench qei_filter) |
| position, captures and velocity | equal to the model in every cycle they are read | 3,701,689 of 3,701,689 reads equal (`make test`, bench qei_top) |
| clock | 400 MHz on ASAP7 | before placement only: worst setup slack +824.5 ps at WC (`make timing-qei`); the block's layout is not run |

## pwm

A PWM generator: `CFG.num_ch` channel pairs (default 3) from one 16-bit
time base (up or up-down, period shadow, phase load from `sync_i`),
shadowed compares A and B per channel with a global update lock, action
qualifiers, a dead band per channel clamped to `CFG.min_dead`, a
shoot-through interlock as the last stage of every pair, trip zones
(one-shot and cycle-by-cycle on a synchronized, filtered path, plus an
asynchronous path that forces the outputs off with no clock), a software
force and ADC start-of-conversion events. Specification:
[doc/pwm/](doc/pwm/index.rst).

| target | required | measured |
|---|---|---|
| duty and dead time | exact to one clock against the model in every cycle | pins equal to the model in all 1,403,582 cycles of the 8 top-level runs (`make test`, bench pwm_top); time base, dead band and interlock equal to their models in every cycle of their unit benches (`make test`) |
| trip, synchronized path | outputs off in at most 3 clocks | worst 3 clocks beyond the trip filter's own length over 79 measured trips (`make test`, bench pwm_top) |
| trip, asynchronous path | outputs off with no clock edge | 4 of 4 with the clock stopped (`make test`, bench pwm_top) |
| shoot-through | high and low side never on together, by assertion in every cycle of every test and by proof | 0 cycles with both sides on, and 0 with a side on within the minimum dead time, in every run (`make test`); proved by k-induction for any register contents and inputs, for the interlock alone and for the whole block at the default and the widest CFG (`make formal`, the pwm_*_prove runs) |
| clock | 400 MHz on ASAP7 | before placement only: worst setup slack +759.1 ps at WC (`make timing-pwm`); the block's layout is not run |

## Known issues

| item | reason |
|---|---|
| The 400 MHz margin at WC is thin | +43.3 ps of 2,500 ps after routing (`make pnr`); should a change miss, the next fix is the checker's next PC from the retire slot's zero flag (specification, Implementation) |
| The watchdog, brake driver and sensor link companion blocks are not built | not yet developed; qei and pwm are the first two |
| qei and pwm have no layout | only synthesis and timing before placement have been run (`make timing-qei`, `make timing-pwm`); their layouts come with their releases |
| Verilator 5.052's `randomize()` with `dist` constraints depends on `+verilator+seed` as well as the object's seed | the same build and run line reproduce, but a random top-level run's stimulus can shift when the RTL changes (seed 3 of the top bench went from 6,348 to 6,203 retirements with the commit stage) |
| Concurrent assertions see reset only at clock edges | benches hold every reset across at least one edge; a reset pulse between two edges is exercised only in the ec_rst_sync, ec_out_ports and pwm_interlock benches; `cmn_rst_sync`'s release assertion would misread such a pulse |
| Verilator ignores the scope of `$assertoff` | the top bench's deliberate upsets turn all assertions off for the one edge after each flip |
| The ec_pipe bench never has a load meet a taken branch in BR | the switch's drain guarantees BR is empty at a load, so the load-over-redirect priority is not exercised |
| Upsets while a fault is latched, during reset and its release, and in a run with a reset in operation are not drawn by the campaign | its upset-free workloads never fault and have no reset in operation; the recovery-load cases are covered by the top bench's directed upsets instead; the campaign's simulation is two-state |
| Two deliberate test bugs go unseen by the upset campaign: the checker's zero-flag compare removed, and `cfg_ack_o` taken from one switch copy | by design a single upset is caught by another compare first (the taken-flag compare one cycle later; the live switch-copy compare on `fault_o`); the unit benches catch both |
| Behaviour after a switch-copy upset, `ec_rst_sync`, and the two machines together with the control are not proved | the proofs cover the machines without upsets and the control units with the checker's verdict free; two planted bugs that only matter when the switch copies differ are caught only by `ec_top_compare` |
| `fault_o` and `cfg_ack_o` are compares of flops that change at the same edge | they may glitch for tens of picoseconds after an edge with no upset; both are synchronous outputs, timed against the next edge (specification, Interfaces) |
| A program write in the cycle reset asserts may leave its word undefined | the arrays have no reset and the ready flag that gates writes is cleared asynchronously; the host reloads after reset |
| Coverage exclusions are line ranges | an RTL edit that moves an assertion section or a default arm makes `make coverage` fail until `tests/echo_check/coverage.vlt` is updated; line coverage counts procedural code only |
| qei's missed/extra-count figure is taken on the target stretches only | free stretches (loads, index resets, reconfiguration) are judged by the model comparison alone; pin edges are applied only just after a clock edge, so metastability is not simulated; one non-default CFG is run at top level |
| pwm's top bench runs the default CFG only; `CFG.trip_lock` defaults to 0 | the widest CFG is proved but not simulated; with the default CFG software can disable every trip input (the board's CFG sets the floor); the asynchronous trip path is checked for logic, its pin-to-pin delay only in one hand run of the flow (92 ps) |
| pwm's proof scripts and top bench repeat `rtl/pwm/pwm.f`'s file list | a new RTL file must be added in four places |
| The replay netlist test compares the flow's netlist with the RTL in the default configuration, not with the bench's model | the flow synthesizes the default `CFG`, whose SAFE_OUT differs from the one the top bench uses, so its expected pins are recorded from an RTL run |
| The store guard takes copy B's pending bank while B is pending | an upset of that captured bank can leave the real pending bank writable for one cycle, in which `fault_o` rises from the switch-copy compare |

## Tools

Verilator 5.052, slang 11, Verible, Yosys 0.69 with read_slang, SymbiYosys
0.68 with bitwuzla, lcov 2, OpenROAD and its flow scripts with the ASAP7
platform, Icarus Verilog 13. `.ci/run` installs make, gawk, g++, ccache
and lcov from Debian's packages and checks that the EDA tools are on PATH;
a missing tool fails the run.
