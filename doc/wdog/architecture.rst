============
Architecture
============

Two clock domains. The **bus domain** runs on ``clk_i`` (400 MHz) and
holds the register interface. The **watchdog domain** runs on
``wdg_clk_i`` (50 MHz, from an independent oscillator, asynchronous to
``clk_i``) and holds everything that decides a reset: the configuration in
force, the counter pair, the key sequence, the violation response and the
reset-cause register. Nothing in the watchdog domain is cleared by the
system reset ``rst_ni``; only the power-on reset ``por_ni`` clears it.

Cycle c of a domain is the clock period that ends with a rising edge of
that domain's clock. A value "in cycle c" is a register's output during c
or a combinational function of such outputs; a register "written at the
end of c" shows its new value in cycle c + 1. Primed names (``x'``) are
the value of ``x`` in the next cycle of its own domain. "The n-th edge
after time T" counts the rising edges strictly after T (an edge of the
other clock at the same instant as T does not see a value changed at T).

Block diagram
=============

::

        bus domain (clk_i, 400 MHz)          │  watchdog domain (wdg_clk_i, 50 MHz)
                                             │
   reg_req_i ─► wdog_regs ─► reg_rsp_o       │
                 │  irq_o ◄─ STATUS, IRQ_EN  │
                 │  CLKMON, clock monitor    │
                 │                           │
                 │ cmd write   ┌─────────────┼──────── wdog_cmd_cdc ───────────┐
                 └────────────►│ cmd_q, req ─┼─► cmn_sync ─► seen ─► cmd_cap_q │
                    busy ◄─────┤ (req != done from the mirror)   cmd_valid_q ──┼─► wdog_core
                               └─────────────┼─────────────────────────────────┘  │ wdog_key
                                             │                                    │ wdog_counter
                 ┌─────────── wdog_snap_cdc ─┼───────────────────────┐            │ (cnt, ~cnt)
   wdog_regs ◄───┤ mirror_q ◄── snap_q ◄─────┼── take ◄── snap data ─┼────────────┤ cause, resp
   (reads,       │    ▲ new ◄── cmn_sync ◄───┼── req                 │            │
    status)      │ ack ─────────────────────►┼─► cmn_sync ─► take    │            ▼
                 └───────────────────────────┼───────────────────────┘        rst_req_o
                                             │
   resets: rst_ni and por_ni ─► cmn_rst_sync ─► bus system reset (registers)
           por_ni ─► cmn_rst_sync (clk_i) ─► bus side of both crossings
           por_ni ─► cmn_rst_sync (wdg_clk_i) ─► the whole watchdog domain

Exactly two channels cross, one each way, and each is a toggle
handshake whose toggle passes through ``cmn_sync``:

- the **command channel** (bus to watchdog) carries every write that
  acts in the watchdog domain: configuration, keys, the keyed cause clear;
- the **snapshot channel** (watchdog to bus) carries the whole visible
  watchdog state (counter, configuration, cause, flags, event bits and
  the command acknowledge) as one atomic word, again and again, as fast as
  the handshake turns. Its acknowledge is also the watchdog side's proof
  that the bus clock runs, and its arrival the bus side's proof that the
  watchdog clock runs.

The multi-bit payloads (``cmd_q``, ``snap_q``) never pass through a
synchronizer: they are held stable by their sender from before the toggle
until the acknowledge, and are captured by the receiver in one register,
loaded only under the synchronized toggle (``cmd_cap_q``, ``mirror_q``).
Those two registers are the only ones allowed to see the other domain's
flops in their input cone besides the synchronizers' first stages
(section `Crossing rules and the CDC check`_).

Units
=====

============== ============ ==================================================
unit           domain       job
============== ============ ==================================================
wdog_pkg       package      widths, keys, register offsets and bits, the
                            command and snapshot structs, the CFG struct
wdog_regs      bus          bus decode, errors (unmapped, read-only, locked,
                            busy, bad key), CLKMON and the watchdog-clock
                            monitor, STATUS (write one to clear), IRQ_EN,
                            ``irq_o``, read mux over the mirror
wdog_cmd_cdc   both         command channel: ``cmd_q`` and the request
                            toggle (bus), synchronizer, ``seen_q``,
                            ``cmd_cap_q``, ``cmd_valid_q`` and the done
                            toggle (watchdog)
wdog_snap_cdc  both         snapshot channel: ``snap_q`` and the request
                            toggle, acknowledge synchronizer (watchdog);
                            request synchronizer, ``ack_q``, ``mirror_q``,
                            ``new_q``, ``valid_q`` (bus)
wdog_counter   watchdog     the 24-bit down-counter held twice, the second
                            copy inverted, and their compare
wdog_key       watchdog     the key sequence (first key state) and the
                            window judgment of a second key
wdog_core      watchdog     configuration in force, enable and lock, the
                            counter's load rule, early warning, expiry,
                            bus-clock monitor, violation, reset-request
                            pulse, reset-cause register, snapshot data
wdog           top          the three reset synchronizers and the wiring
============== ============ ==================================================

Watchdog domain: the core
=========================

Registers of the watchdog domain (all cleared or set only by the
watchdog-domain reset, i.e. by ``por_ni``; values after reset in
brackets):

=============== ====== =========================================================
register        bits   meaning
=============== ====== =========================================================
``en_q``        1      enable, first copy; once 1, stays 1 until power-on reset
                       (0)
``en_n_q``      1      enable, second copy, inverted (1)
``reload_q``    24     reload value R (``CFG.reload_reset``)
``window_q``    24     window value W (``CFG.window_reset``)
``warn_q``      24     early-warning value A, 0 = no warning (``CFG.warn_reset``)
``resp_len_q``  16     reset-request length L in watchdog clocks, never below
                       ``CFG.resp_len_min`` (``CFG.resp_len_reset``)
``cnt_q``       24     counter, first copy (``CFG.reload_reset``)
``cnt_inv_q``   24     counter, second copy, inverted (``~CFG.reload_reset``)
``first_q``     1      first key accepted, second key awaited (0)
``cause_q``     5      reset cause, sticky (0)
``rst_req_q``   1      the reset request, drives ``rst_req_o`` (0)
``rem_q``       16     reset-request cycles still to come after this one (0)
``bclk_cnt_q``  8      watchdog clocks since the last snapshot acknowledge,
                       saturating at T = ``CFG.bclk_timeout`` (0)
``warn_pend_q`` 1      an early warning not yet in a snapshot (0)
``viol_pend_q`` 1      a violation not yet in a snapshot (0)
=============== ====== =========================================================

Inputs of a cycle: ``cmd_valid`` and ``cmd`` (op, data) from the command
channel's capture register (``cmd_valid`` is high for exactly one cycle
per command), and ``take`` from the snapshot channel (the snapshot
register loads at the end of this cycle).

The enable is held twice, like the counter. Either copy enables, so an
upset can only turn the watchdog on::

  enabled    = en_q or not en_n_q            (the value every rule below uses)
  en_err     = (en_q = en_n_q)               (the copies disagree)

On ``en_err`` both copies are set to enabled at the end of the cycle
(``en_q'`` = 1, ``en_n_q'`` = 0), and the cycle is a compare violation
(``cmp``). A CTRL command with EN = 1 while disabled sets both copies the
same way. In the rules below, ``en_q`` stands for ``enabled``.

Events of a cycle (every name is a value in cycle t)::

  key_valid  = cmd_valid and cmd.op = KEY
  key        = cmd.data[15:0]
  judged     = en_q and key_valid
  k1         = key = SERVICE_KEY1 (0xC35A)
  k2         = key = SERVICE_KEY2 (0x5AC3)

  service    = judged and k2 and first_q and cnt_q != 0 and cnt_q <= W
  early      = judged and k2 and first_q and cnt_q > W
  badkey     = judged and not (k1 and not first_q) and not (k2 and first_q)
  expire     = en_q and cnt_q = 0
  cmp        = (en_q and cnt_q != ~cnt_inv_q) or en_err
  bclk       = en_q and T != 0 and not take and bclk_cnt_q = T - 1
  viol       = expire or early or badkey or cmp or bclk

  warn_evt   = en_q and not rst_req_q and A != 0 and cnt_q = A

Window rule. A service is valid only in the cycle its second key is
judged while the counter is at or below W and above zero. The window is
sampled in the watchdog domain, in the cycle the second key's command is
in the capture register (the judge cycle, ``cmd_valid`` high), against
``cnt_q`` of that cycle. W at or above R is an open window (no early
service possible); W = 0 makes every service early.

Key sequence. The sequence is judged in the watchdog domain, one command
at a time, in the judge cycle, only while enabled (keys written while
disabled change nothing and are no violation):

======================= ============== =============================================
key in the judge cycle  ``first_q``    result
======================= ============== =============================================
SERVICE_KEY1            0              ``first_q'`` = 1, no violation
SERVICE_KEY1            1              repeated first key: violation BADKEY
SERVICE_KEY2            1              the service: valid, early or (at zero) the
                                       expiry of that cycle; ``first_q'`` = 0
SERVICE_KEY2            0              wrong order: violation BADKEY
any other value         any            wrong value: violation BADKEY
======================= ============== =============================================

There is no time limit between the keys: a first key alone is followed by
the expiry. A second key judged in the cycle the counter shows 0 is no
service and no early service: the expiry of that cycle is the violation
(cause EXPIRE only).

Next state (end of cycle t)::

  first_q'    = 0                          if not en_q or viol
                k1 and not first_q         if key_valid (judged)
                first_q                    otherwise

  load        = not en_q or viol or service or rst_req_q
  cnt_q'      = R              if load,  else cnt_q - 1
  cnt_inv_q'  = ~R             if load,  else cnt_inv_q + 1

  rst_req_q'  = 1, rem_q' = L - 1          if viol
                1, rem_q' = rem_q - 1      else if rem_q != 0
                0, rem_q' = 0              otherwise

  cause_q'    = (0 if clear else cause_q) or {bclk, cmp, badkey, early, expire}
  clear       = cmd_valid and cmd.op = CAUSE_CLR and cmd.data[15:0] = 0xC1EA

  bclk_cnt_q' = 0                          if take or T = 0
                min(bclk_cnt_q + 1, T)     otherwise
  warn_pend_q'= 0 if take, else warn_pend_q or warn_evt
  viol_pend_q'= 0 if take, else viol_pend_q or viol

Cause bits are ORed (every cause since the last clear shows); a violation
in the cycle of a clear still sets its bit. Configuration commands apply
only while disabled (``en_q`` = 0 in the judge cycle), at its end::

  CTRL:    en_q' = 1 if cmd.data[0] = 1 (0 leaves it 0)
  RELOAD:  reload_q'   = cmd.data[23:0]
  WINDOW:  window_q'   = cmd.data[23:0]
  WARN:    warn_q'     = cmd.data[23:0]
  RESP:    resp_len_q' = max(cmd.data[15:0], CFG.resp_len_min)

While enabled they are ignored (the bus side answers them with a bus error
and never sends them; the core's rule is a second line of defence). A
CAUSE_CLR command acts enabled or not; an op of 7 is ignored.

Consequences worth stating:

- While disabled the counter follows R: ``cnt_q`` = R of the previous
  cycle. A RELOAD judged in cycle t shows in ``reload_q`` in t + 1 and in
  ``cnt_q`` in t + 2.
- Enabling in judge cycle t: ``en_q`` = 1 and ``cnt_q`` = R in t + 1; the
  counter shows R - k in cycle t + 1 + k and 0 in t + 1 + R (the expiry);
  ``rst_req_o`` is high from t + 2 + R. A valid service judged in t reloads the same way (``cnt_q`` = R
  in t + 1).
- A violation in cycle t: ``rst_req_o`` is high in cycles t + 1 to
  t + L exactly (within 2 watchdog clocks of the event: 1 clock); the
  counter shows R in t + 1 to t + L + 1 (held while ``rst_req_q`` is
  high) and R - 1 in t + L + 2. A violation during
  the pulse restarts it: high for L more cycles from the cycle after.
- The pair is loaded and counted by the same decision and compared in
  every cycle: without an upset ``cnt_q`` = ``~cnt_inv_q`` always (proved,
  Verification). An upset in either copy shows as ``cmp`` in the next
  cycle if enabled (while disabled the next load repairs it).
- No early warning while disabled or while the reset request is high;
  with A > R there is none either (the counter never shows A).
- R = 0 makes every enabled cycle an expiry: the reset request then stays
  high until power-on reset; an R shorter than a service's round trip
  (two commands, each until BUSY falls) makes a valid service impossible.
  Both fail safe; RELOAD has no floor (a known limit).
- Single copies: the configuration registers, ``first_q``, ``cause_q``,
  ``rst_req_q``, ``rem_q`` and the bus-clock count are held once; only
  the counter and the enable are held twice and compared.

Bus-clock monitor (watchdog side). The snapshot channel's acknowledge
comes from a bus-domain flop reset only by the power-on reset, so it
keeps turning during a system reset and stops only when the bus clock
stops. T = ``CFG.bclk_timeout`` watchdog clocks without a ``take``
(``bclk_cnt_q`` would reach T) is a violation with cause BCLK, once per
loss; ``bclk_lost`` (``bclk_cnt_q`` = T) is a level in the snapshot.
With T = 0 the monitor is off. Either way the counter expires by
construction when the bus clock stops, since no service arrives: the
expiry follows with cause EXPIRE, and the reset request repeats every
R + 1 + L watchdog clocks while the bus clock stays stopped.

Snapshot data, formed in every cycle and loaded into ``snap_q`` at the
end of a ``take`` cycle::

  cnt, reload, window, warn, resp_len, en, cause, key_first = registers
  rst_req   = rst_req_q
  bclk_lost = T != 0 and bclk_cnt_q = T
  warn_evt  = warn_pend_q or warn_evt        (no event is lost: each one
  viol_evt  = viol_pend_q or viol             lands in exactly one snapshot)
  cmd_done  = the command channel's done toggle

Command channel (bus to watchdog)
=================================

Toggle handshake (two-phase). Bus side, POR-domain flops: ``cmd_q``
(op, 24-bit data) and ``req_q``. Watchdog side: ``cmn_sync`` of
``req_q`` (two stages, ``u_req_sync``), ``seen_q``, ``cmd_cap_q``,
``cmd_valid_q``, ``done_q``::

  bus, a write accepted in cycle c:   cmd_q' = command, req_q' = not req_q
  busy = req_q != done (done as carried back by the snapshot mirror)

  watchdog, every cycle:
    arrive        = sync(req_q) != seen_q
    seen_q'       = sync(req_q)
    cmd_valid_q'  = arrive
    cmd_cap_q'    = cmd_q          if arrive (the synchronized enable)
    done_q'       = done_q xor cmd_valid_q

The core acts on ``cmd_cap_q`` in the cycle ``cmd_valid_q`` is high (the
judge cycle) and ``done_q`` toggles at the end of that cycle, at the same
edge as the core's registers change, so a snapshot that carries the new
``done`` also carries the command's effect. The bus side holds ``cmd_q``
and accepts no new command until ``busy`` falls, so ``cmd_q`` is stable
from two watchdog edges before its capture until after it.

Latency. Let Tw be the bus edge at the end of the write's request cycle
and e1, e2, ... the watchdog edges after Tw:

================================= ===================== =====================
step                              simulation            silicon (metastable
                                                        first stage adds one)
================================= ===================== =====================
synchronizer output changes       e2                    e2 or e3
``cmd_cap_q``, ``cmd_valid_q``    e3                    e3 or e4
judge cycle (window sampled)      between e3 and e4     from e3 or e4
effect (counter reload, cause,    e4                    e4 or e5
``first_q``, ``done_q``)
``rst_req_o`` after a violation   high from e4          from e4 or e5
caused by the command
================================= ===================== =====================

Target: a service crosses in at most 4 watchdog clocks (it is in the
capture register, and judged in the cycle that follows, by e4 at the
latest); a violation it causes raises ``rst_req_o`` at the next edge.
``busy`` stays high from the cycle after Tw until the snapshot carrying the
new ``done`` is in the mirror: at most 9 watchdog clocks plus 8 bus clocks
after Tw while both clocks run.

Snapshot channel (watchdog to bus)
==================================

Toggle handshake (two-phase), running continuously from power-on.
Watchdog side: ``snap_q``, ``req_q``, ``cmn_sync`` of the bus ``ack_q``
(``u_ack_sync``). Bus side, POR-domain flops: ``cmn_sync`` of the
watchdog ``req_q`` (``u_req_sync``), ``ack_q``, ``mirror_q``, ``new_q``,
``valid_q``::

  watchdog, every cycle:
    take     = sync(ack_q) = req_q
    snap_q'  = snapshot data      if take
    req_q'   = not req_q          if take

  bus, every cycle:
    arrive   = sync(req_q) != ack_q
    ack_q'   = sync(req_q)
    mirror_q'= snap_q             if arrive (the synchronized enable)
    new_q'   = arrive             (high in the first cycle of a new mirror)
    valid_q' = 1                  if arrive (a snapshot since power-on)

``snap_q`` changes only at a take and the next take waits for the bus's
acknowledge of the previous one, so ``snap_q`` is stable from two bus
edges before its capture until after it: the mirror is always one whole
snapshot, never a mix of two. After the power-on reset both toggles are 0,
so the first take happens in the first cycle after the watchdog domain's
reset release.

Latency. Let E be a take edge (watchdog), b1, b2, ... the bus edges after
E and, for the acknowledge, w1, w2, ... the watchdog edges after the bus
edge that toggles ``ack_q``:

================================= ===================== =====================
step                              simulation            silicon
================================= ===================== =====================
mirror loaded (``new_q`` high in  b3                    b3 or b4
the next bus cycle)
next take (``ack_q`` toggled at   w3                    w3 or w4
b3, seen by the watchdog)
================================= ===================== =====================

The period between takes is 3 (or 4) bus edges plus 3 (or 4) watchdog
edges: at most 4 watchdog plus 4 bus clocks.

Figures that follow (both clocks running):

- Counter readback: COUNT returns ``cnt_q`` as it was in one cycle of the
  watchdog domain, never a torn value, at most 5 watchdog clocks plus 8
  bus clocks before the read's request cycle.
- An early warning or violation in watchdog cycle t (ending at edge Et)
  reaches the mirror at the first take at or after Et, so ``STATUS`` shows
  it between 3 bus clocks and 4 watchdog clocks plus 9 bus clocks after
  Et;
  ``irq_o`` one bus clock after ``STATUS``.

Bus domain: registers and clock monitor
=======================================

The bus domain answers every request one cycle later (Registers). Its
view of the watchdog is the mirror; the words and rules are in
Registers. Two derived levels steer the errors::

  busy   = not valid_q or req_q != mirror.cmd_done or not sys_ok
  locked = not valid_q or mirror.en

(``busy`` also covers the bus side's view of the system reset, see
Resets.) So from power-on until the first snapshot arrives, no
watchdog-domain write is taken; while a command crosses, no second one is
taken and no lockable register is written; and the lock is the watchdog's
own ``en_q``, seen through the mirror. Since
``en_q`` changes only by a command (or power-on reset) and a command
keeps ``busy`` high until its effect is in the mirror, ``mirror.en``
equals ``en_q`` whenever ``busy`` is low.

Watchdog-clock monitor (bus side), system-reset flops ``wclk_cnt_q``
(16 bits, 0) and the CLKMON value M::

  wclk_cnt_q' = 0                    if new_q
                wclk_cnt_q           if wclk_cnt_q >= M
                wclk_cnt_q + 1       otherwise
  wclk_stop   = wclk_cnt_q >= M      (STATE.WCLK_STOP; sets STATUS.WCLK)

After a snapshot arrival in bus cycle a (``new_q`` high), ``wclk_stop``
rises in cycle a + 1 + M if no other arrives. A stopped watchdog clock, a
watchdog domain held in power-on reset, or a stuck handshake all stop the
arrivals. M must exceed the snapshot period (4 watchdog + 4 bus clocks,
about 36 bus clocks at 400/50 MHz): the default 256 does at any ratio of
the clocks up to 1:60.

Status and interrupt::

  STATUS.WARN' set  if new_q and mirror.warn_evt
  STATUS.VIOL' set  if new_q and mirror.viol_evt
  STATUS.WCLK' set  if wclk_stop
  irq_q'         = OR (STATUS and IRQ_EN)        (irq_o = irq_q)

Set wins over a write-one-to-clear in the same cycle.

Resets
======

============================= =============== ===================================
reset                         source          clears
============================= =============== ===================================
watchdog domain               ``por_ni``,     every watchdog-domain register:
                              synchronized    configuration, counter pair, key
                              to wdg_clk_i    state, cause, reset request
bus domain, crossings         ``por_ni``,     both channels' bus-side flops,
                              synchronized    ``mirror_q``, ``valid_q``
                              to clk_i
bus domain, registers         ``rst_ni`` and  response, STATUS, IRQ_EN,
                              ``por_ni``      ``irq_o``, CLKMON, the clock
                              (either),       monitor
                              synchronized
                              to clk_i
============================= =============== ===================================

Each is asserted asynchronously and released through its own
``cmn_rst_sync`` (two edges of its clock with the raw reset high). The
system reset therefore leaves the watchdog running, locked, with its cause
register, and the mirror keeps its last snapshot; a command in flight at
a system reset still completes.

The command channel's bus side is cleared only by the power-on reset, so
the system reset must not reach its flops asynchronously (a reset
asserting near an edge could tear a command). The bus side therefore sees
the system reset through ``u_sys_sync``, a ``cmn_sync`` of the registers'
synchronized reset clocked by ``clk_i`` and cleared by the power-on reset:
``sys_ok`` falls at the second bus edge after the system reset asserts and
rises at the second bus edge after the bus registers leave it. The
command strobe is gated by ``sys_ok`` and ``busy`` includes ``not
sys_ok``. Consequences, exact in bus edges:

- a request presented in the first two bus cycles of a system reset (the
  registers are already in reset and give no response) is still sent as a
  command if it passes the checks; from the third cycle on nothing is
  sent;
- in the first two bus cycles after the bus registers leave the system
  reset, ``STATE.BUSY`` reads 1 and a write to a watchdog-domain or
  lockable register answers a bus error (Registers, Bus errors).

The two windows are exact in simulation, and at the release when the
system reset is released alone. At power-on the bus registers' two
reset synchronizers (``u_bus_por_rst`` on ``por_ni``, ``u_bus_sys_rst``
on ``por_ni`` and ``rst_ni``) may release an edge apart in silicon, so
``sys_ok`` may rise one edge later than above; ``STATE.BUSY`` is then
still held by the first snapshot, which comes later, so no pin or bus
answer changes. The assertion is asynchronous: in silicon the registers' synchronized reset
may fall close enough to an edge that ``u_sys_sync``'s first stage takes
it one edge later, so ``sys_ok`` may fall at the third edge and a request
in the third cycle of a system reset may also be sent. ``u_sys_sync`` is
cleared by the power-on reset as the bus clock's reset synchronizer
(``u_bus_por_rst``) gives it; the pins cannot tell that from the raw
``por_ni``.

``rst_req_o`` is 0 during the power-on reset.

Crossing rules and the CDC check
================================

Nothing else crosses. Every flop whose input cone (data and enable)
contains a flop of the other clock domain is one of:

============================================ ========== =======================================
flop (flattened name)                        domain     why it may
============================================ ========== =======================================
``u_cmd_cdc.u_req_sync.stage_q`` (stage 0)   watchdog   synchronizer first stage of the
                                                        command toggle
``u_snap_cdc.u_ack_sync.stage_q`` (stage 0)  watchdog   synchronizer first stage of the
                                                        snapshot acknowledge
``u_snap_cdc.u_req_sync.stage_q`` (stage 0)  bus        synchronizer first stage of the
                                                        snapshot toggle
``u_cmd_cdc.cmd_cap_q``                      watchdog   loaded only under the synchronized
                                                        command toggle, enable net
                                                        ``u_cmd_cdc.arrive``
``u_snap_cdc.mirror_q``                      bus        loaded only under the synchronized
                                                        snapshot toggle, enable net
                                                        ``u_snap_cdc.arrive``
============================================ ========== =======================================

The last two are the *handshake-enable registers*, the CDC check's
allowed set. The check (``make elab``, target ``elab-wdog-cdc``) reads a
flattened Yosys synthesis of the block and fails on any other flop with
the other domain (or the other domain's input port ``reg_req_i``) in its
cone; on a handshake-enable register that is not an enable flop, or
whose enable pin is not its own channel's synchronized enable net
(``u_cmd_cdc.arrive`` for ``cmd_cap_q``, ``u_snap_cdc.arrive`` for
``mirror_q``), or whose enable net's cone holds a flop of the other
domain or a first stage, or not its own synchronizer's second stage; on a
first stage fed through logic or read by anything but its second stage;
on an output port that sees the other domain (``reg_rsp_o`` and ``irq_o``
no watchdog flop, ``rst_req_o`` no bus flop); on a flop clocked by
neither clock; and when it cannot find both clocks' flops, a first stage
or a handshake-enable register.

Why this is safe: the synchronizers see single toggle bits from a flop
(no logic in front, one bit changes per transfer); the payloads are
stable for at least two destination edges before and after their capture,
so the capture registers load settled values, which the SDC bounds with a
datapath-only maximum delay of one bus period (Interfaces, Timing).
