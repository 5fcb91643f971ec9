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
| clock | 400 MHz on ASAP7, slow and fast corners, routed, no DRC, no negative setup or hold slack | PNR_ROW |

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
- `make coverage`: COV_ROW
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
| legal transitions counted | every one, when each A/B state lasts at least N x P + 2 clocks; zero missed or extra over the random runs | QEI_COUNT |
| glitches | none shorter than N x P clocks counted | QEI_GLITCH |
| position, captures and velocity | equal to the model in every cycle they are read | QEI_READS |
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
| duty and dead time | exact to one clock against the model in every cycle | PWM_DUTY |
| trip, synchronized path | outputs off in at most 3 clocks | PWM_TRIP |
| trip, asynchronous path | outputs off with no clock edge | PWM_ASYNC |
| shoot-through | high and low side never on together, by assertion in every cycle of every test and by proof | PWM_SHOOT |
| clock | 400 MHz on ASAP7 | before placement only: PWM_TIMING (`make timing-pwm`); the block's layout is not run |

## Known issues

| item | reason |
|---|---|
KNOWN_ROWS

## Tools

Verilator 5.052, slang 11, Verible, Yosys 0.69 with read_slang, SymbiYosys
0.68 with bitwuzla, lcov 2, OpenROAD and its flow scripts with the ASAP7
platform, Icarus Verilog 13. `.ci/run` installs make, gawk, g++, ccache
and lcov from Debian's packages and checks that the EDA tools are on PATH;
a missing tool fails the run.
