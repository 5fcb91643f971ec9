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

The specification is in [doc/echo_check/](doc/echo_check/index.rst)
(reStructuredText): architecture, unit interfaces and the test plan.

## Layout

| folder | content |
|---|---|
| rtl/echo_check/ | RTL, one module a file; `echo_check.f` is the file list every tool reads; `lint.vlt` the lint waivers |
| tests/echo_check/unit/ | one self-checking bench per unit |
| tests/echo_check/top/ | top-level class-based random and directed bench |
| tests/cases/ | run lists (`<bench>.runs`: one run a line, seed included) and directed inputs |
| tests/fixtures/ | files from elsewhere (none yet) |
| formal/echo_check/ | SymbiYosys proofs and their harness |
| doc/echo_check/ | the specification |

## Build and test

Tools: Verilator 5.052, slang, Verible (verible-verilog-format), Yosys
with read_slang, SymbiYosys with yices/bitwuzla/boolector, GNU make, a C++
compiler.

The test command (what CI runs):

    make lint test elab

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` with `rtl/echo_check/lint.vlt`, slang `-Weverything -Werror` (package-unused waivers in the Makefile), Verible format check of every `.sv` file |
| `make test` | builds and runs every bench on every line of its run list, with assertions on and random initial state; prints `test: N passed, N failed` and every `TARGET` figure the benches measured |
| `make test-<bench>` | one bench, e.g. `make test-ec_pipe`, `make test-echo_check_top` |
| `make elab` | Yosys reads the whole design; fails on any latch, combinational loop, undriven or multiply driven net |
| `make formal` | every proof in `formal/echo_check/`; prints mode, depth, engine and result of each (not part of CI yet) |

`.ci/run` installs the build prerequisites, checks the tools, runs
`make -k lint test elab` and ends with one `N passed, N failed` line.

## Ports

| port | dir | type | meaning |
|---|---|---|---|
| clk_i | in | logic | the one clock |
| rst_ni | in | logic | asynchronous reset, active low, released through a synchronizer |
| prog_req_i | in | prog_req_t | program write: valid, bank, addr[5:0], data[31:0] |
| prog_err_o | out | logic | one-cycle pulse: a write aimed at an active or pending bank was dropped |
| cfg_req_i | in | cfg_req_t | switch request: valid, bank, entry_pc[5:0], clear |
| cfg_ack_o | out | logic | switch done; high from cycle 6 until valid is sampled low |
| in_i | in | [8][16] | input ports, sampled every cycle |
| out_o | out | [8][16] | output ports: voted registers, SAFE_OUT at reset, fault and clear |
| fault_o | out | logic | a mismatch was latched |
| fault_cause_o | out | fault_cause_t | causes of the first mismatching cycle: switch, PC, write data, write address |

Parameters: `CFG` (`ec_pkg::ec_cfg_t`, with `safe_out[k]` per output
port), and the type parameters `prog_req_t` and `cfg_req_t`, defaulting to
the package's structs.

## Targets

The requirement's figures; each measured figure names the make target
that measured it.

| target | required | measured |
|---|---|---|
| cycles to the n-th retirement | exactly n + fill latency (3) + 4 per taken branch | exact on every retirement of every random run: 112,179 retirements over the 8 random top-level runs (`make test`, bench echo_check_top), and on every retirement of the 10 ec_pipe runs (`make test`, bench ec_pipe) |
| cfg_ack_o after cfg_req_i | within 6 cycles | worst 6 cycles over 1,590 switches in the 8 random top-level runs (`make test`, bench echo_check_top) and over every switch of the ec_switch_ctrl unit bench (`make test`) |
| single-bit upsets masked or flagged | at least 99% of 2,000, misses printed | not measured: the upset campaign is not built (known issues) |
| clock | 400 MHz on ASAP7, slow and fast corners, routed | not measured: no `make pnr` yet (known issues) |

## What works now

- Every unit of the specification is in RTL: ec_pkg, ec_alu, ec_regarray,
  ec_prog_store, ec_vpc, ec_pipe, ec_shadow, ec_switch_ctrl (two copies),
  ec_fault_ctrl, ec_out_ports, ec_rst_sync and the echo_check top level
  with the ports above.
- `make lint` (Verilator `-Wall`, slang, Verible format) and `make elab`
  (no latch, loop, undriven or multiply driven net; the redundant flops
  survive a generic synthesis) pass.
- `make test`: ten unit benches, one per unit, and the class-based top-level bench,
  all self-checking against independent models on fixed seeds
  (`tests/cases/`), from random initial state with assertions on. The top
  bench runs constrained-random programs weighted toward hazards at
  distance one to three, dense branching, inputs changing every cycle,
  switches at random cycles (with and without clear, either bank, during
  branches and program loads), resets in operation, protocol violations
  on `cfg_req_i` and writes aimed at the active or pending bank; and the
  directed tests of the specification (branch to itself, OUT write in a
  squashed slot, switch as a branch resolves, same-cycle read and write,
  IN write then read, guarded writes, fields changing while pending, a
  forced fault with non-clearing and clearing switches).
- The concurrent SVA twins of the proof properties
  (`formal/echo_check/sva/`) are bound into the ec_pipe and top-level
  runs.
- `make formal` (not part of CI): proved by k-induction (smtbmc with
  bitwuzla), with arbitrary program contents, inputs, fetch-stop patterns,
  loads and program writes within the store's rules:
  - `ec_core_mismatch`: without an upset the checker never reports a
    mismatch, for ec_pipe, ec_shadow, ec_prog_store and ec_vpc together,
    strengthened by the reference's per-level invariants sy-i-inv-1 to
    sy-i-inv-4 restated for this design, equal register files and banks,
    ghost slot PCs and the checker PC against vpc;
  - `ec_vpc_slots`: the restated virtual PC on its own;
  - `ec_vpc_shadow_pc`: the checker's PC equals vpc in every cycle;
  - `ivpc_no_bubble`: the reference's ivpc is right when fetch never stops;
  - `ivpc_reference_xfail`: the reference's ivpc fails with a drain
    bubble; the solver must find the counterexample (its trace is the
    cycle table in the specification);
  - `ec_core_cover`: seven cover points reached (non-vacuity).
  Not proved: the switch, fault, output-port and reset units and the top
  wiring; behaviour under an upset (see the specification, Verification).

## Known issues

| item | reason |
|---|---|
| Upset campaign (2,000 single-bit upsets, at least 99% masked or flagged) not built | not yet developed; the target is unmeasured |
| `make pnr` not built; 400 MHz on ASAP7 unmeasured | not yet developed; no layout or timing has been run. From structure, the checker step (store read, register read, ALU, compare, output-port enables) is the deepest path |
| `make coverage` and `make mutants` not built | not yet developed |
| The redundancy (three output copies, three reset synchronizer chains, two fault flops) relies on `(* keep *)` | `make elab` checks it in a generic Yosys synthesis, not in the flow's netlist, which has not been built |
| The ec_pipe bench never has a load meet a taken branch in BR | the switch's drain guarantees BR is empty at a load, so the load-over-redirect priority is not exercised |
| A program write during reset is written | the arrays and their write path have no reset; the specification does not say, and the behaviour is documented in the interfaces |
| Concurrent assertions see reset only at clock edges | benches hold every reset across at least one edge; a reset pulse between two edges is exercised only in the ec_rst_sync and ec_out_ports benches |
| Verilator ignores the scope of `$assertoff` | the top bench's deliberate upset turns all assertions off for the one edge after the flip |
| The ec_fault_ctrl and top-level benches keep their own clock, watchdog and error report | the other unit benches share `tests/echo_check/common/`; these two were not moved to it yet |

## Tools

Verilator 5.052, slang 11, Verible, Yosys 0.69 with read_slang, SymbiYosys
0.68 with bitwuzla. `.ci/run` installs make, gawk, g++ and ccache from
Debian's packages and checks that the EDA tools are on PATH; a missing
tool fails the run.
