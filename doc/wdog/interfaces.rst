==========
Interfaces
==========

Types, constants and helpers come from ``wdog_pkg`` and ``cmn_pkg``;
modules name them with the package prefix and import nothing. Every
sequential unit has a clock (rising edge) and an active-low reset asserted
asynchronously; inside the block each reset is the output of its domain's
reset synchronizer (Architecture, Resets). Units with both domains name
the bus side ``clk_i``/``rst_ni`` and the watchdog side
``wdg_clk_i``/``wdg_rst_ni``.

Top level: wdog
===============

Parameters
----------

========== ========================== ==========================================
parameter  default                    meaning
========== ========================== ==========================================
CFG        wdog_pkg::WDOG_CFG_DEFAULT ``wdog_pkg::wdog_cfg_t``, below
reg_req_t  cmn_pkg::reg_req_t         type of ``reg_req_i``
reg_rsp_t  cmn_pkg::reg_rsp_t         type of ``reg_rsp_o``
========== ========================== ==========================================

A replacement bus type keeps the fields the RTL reads and writes, with the
same names and widths: valid, write, addr (12), wdata (32), wstrb (4);
valid, rdata (32), error.

``wdog_cfg_t`` (packed):

=============== ====== ========== =================================================
field           bits   default    meaning
=============== ====== ========== =================================================
reload_reset    24     0xFFFFFF   RELOAD after power-on reset (335 ms at 50 MHz)
window_reset    24     0xFFFFFF   WINDOW after power-on reset (open window)
warn_reset      24     0          WARN after power-on reset (no warning)
resp_len_reset  16     64         RESP after power-on reset; at least
                                  ``resp_len_min``
resp_len_min    16     16         floor of RESP, at least 1: a reset request is
                                  never shorter (the register clamps)
clkmon_reset    16     256        CLKMON after system reset (bus clocks)
bclk_timeout    8      32         watchdog clocks without a bus acknowledge that
                                  mean a lost bus clock; 0 turns the watchdog-side
                                  monitor off (the expiry still follows); else 8
                                  or more, above the snapshot period (4 watchdog
                                  clocks plus 4 bus clocks)
=============== ====== ========== =================================================

Ports
-----

=========== === =========== ====== ======================================================
port        dir type        bits   meaning
=========== === =========== ====== ======================================================
clk_i       in  logic       1      bus clock, 400 MHz
rst_ni      in  logic       1      system reset, active low, asynchronous assertion;
                                   resets the bus-domain registers only
wdg_clk_i   in  logic       1      watchdog clock, 50 MHz, asynchronous to clk_i, from
                                   an independent oscillator
por_ni      in  logic       1      power-on reset, active low, asynchronous assertion;
                                   resets everything (both domains)
reg_req_i   in  reg_req_t   50     register bus request (clk_i)
reg_rsp_o   out reg_rsp_t   34     register bus response, registered (clk_i)
irq_o       out logic       1      interrupt, OR of STATUS and IRQ_EN, registered
                                   (clk_i)
rst_req_o   out logic       1      reset request, active high, registered (wdg_clk_i):
                                   high for RESP watchdog clocks after a violation;
                                   0 during power-on reset
=========== === =========== ====== ======================================================

``rst_req_o`` is meant to drive the system reset (``rst_ni``) through the
board's or chip's reset controller; it never resets the watchdog domain.

Package wdog_pkg
================

========================= =================================================
item                      content
========================= =================================================
widths                    ``CNT_W`` 24, ``RESP_W`` 16, ``CLKMON_W`` 16,
                          ``BCLK_W`` 8, ``KEY_W`` 16, ``SYNC_STAGES`` 2,
                          ``CAUSE_W`` 5; types ``cnt_t``, ``resp_t``,
                          ``clkmon_t``, ``bclk_t``, ``key_t``
keys                      ``SERVICE_KEY1`` 0xC35A, ``SERVICE_KEY2`` 0x5AC3,
                          ``CAUSE_CLEAR_KEY`` 0xC1EA
registers                 byte offsets ``REG_*`` (``REG_END`` is the first
                          unmapped word), ``ID_TAG``, ``ID_VERSION``,
                          ``CTRL_EN``, CAUSE bits ``CAUSE_*`` and
                          ``cause_t``, STATUS bits ``ST_*``, STATE bits
                          ``STATE_*``, write masks ``*_WMASK``,
                          ``STATUS_MASK``
crossings                 ``cmd_op_e`` (OP_CTRL 0, OP_RELOAD 1, OP_WINDOW 2,
                          OP_WARN 3, OP_RESP 4, OP_KEY 5, OP_CAUSE_CLR 6,
                          OP_NONE 7), ``cmd_t`` {op, data}, ``snap_t``
configuration             ``wdog_cfg_t``, ``WDOG_CFG_DEFAULT``
helpers                   ``clamp_resp(written, floor)``
========================= =================================================

``snap_t`` fields, most significant first: cmd_done, viol_evt, warn_evt,
bclk_lost, rst_req, key_first, cause (``cause_t``: bclk, cmp, badkey,
early, expire), en, resp_len, warn, window, reload, cnt.

Unit interfaces
===============

Each unit with a unit bench has its ports listed in full (clock and reset
included); every output is registered unless marked (comb.).

wdog_counter
------------

Parameter ``RESET_VALUE`` (``cnt_t``, the first copy's reset value; the
second copy resets to its inverse).

=========== === ====== ==========================================================
port        dir bits   meaning
=========== === ====== ==========================================================
clk_i       in  1      watchdog clock
rst_ni      in  1      watchdog-domain reset
load_i      in  1      load both copies this cycle: ``cnt' = reload_i``,
                       ``cnt_inv' = ~reload_i``; otherwise ``cnt' = cnt - 1``,
                       ``cnt_inv' = cnt_inv + 1`` (both modulo 2^24)
reload_i    in  24     the value to load
cnt_o       out 24     first copy (``cnt_q``)
mismatch_o  out 1      (comb.) ``cnt_q != ~cnt_inv_q``
=========== === ====== ==========================================================

Each copy computes its next value from its own register only, so an upset
in one copy is never copied into the other. The second copy has no port:
a bench sees it through ``mismatch_o`` (and may read ``cnt_inv_q`` by
hierarchical name).

wdog_key
--------

=========== === ====== ==========================================================
port        dir bits   meaning
=========== === ====== ==========================================================
clk_i       in  1      watchdog clock
rst_ni      in  1      watchdog-domain reset
en_i        in  1      the watchdog is enabled (``en_q``)
key_valid_i in  1      a KEY command is in its judge cycle
key_i       in  16     its key
cnt_i       in  24     the counter (first copy) of this cycle
window_i    in  24     W
clear_i     in  1      a violation of any cause in this cycle (``viol``)
service_o   out 1      (comb.) valid service
early_o     out 1      (comb.) early service (violation)
badkey_o    out 1      (comb.) bad key: value, order or repeated first key
first_o     out 1      ``first_q``
=========== === ====== ==========================================================

The outputs depend on ``first_q`` and the inputs other than ``clear_i``
(Architecture, the core's event and next-state rules); ``first_q'`` also
depends on ``clear_i``.

wdog_cmd_cdc
------------

=========== === ====== =============== ==================================================
port        dir bits   domain          meaning
=========== === ====== =============== ==================================================
clk_i       in  1      bus             bus clock
rst_ni      in  1      bus             the bus domain's power-on reset
wr_i        in  1      bus             send ``cmd_i``; taken only while ``busy_o`` is
                                       0, ignored otherwise (the registers never ask
                                       while busy)
cmd_i       in  27     bus             ``cmd_t``
done_i      in  1      bus             ``done_o`` as carried back by the snapshot
                                       mirror (any delay of two bus clocks or more in
                                       a unit bench)
busy_o      out 1      bus             (comb.) ``req_q != done_i``
wdg_clk_i   in  1      watchdog        watchdog clock
wdg_rst_ni  in  1      watchdog        watchdog-domain reset
valid_o     out 1      watchdog        ``cmd_valid_q``: the judge cycle, one per command
cmd_o       out 27     watchdog        ``cmd_cap_q``
done_o      out 1      watchdog        ``done_q``, toggles at the end of the judge
                                       cycle
=========== === ====== =============== ==================================================

wdog_snap_cdc
-------------

=========== === ====== =============== ==================================================
port        dir bits   domain          meaning
=========== === ====== =============== ==================================================
wdg_clk_i   in  1      watchdog        watchdog clock
wdg_rst_ni  in  1      watchdog        watchdog-domain reset
data_i      in  124    watchdog        ``snap_t``, the snapshot data of this cycle
take_o      out 1      watchdog        (comb.) ``snap_q`` loads ``data_i`` at the end
                                       of this cycle
clk_i       in  1      bus             bus clock
rst_ni      in  1      bus             the bus domain's power-on reset
data_o      out 124    bus             ``mirror_q``
new_o       out 1      bus             ``new_q``: the first cycle of a new mirror
valid_o     out 1      bus             ``valid_q``: a snapshot arrived since reset
=========== === ====== =============== ==================================================

wdog_core
---------

Parameter CFG. Ports: ``clk_i``, ``rst_ni`` (watchdog clock and reset);
in: ``cmd_valid_i``, ``cmd_i`` (``cmd_t``, the capture register),
``cmd_done_i`` (passed into the snapshot), ``take_i``; out: ``snap_o``
(``snap_t``, comb. of registers and this cycle's events), ``rst_req_o``
(``rst_req_q``). It holds the registers of Architecture, the core, and
instantiates ``wdog_counter`` (``u_counter``) and ``wdog_key``
(``u_key``).

wdog_regs
---------

Parameters CFG, reg_req_t, reg_rsp_t. Ports: ``clk_i``, ``rst_ni`` (bus
clock, system reset); ``req_i``, ``rsp_o``, ``irq_o``; in: ``snap_i``
(the mirror), ``snap_new_i``, ``snap_valid_i``, ``cmd_busy_i``,
``sys_ok_i`` (the system reset as the power-on domain sees it,
Architecture, Resets); out: ``cmd_wr_o``, ``cmd_o``.

Instance names in ``wdog``: ``u_bus_por_rst``, ``u_bus_sys_rst``,
``u_wdg_rst`` (reset synchronizers), ``u_sys_sync`` (the system reset
into the bus side's power-on domain), ``u_regs``, ``u_cmd_cdc``,
``u_snap_cdc``, ``u_core``.

Timing
======

Two clocks in ``flow/wdog/constraint.sdc``: ``clk_i`` 2,500 ps (400 MHz)
and ``wdg_clk_i`` 20,000 ps (50 MHz), with no phase relation. Paths between
them are not timed against the clocks: each is bounded by a datapath-only
maximum delay (below) and hold between the clocks is not checked. The
clocks are deliberately not declared as asynchronous clock groups: in
OpenSTA (the flow's timer) clock groups override the maximum delays, so
the crossings would go untimed (checked on a two-flop test netlist: with
the groups, ``report_checks`` finds no path; without them, the path meets
its bound).

============================ ============ =========== ========================================
port class or path           max (setup)  min (hold)  what the figures stand for
============================ ============ =========== ========================================
``reg_req_i``                input delay  input delay a registered neighbour on clk_i. Max:
                             1,000 ps     0 ps        its clock-to-output and the wiring, 40%
                             (40% of the              of the bus period. Min: its fastest
                             bus period)              clock-to-output plus wiring, taken as
                                                      0 ps
``reg_rsp_o``, ``irq_o``     output delay output      into a neighbour on clk_i; both are
                             1,000 ps     delay 0 ps  flops. Max: its setup and the wiring.
                             (40% of the              Min: minus its hold, taken as 0 ps
                             bus period)
``rst_req_o``                output delay output      against wdg_clk_i, into a reset
                             8,000 ps     delay 0 ps  controller; a flop. Max: its setup and
                             (40% of the              the wiring. Min: minus its hold, taken
                             watchdog                 as 0 ps
                             period)
``rst_ni``, ``por_ni``       false paths              they reach only the reset
                                                      synchronizers' clear pins (and the AND
                                                      that merges them); their release is
                                                      re-timed there
crossings                    max delay    hold not    every path between the two clocks,
                             2,500 ps     checked     ``set_max_delay -ignore_clock_latency``
                             (the faster              (OpenSTA's datapath-only form): the
                             period)                  toggles into the synchronizers' first
                                                      stages and the payloads ``cmd_q`` to
                                                      ``cmd_cap_q`` and ``snap_q`` to
                                                      ``mirror_q``. The payloads must settle
                                                      before the synchronized toggle loads
                                                      them, at least two destination periods
                                                      later; one bus period keeps the skew
                                                      between payload bits far below that
============================ ============ =========== ========================================

``rst_ni`` and ``por_ni`` carry the synchronous inputs' maximum and minimum delays as
well, so no port is left without them; the false path leaves no check
that reads them.

Hold is checked at every port against those minimums, each against its
port's own clock: a bus input may change right at the clk_i edge, so the
input paths must hold off the block's own clock insertion delay at the
capturing flops (the flow's hold repair sees those paths), and an output
may not change before its clock's edge at the pin. The pre-placement
figures in Verification give the hold of these port paths apart.

Pre-placement timing figures (``make timing-wdog``) are in Verification.
