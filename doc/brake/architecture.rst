============
Architecture
============

Cycle c is the clock period that ends with a rising edge. A value "in
cycle c" is a register's output during c, or a combinational function of
such outputs and of the inputs sampled at the edge that ends c. A
register "written at the end of c" shows its new value in cycle c + 1.
Primed names (``x'``) are the value of ``x`` in the next cycle.
``sat(x + 1)`` is an increment that stops at the largest value of the
register's width; every other sum and comparison is in integers, with
no wrap. Logical values: a command is 1 for *release* and 0 for
*engage*; a switch output and a feedback are 1 for *on* (conducting).

The coil is energized only when both switches are on. Everything below is
arranged so that each switch output depends only on flops of its own
channel, plus signals that can only turn it off.

Block diagram
=============

::

                       reg_req_i ──► brake_regs ──► reg_rsp_o, irq_o
                                      │ timing A copy │ timing B copy │ hb_timeout
                                      │ clear (keyed) │ cfg mismatch  │
   ══ channel A (owns every flop in this lane) ═════════════════════════════════
   cmd_a_i ─┬► brake_cmd_in A: cmn_sync + filter of cmd_a, cmd_b; discrepancy
   cmd_b_i ─┼─┐     │ release_A, engage_A                    │ disc_a
            │ │     ▼                                        │
            │ │  brake_seq A (no chop) ── sw_a_q ───────────────────────► sw_a_o
            │ │     │ run_A ▲ tp_A   │ sw, chop, stable      │
            │ │     ▼       │        ▼                       │
            │ │  brake_tpulse A   brake_readback A ◄─ fb_a_i │ rb_a, tp_a
            │ │     ▲ fb_a (filtered) ┘                      │
   ══ channel B (owns every flop in this lane) ═════════════════════════════════
            └─┴► brake_cmd_in B: its own cmn_sync + filter of both commands
                    │ release_B, engage_B                    │ disc_b
                    ▼                                        │
                 brake_seq B (hold chop) ── sw_b_q ──────────────────────► sw_b_o
                    │ run_B ▲ tp_B   │ sw, chop, stable      │
                    ▼       │        ▼                       │
                 brake_tpulse B   brake_readback B ◄─ fb_b_i │ rb_b, tp_b
   ═════════════════════════════════════════════════════════════════════════════
   hb_i ──► brake_heartbeat ── hb ───────────────────────────┤
                                                             ▼
                 brake_fault: detections ─► det_any ─► latch_a, latch_b (one flop
                 each, reset to 1), cause record; kill_A = latch_a | det_any,
                 kill_B = latch_b | det_any ──► the two sequencers (off only)

Each command pin goes to two synchronizers, one in each channel: channel A
and channel B each hold their own *view* of both commands. Channel X's
switch turns on only if X's view shows both commands at release and X's
fault latch is clear. An upset in one channel can corrupt that channel's
view, state or latch, but the other channel's switch still follows its
own intact view, so the coil cannot be energized while either command is
at engage. Shared logic (heartbeat monitor, detection OR, cause record,
register decode, status) reaches the switches only through ``kill``,
which can only turn them off.

Units
=====

================ ========== =================================================
unit             copies     job
================ ========== =================================================
brake_pkg        package    widths, states, cause record, register map, key,
                            timing set, CFG struct and its rules
brake_filter     6          level filter of one synchronized pin (used for
                            the four command views and the two feedbacks)
brake_cmd_in     2 (A, B)   one channel's view of both commands: two
                            synchronizers, two filters, release and engage,
                            discrepancy timer
brake_seq        2 (A, B)   sequencer: off, pull-in, hold; channel B chops;
                            the switch output register
brake_readback   2 (A, B)   feedback synchronizer and filter, settle timer,
                            compare with the switch output
brake_tpulse     2 (A, B)   test-pulse schedule of one switch and the check
                            that its feedback fell
brake_heartbeat  1          heartbeat synchronizer, toggle detect, timeout
brake_fault      1          detection OR, the two fault latches, the cause
                            record, the restart interlock's clear
brake_regs       1          bus decode, timing registers held twice (one copy
                            per channel), lock, key, status, interrupt
brake            top        wiring, reset synchronizer
================ ========== =================================================

Reset
=====

``rst_ni`` passes the two-flop reset synchronizer (``cmn_rst_sync``): the
internal reset asserts with ``rst_ni`` at once and releases at the second
rising edge that sees ``rst_ni`` high. Every flop of the block has an
asynchronous reset from it. While in reset:

- ``sw_a_o`` and ``sw_b_o`` are 0 (the switch flops reset to off,
  asynchronously, with no clock needed);
- both fault latches are 1 and CAUSE and STATUS hold POR: after every
  reset the brake stays engaged until software clears the fault with the
  key while both commands are at engage (the restart interlock applies to
  power-up too);
- synchronizers and filters hold 0 (engage, off), every counter is 0,
  both sequencers are OFF, the timing registers hold their CFG reset
  values, LOCK, IRQ_EN and the interrupt are 0.

Timing rules
============

``F_c`` = ``CFG.cmd_filt``, ``F_f`` = ``CFG.fb_filt``. The register values
below are the clamped values held in the channel's own copy; a write in
cycle w is used from w + 1 on.

1. **Synchronizer.** Every pin passes a two-flop ``cmn_sync``: the value
   sampled at the end of cycle c is the synchronized value ``s`` in cycle
   c + 2.

2. **Filter** (``brake_filter``, length L, registers ``level`` and
   ``run``, both reset 0)::

     level' = s                 if s != level and run >= L - 1
              level             otherwise
     run'   = 0                 if s == level or run >= L - 1
              run + 1           otherwise

   The output changes after L consecutive cycles in which ``s`` differs
   from it: a pin level sampled at the end of c, c + 1, ..., c + L - 1
   (and different from the output) shows at the filter output in cycle
   c + 2 + L. A pulse of fewer than L samples never passes.

3. **Command views.** Channel X's view is ``cmd_X[A]``, ``cmd_X[B]``
   (filtered, length ``F_c``); ``release_X = cmd_X[A] and cmd_X[B]``;
   ``engage_X = not cmd_X[A] and not cmd_X[B]``. Both channels' views are
   equal in simulation (two ideal synchronizers); in silicon they may
   differ by one cycle around a command edge.

4. **Discrepancy** (per channel, its own view, register ``dcnt`` reset 0)::

     disc       = cmd_X[A] != cmd_X[B]
     dcnt'      = sat(dcnt + 1) if disc, else 0
     disc_fault = disc and dcnt >= DISC_TIME

   A discrepancy of exactly DISC_TIME cycles is tolerated; if it is still
   present in its (DISC_TIME + 1)-th cycle s + DISC_TIME (s its first
   cycle), that cycle is the detection cycle.

5. **Sequencer** (per channel; registers ``state``, ``pcnt``, ``scnt``,
   ``phase``, ``sw``, ``chop``, ``stable``, reset OFF and 0; P =
   PULLIN_TIME, S = HOLD_STEP, D = HOLD_DUTY, N = 32 steps; channel A has
   no chop: its ``scnt``, ``phase``, ``chop`` and ``stable`` stay 0)::

     go      = release_X and not kill_X
     state'  = OFF      if not go
               PULLIN   if go and state = OFF
               HOLD     if go and state = PULLIN and pcnt >= P - 1
               state    if go and state is PULLIN or HOLD otherwise
               OFF      if go and state is the unused encoding
     pcnt'   = sat(pcnt + 1) if go and state = PULLIN, else 0
     stay    = go and state = HOLD                       (B only)
     wrap    = scnt >= S - 1
     scnt'   = (0 if wrap else scnt + 1) if stay, else 0
     phase'  = (phase if not wrap; 0 if phase >= N - 1; else phase + 1)
               if stay, else 0
     on      = go and (state = PULLIN or state = HOLD and (A or phase < D))
     sw'     = on and not tp_X
     chop'   = go and state = HOLD                       (B only)
     stable' = go and state = HOLD and wrap
               and (phase = D - 1 or phase = N - 1)      (B only)

   ``sw`` is the switch output itself (``sw_a_o``, ``sw_b_o``): a flop,
   no gate after it. ``run_X = (state = PULLIN or state = HOLD)``.

   The unused state encoding is reachable only by an upset. It is off
   (``on`` = 0, ``run_X`` = 0) and leads to OFF in the next cycle, never
   to a stuck state; a release still present then starts a new pull-in
   from OFF (rule 6). It is not a detection of its own: the channel is off
   for two cycles, the safe side.

6. **Release.** If ``go`` first holds in cycle r (state OFF): state is
   PULLIN in r + 1 .. r + P, HOLD from r + P + 1; the switch is on from
   r + 2. From the pins: both commands sampled at release at the end of
   cycle c (after being at engage long enough) give ``release_X`` in
   c + 2 + F_c and the switch on in c + 4 + F_c.

7. **Pull-in and hold.** Both switches are full on for the P cycles
   r + 2 .. r + P + 1. Channel A then stays on. Channel B chops with
   period 32 S cycles: the hold begins with an on-interval, so the switch
   is on for D S cycles, off for (32 - D) S cycles, and so on; the first
   on-interval joins the pull-in (B is on r + 2 .. r + P + 1 + D S).

8. **Chop stable points.** ``stable`` is 1 in the last cycle of each on-
   and each off-interval of channel B's switch in the hold (the cycle
   before it changes); ``chop`` is 1 in every cycle whose switch value
   comes from the hold chop. The readback of B compares only at stable
   points while ``chop`` is 1.

9. **Engage.** If ``release_X`` falls in cycle e, the switch is 0 in e + 1
   and state is OFF in e + 1. Both channels' views fall in the same cycle
   in simulation, so both switches go off together; in silicon they may go
   off a cycle apart (rule 3). From the pins: the first engage
   sample at the end of c gives the switch off in c + 3 + F_c.

10. **Readback** (per switch; feedback filtered with length ``F_f``,
    registers ``sw_d`` and ``age``, reset 0; ``fb`` the filtered
    feedback)::

      change   = sw != sw_d
      age_now  = 0 if change, else age
      age'     = 1 if change, else sat(age + 1)
      sw_d'    = sw
      rb_fault = age_now >= SETTLE_TIME and fb != sw
                 and (not chop or stable)

    After a switch change in cycle c (c is the first cycle of the new
    value), the feedback must equal the switch from c + SETTLE_TIME on;
    the earliest detection cycle is c + SETTLE_TIME. Outside the hold
    chop it is compared in every cycle from then on, also while engaged.
    A stuck-off switch, or a broken feedback wire read as 0, is detected
    in cycle c + SETTLE_TIME after a turn-on; a wire breaking while the
    switch is steadily on (outside the hold chop) is detected when the
    filtered feedback falls, 2 + F_f cycles after the pin. The feedback
    latency inside the block is 2 + F_f cycles, hence ``CFG.settle_min >=
    F_f + 2``; SETTLE_TIME must also cover the switch's and the feedback
    circuit's own delay in clocks (at ``settle_min`` a feedback that
    answers one clock late is a mismatch).

11. **Test pulses** (per switch, registers ``tcnt``, ``pend``, ``fell``,
    reset 0; T = TP_PERIOD, W = TP_WIDTH, Q = T >> 2, H = T >> 1)::

      start   = Q            (A)      Q + H    (B)
      check   = H - 1        (A)      T - 1    (B)
      tcnt'   = (0 if tcnt >= T - 1 else tcnt + 1) if run_X, else 0
      tp_X    = run_X and start <= tcnt < start + W
      pend'   = run_X and (tcnt = start or (pend and tcnt != check))
      fell'   = run_X and pend and tcnt != check and (fell or not fb)
      tp_fault = run_X and pend and tcnt = check and fb and not fell

    ``tcnt`` is 0 in the first cycle of a release (r + 1) and counts the
    cycles of the release modulo T. Channel A's pulse holds its switch off
    for the W cycles with ``tcnt`` in Q + 1 .. Q + W, channel B's in
    Q + H + 1 .. Q + H + W: one switch at a time, in turn, also during the
    pull-in and the hold chop. The feedback must be seen 0 in at least one
    cycle with ``tcnt`` from start + 1 to check; otherwise the check cycle
    is the detection cycle. In a release with a switch stuck on from its
    start, A is found in cycle r + H and B in cycle r + T, within the first
    test period (B earlier, by the readback at a chop stable point, when
    its hold has had an off-interval by then). A switch that sticks later is found at a check cycle: if
    it sticks after its feedback was already seen low in the present
    window, that check passes and the next one fails, so the bound is
    T + (check - start) cycles after it sticks, about 1.25 T (A: T + H - 1
    - Q; B: T - 1 - Q - H + T). A release that ends before a check cancels
    it.

12. **Heartbeat** (synchronized input ``hs``, registers ``hd``, ``hcnt``,
    reset 0; HB = HB_TIMEOUT)::

      edge     = hs != hd
      hd'      = hs
      hcnt'    = 0 if edge, else sat(hcnt + 1)
      hb_fault = not edge and hcnt >= HB

    A toggle of ``hb_i`` sampled at the end of c is an edge in c + 2.
    After an edge in cycle e, HB cycles without an edge are tolerated and
    cycle e + HB + 1 is the detection cycle if it has no edge either.
    After reset ``hcnt`` = 0: the first cycle counts as the first one
    without an edge. The heartbeat is watched while engaged too.

13. **Fault controller.** The detections of cycle t are ``det`` =
    {disc_a, disc_b, rb_a, rb_b, tp_a, tp_b, hb, cfg, latch} with
    ``cfg`` = the two timing copies differ and ``latch`` = latch_a !=
    latch_b. ``det_any`` = OR of them; the cycle with ``det_any`` = 1 is
    the detection cycle d::

      kill_X   = latch_X or det_any
      latch_X' = 1 if det_any, else latch_X and not (clear and engage_X)

    ``kill_X`` enters the sequencer's ``go``, so both switch outputs are 0
    in d + 1 (1 clock; the requirement is at most 2). Both latches are 1
    from d + 1; they stay set through any command sequence until a keyed
    clear.

14. **Keyed clear and restart interlock.** ``clear`` is 1 in cycle w when
    the request of cycle w is a write of ``CLEAR_KEY`` to CLEAR with all
    four strobes, and both views show both commands at engage
    (``engage_A and engage_B``); otherwise the write is a bus error and
    clears nothing. Each latch also checks its own view (``engage_X``).
    With no detection in w, both latches are 0 in w + 1, CAUSE is 0. A
    detection in w wins. Because the clear needs engage, ``go`` is 0 in w
    and the sequencers are OFF in w + 1; a switch turns on only after its
    view next shows release (the engage-then-release sequence). A clear
    with no fault latched is accepted and changes nothing.

15. **Cause record.** CAUSE holds the ``det`` vector of the first
    detection cycle since the last clear (reset value POR)::

      cause' = det       if det_any and (cause = 0 or clear)
               0         if clear and not det_any
               cause     otherwise

    STATUS collects every detection of every cycle (sticky, write one to
    clear; set wins): status' = (status and not w1c) or det. POR is set
    by reset. ``irq_o' = OR(status and IRQ_EN)``: a detection in d shows
    in STATUS in d + 1 and on ``irq_o`` in d + 2.

16. **Switch-off latency.** From a detection cycle d: both switch outputs
    0 in d + 1. From the pins: a discrepancy or heartbeat loss as in rules
    4 and 12, then one cycle. ``fault_o`` = latch_a or latch_b is 1 from
    d + 1.

Independence
============

Which flops each switch depends on. "Off only" means the signal enters
the other side only through ``kill``, which can only force a switch off.

================= ============================================ ====================
owner             flops                                        reaches
================= ============================================ ====================
channel A         A's 4 command synchronizer flops and 2       ``sw_a_o`` only
                  filters, A's discrepancy counter, sequencer
                  A (state, pcnt, sw_a), readback A (fb sync,
                  filter, sw_d, age), test pulse A (tcnt,
                  pend, fell), ``latch_a``, timing copy A
channel B         the same set for B, plus B's chop counters   ``sw_b_o`` only
                  (scnt, phase), chop and stable flags,
                  ``latch_b``, timing copy B
shared            heartbeat (sync, hd, hcnt), HB_TIMEOUT,      both, off only
                  LOCK, reset synchronizer
shared            CAUSE, STATUS, IRQ_EN, irq, bus response     no switch
================= ============================================ ====================

CAUSE, STATUS and IRQ_EN are only read by the bus, the interrupt and the
response: none of them enters ``det``, ``kill``, a sequencer or a timing
copy. LOCK only stops register writes, so an upset in it can at most
leave the timing copies as they are or let a write through that the
register would also accept unlocked (clamped, and compared as ``cfg``).

- Each timing register both channels use (DISC_TIME, SETTLE_TIME,
  PULLIN_TIME, HOLD_STEP, HOLD_DUTY, TP_PERIOD, TP_WIDTH) is held twice;
  a write merges and clamps into each copy from that copy's own value;
  reads return copy A. The two copies are compared in every cycle: a
  difference is a detection (``cfg``).
- HB_TIMEOUT is held once: it feeds only the heartbeat monitor, whose only
  effect is a detection.
- The fault latch is two flops; either one set stops its own channel, and
  a difference between them is a detection (``latch``).
- The keyed clear is combinational from the bus request and gated in each
  latch by that channel's own view; it can clear a latch only while that
  view shows engage, so it cannot turn a switch on by itself.
- The reset synchronizer is shared; an upset in it can only assert reset,
  which turns both switches off and latches the fault.

One upset anywhere therefore changes at most one channel's switch, or
turns switches off: the coil cannot be energized while either command is
at engage in the other channel's view.

The twins (the two views' synchronizers, filters and counters, the two
sequencers' state, the two readback and test-pulse timers, the two
latches, the two timing copies) are functionally equal when nothing has
failed, so a synthesis tool would merge them into one flop both channels
share. Their registers carry the ``keep`` attribute, which stops that
merge; the two views' synchronizer flops are inside the shared
``cmn_sync`` primitive, which keeps its stages too. A merge of the
command synchronizers would be a real single point: one flip of the
shared stage can stretch a command pulse shorter than the filter into
one that passes in both views at once. ``make elab`` checks that every
twin survives a generic synthesis (``elab-redundancy-brake``,
Verification); the flow's own netlist is counted by hand after ``make
timing-brake`` (Interfaces).

Known limitation: the two sequencers are not cross-checked. One upset in
B's ``pcnt``, ``scnt`` or ``phase`` (or A's ``pcnt``) can shorten B's
pull-in or shift the chop without a detection, so the coil may not pull
in and the brake may drag. This is an availability issue, not a safety
one: no single flip turns on a switch whose own view does not show
release, so none energizes the coil uncommanded (the one-flip proof,
Verification). A detection of ``run_A != run_B`` lasting longer than
the views' skew would find it; it is not built.
