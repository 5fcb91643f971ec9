==========================
echo-check specification
==========================

echo-check is a self-checking control sequencer for a robot joint. A
five-stage pipelined engine runs the joint's safety program; a
non-pipelined shadow of the same machine re-executes every retired
instruction and compares it before any result may reach a pin.

The machine and its pipeline follow the Bronstein–Talcott pipelined-CPU
stuttering proof (Nqthm-1992 event script, 1994). Its names are used
throughout: sy-S (the specification circuit), sy-I (the pipeline), ivpc
(its virtual PC), sy-i-inv-1 to sy-i-inv-4 (the per-level invariants) and
src-cpu-correct (the main theorem: the pipeline's register file is a
stuttering of the specification's).

.. toctree::
   :maxdepth: 2

   architecture
   interfaces
   verification
