==========================
echo-check specification
==========================

echo-check is a self-checking control sequencer for a robot joint. A
five-stage pipelined engine runs the joint's safety program; a
non-pipelined shadow of the same machine re-executes every retired
instruction and compares it before any result may reach a pin.

================ ===========================================================
item             figure
================ ===========================================================
version          1.0
clock            one, 400 MHz on ASAP7
reset            ``rst_ni``, active low, asserted asynchronously, released
                 through a two-flop synchronizer
program store    two banks of 64 x 32 bits; a write through ``prog_req_i``
                 is judged when presented and, if its bank is neither run
                 by a machine nor pending for a switch, lands through a
                 write register at the end of the next cycle
registers        R0-R15 (16 bits) and OUT0-OUT7 in each machine
input ports      IN0-IN7 (16 bits), sampled every cycle
output ports     OUT0-OUT7 (16 bits), voted; changed only by a checked
                 retirement, SAFE_OUT at reset and while faulted
switch           ``cfg_req_i`` to ``cfg_ack_o`` in six cycles
================ ===========================================================

The machine and its pipeline follow the Bronstein–Talcott pipelined-CPU
stuttering proof (Nqthm-1992 event script, 1994). Its names are used
throughout: sy-S (the specification circuit), sy-I (the pipeline), ivpc
(its virtual PC), sy-i-inv-1 to sy-i-inv-4 (the per-level invariants) and
src-cpu-correct (the main theorem: the specification's register file,
stuttered in the cycles the pipeline does not advance, equals the
pipeline's).

============================================== ==============================================
page                                           content
============================================== ==============================================
`Architecture <architecture.rst>`_             units, instruction set, pipeline, virtual PC,
                                               checker, program store, switch, fault, output
                                               ports, upset policy, targets
`Interfaces <interfaces.rst>`_                 ports, parameters and timing of echo_check,
                                               the package, every unit's ports, the wiring
`Verification <verification.rst>`_             unit and top-level tests, proofs, coverage,
                                               mutants
`Upset campaign <upset.rst>`_                  single-bit upset campaign: method, population,
                                               exclusions, window, classes, figures, misses,
                                               deliberate test bugs
`Implementation <implementation.rst>`_         flow settings, constraints, I/O budgets,
                                               timing exception, timing and layout figures
============================================== ==============================================
