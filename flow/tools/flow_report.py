#!/usr/bin/env python3
"""Reads the stock OpenROAD flow's results for one block and prints its figures.

paths       the worst setup paths at WC of a stage (data pins only), from
            OpenSTA on the stage's database; fails on negative slack.
pnr         cells, area, utilisation, setup and hold WNS/TNS at WC and BC
            (OpenSTA on the routed database with the flow's extracted
            parasitics), routed and unrouted nets and the router's DRC count;
            fails on a missing report, an unparsed figure, negative slack,
            a DRC violation or an unrouted net.
redundancy  the redundant flops of echo_check counted in the flow's netlist.
trip        pwm's asynchronous trip gate: the routed delay from the trip_i pins
            to the pwm_hi_o and pwm_lo_o pins (no clock) at WC and BC, against
            the bound the SDC gives it; fails when a corner exceeds the bound,
            a PWM pin has no path from a trip pin, or the bound cannot be read.
A missing file or figure is a failure, never a zero.
"""
import argparse
import json
import os
import re
import subprocess
import sys

PS = 1e12  # OpenSTA reports seconds; the figures are in picoseconds

# Redundant registers of echo_check and the instance names the flow's
# synthesis gives their flops (a register driving a port is named after
# it). Counts as in make elab's redundancy check, plus the output ports'
# commit registers.
REDUNDANT = [
    ("output port copies", ["u_out.copy_q"], 384),
    ("output commit registers", ["u_out.commit_q"], 63),
    ("reset synchronizer chains", ["u_rst_sync."], 6),
    ("fault flop A", ["u_fault.fault_a_q"], 1),
    ("fault flop B", ["u_fault.fault_b_q"], 1),
    ("switch copy A", ["u_switch_a."], 14),
    ("switch copy B", ["u_switch_b."], 14),
    ("pipeline pc", ["u_pipe.pc_q", "u_pipe.imem_addr_o"], 6),
    ("checker PC", ["u_shadow.pc_q", "u_shadow.imem_addr_o"], 6),
    ("pipeline bank", ["u_pipe.bank_q", "u_pipe.imem_bank_o"], 1),
    ("checker bank", ["u_shadow.bank_q", "u_shadow.imem_bank_o"], 1),
    ("pipeline register file", ["u_pipe.u_rf.mem_q"], 384),
    ("checker register file", ["u_shadow.u_rf.mem_q"], 384),
]
FLOP_CELL = re.compile(r"^(DFF|SDF|ASYNC_DFF)")


def fail(message):
    print(f"FAIL {message}")
    sys.exit(1)


def need(path):
    if not os.path.isfile(path):
        fail(f"missing {path}")
    return path


def run_sta(args, work_name, body):
    """Runs OpenSTA (inside openroad) on both corners; returns its output."""
    lines = ["define_corners WC BC"]
    for corner, libs in (("WC", args.wc_libs), ("BC", args.bc_libs)):
        if not libs.split():
            fail(f"no Liberty files for corner {corner}")
        lines += [f"read_liberty -corner {corner} {need(lib)}" for lib in libs.split()]
    lines += body
    tcl = os.path.join(os.path.dirname(os.path.abspath(args.out)), work_name + ".tcl")
    with open(tcl, "w") as handle:
        handle.write("\n".join(lines) + "\nexit\n")
    result = subprocess.run(["openroad", "-no_init", "-exit", tcl], capture_output=True, text=True)
    if result.returncode != 0:
        print(result.stdout[-3000:], result.stderr[-3000:])
        fail(f"openroad stopped running {tcl}")
    return result.stdout


def corner_slacks(output):
    """Parses the 'SLACK <scene> <max|min> <ws> <tns>' lines of run_sta."""
    found = {}
    for scene, kind, worst, total in re.findall(r"^SLACK (\w+) (max|min) (\S+) (\S+)$", output, re.M):
        found[(scene, kind)] = (float(worst) * PS, float(total) * PS)
    for key in (("WC", "max"), ("WC", "min"), ("BC", "max"), ("BC", "min")):
        if key not in found:
            fail(f"no {key[1]} slack parsed for corner {key[0]}")
    return found


SLACK_TCL = [
    "foreach scene {WC BC} {",
    "  foreach kind {max min} {",
    "    set s [sta::find_scene $scene]",
    '    puts "SLACK $scene $kind [sta::worst_slack_scene $s $kind]'
    ' [sta::total_negative_slack_scene_cmd $s $kind]"',
    "  }",
    "}",
]


def cmd_paths(args):
    odb = need(os.path.join(args.results, args.stage + ".odb"))
    sdc = need(os.path.join(args.results, args.stage + ".sdc"))
    json_path = os.path.abspath(args.out) + ".json"
    if os.path.exists(json_path):
        os.remove(json_path)
    output = run_sta(args, "timing_paths", [
        f"read_db {odb}", f"read_sdc {sdc}", f"source {need(args.setrc)}",
        f"report_checks -path_delay max -scenes WC -group_path_count {args.count} "
        f"-format json > {json_path}"] + SLACK_TCL)
    with open(need(json_path)) as handle:
        checks = json.load(handle).get("checks", [])
    # Before placement the reset net is unbuffered: data pins only.
    data = [c for c in checks if c.get("path_group") != "asynchronous"]
    if not data:
        fail("no setup path parsed")
    data.sort(key=lambda c: float(c["slack"]))
    lines = [f"Ten worst setup paths at WC, stage {args.stage} (data pins):",
             f"{'slack ps':>9}  {'arrival ps':>10}  startpoint -> endpoint"]
    for check in data[:args.count]:
        lines.append(f"{float(check['slack']) * PS:9.1f}  {float(check['data_arrival_time']) * PS:10.1f}"
                     f"  {check['startpoint']} -> {check['endpoint']}")
    slacks = corner_slacks(output)
    lines.append(f"worst setup slack at WC (data pins) {float(data[0]['slack']) * PS:.1f} ps; "
                 f"all checks: WC setup {slacks[('WC', 'max')][0]:.1f} ps, "
                 f"BC hold {slacks[('BC', 'min')][0]:.1f} ps")
    report = "\n".join(lines)
    print(report)
    with open(args.out, "w") as handle:
        handle.write(report + "\n")
    if float(data[0]["slack"]) < 0:
        fail("negative setup slack at WC")


def metric(metrics, key, source):
    if key not in metrics:
        fail(f"no {key} in {source}")
    return metrics[key]


def cmd_pnr(args):
    odb = need(os.path.join(args.results, "6_final.odb"))
    sdc = need(os.path.join(args.results, "6_final.sdc"))
    spef = need(os.path.join(args.results, "6_final.spef"))
    drc_report = need(os.path.join(args.reports, "5_route_drc.rpt"))
    finish_json = need(os.path.join(args.logs, "6_report.json"))
    route_json = need(os.path.join(args.logs, "5_2_route.json"))
    output = run_sta(args, "pnr_sta", [
        f"read_db {odb}", f"read_sdc {sdc}", f"source {need(args.setrc)}",
        "set_propagated_clock [all_clocks]", f"read_spef {spef}"] + SLACK_TCL + [
        # Signal nets with two or more pins and no routed wire are unrouted.
        "set routed 0", "set unrouted 0",
        "foreach net [[ord::get_db_block] getNets] {",
        "  if {[$net getSigType] in {POWER GROUND}} { continue }",
        "  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} { continue }",
        '  if {[$net getWire] == "NULL"} { incr unrouted } else { incr routed }',
        "}",
        'puts "NETS $routed $unrouted"'])
    slacks = corner_slacks(output)
    nets = re.search(r"^NETS (\d+) (\d+)$", output, re.M)
    if not nets:
        fail("no net count parsed")
    routed, unrouted = int(nets.group(1)), int(nets.group(2))
    with open(finish_json) as handle:
        finish = json.load(handle)
    with open(route_json) as handle:
        route = json.load(handle)
    cells = metric(finish, "finish__design__instance__count__stdcell", finish_json)
    area = metric(finish, "finish__design__instance__area__stdcell", finish_json)
    util = metric(finish, "finish__design__instance__utilization", finish_json)
    drc = int(metric(route, "detailedroute__route__drc_errors", route_json))
    with open(drc_report) as handle:
        drc_listed = sum(1 for line in handle if re.match(r"\s*violation type", line))
    lines = [f"cells {cells}, area {area:.1f} um2, utilisation {util * 100:.1f}%"]
    for scene in ("WC", "BC"):
        for kind, name in (("max", "setup"), ("min", "hold")):
            worst, total = slacks[(scene, kind)]
            lines.append(f"{scene} {name}: WNS {min(worst, 0.0):.1f} ps, TNS {total:.1f} ps"
                         f" (worst slack {worst:.1f} ps)")
    lines.append(f"routed nets {routed}, unrouted nets {unrouted}")
    lines.append(f"detailed router DRC violations {drc} ({drc_listed} in {os.path.basename(drc_report)})")
    report = "\n".join(lines)
    print(report)
    with open(args.out, "w") as handle:
        handle.write(report + "\n")
    bad = [f"{s} {k} slack" for (s, k), (w, _) in slacks.items() if w < 0]
    if drc or drc_listed:
        bad.append("DRC violations")
    if unrouted or not routed:
        bad.append("unrouted nets")
    if bad:
        fail("pnr: " + ", ".join(bad))
    print("PASS pnr: routed, no DRC violation, no negative setup or hold slack at WC and BC")


# The trip gate's SDC bound: a set_max_delay from the trip pins to the PWM
# pins. Those pins also carry a clock-relative output delay, which STA
# subtracts from the maximum delay, so the pin-to-pin bound is the two's
# difference (the SDC writes it so).
TRIP_FROM = "trip_i*"
TRIP_TO = "pwm_hi_o* pwm_lo_o*"


def sdc_trip_bound(sdc):
    """The pin-to-pin bound (ps) of the trip gate from a flow-written SDC."""
    with open(sdc) as handle:
        text = handle.read().replace("\\\n", " ")
    bounds = []
    for command in re.findall(r"^set_max_delay\b[^\n]*", text, re.M):
        if "trip_i" in command and "pwm_" in command:
            # The flow writes the value last, after the -to list.
            value = re.search(r"\]\s*(-?[\d.]+)\s*$", command)
            if not value:
                fail(f"trip: no value parsed in {sdc}: {command[:120]}")
            bounds.append(float(value.group(1)))
    if len(bounds) != 1:
        fail(f"trip: {len(bounds)} set_max_delay commands from trip_i to the PWM pins in {sdc}, want 1")
    delays = {float(v) for v in re.findall(
        r"^set_output_delay\s+(-?[\d.]+)\b[^\n]*get_ports \{pwm_(?:hi|lo)_o", text, re.M)}
    if len(delays) != 1:
        fail(f"trip: the PWM pins' output delay is not one value in {sdc}: {sorted(delays)}")
    return bounds[0], delays.pop()


def cmd_trip(args):
    odb = need(os.path.join(args.results, args.stage + ".odb"))
    sdc = need(os.path.join(args.results, args.stage + ".sdc"))
    spef = os.path.join(args.results, args.stage + ".spef")
    max_delay, out_delay = sdc_trip_bound(sdc)
    bound = max_delay - out_delay
    parasitics = [f"read_spef {need(spef)}"] if args.stage == "6_final" else []
    work = os.path.dirname(os.path.abspath(args.out))
    body = [f"read_db {odb}", f"read_sdc {sdc}", f"source {need(args.setrc)}",
            "set_propagated_clock [all_clocks]"] + parasitics + [
            f'puts "PWM_PINS [llength [get_ports {{{TRIP_TO}}}]]"',
            f'puts "TRIP_PINS [llength [get_ports {{{TRIP_FROM}}}]]"']
    json_paths = {}
    for scene in ("WC", "BC"):
        json_paths[scene] = os.path.join(work, f"trip_path_{scene}.json")
        if os.path.exists(json_paths[scene]):
            os.remove(json_paths[scene])
        body.append(f"report_checks -path_delay max -from [get_ports {{{TRIP_FROM}}}] "
                    f"-to [get_ports {{{TRIP_TO}}}] -scenes {scene} -group_path_count 1000 "
                    f"-endpoint_path_count 1 -format json > {json_paths[scene]}")
    output = run_sta(args, "trip_sta", body)
    pins = re.search(r"^PWM_PINS (\d+)$", output, re.M)
    trips = re.search(r"^TRIP_PINS (\d+)$", output, re.M)
    if not pins or not trips or not int(pins.group(1)) or not int(trips.group(1)):
        fail("trip: no trip_i or PWM pins found in the routed database")
    lines = [f"asynchronous trip gate, trip_i to pwm_hi_o/pwm_lo_o ({args.stage}, no clock): "
             f"bound {bound:.1f} ps (set_max_delay {max_delay:.1f} ps less the pins' output delay "
             f"{out_delay:.1f} ps, {os.path.basename(sdc)})"]
    bad = []
    for scene in ("WC", "BC"):
        with open(need(json_paths[scene])) as handle:
            checks = [c for c in json.load(handle).get("checks", []) if c.get("type") == "path_delay"]
        ends = {c["endpoint"] for c in checks}
        if len(ends) != int(pins.group(1)):
            fail(f"trip: {len(ends)} of {pins.group(1)} PWM pins have a timed path from trip_i at {scene}")
        worst = max(checks, key=lambda c: float(c["data_arrival_time"]))
        delay = float(worst["data_arrival_time"]) * PS
        required = float(worst["required_time"]) * PS
        if abs(required - bound) > 0.5:
            fail(f"trip: STA's required time {required:.1f} ps at {scene} is not the SDC's bound {bound:.1f} ps")
        lines.append(f"{scene}: worst {delay:.1f} ps ({worst['startpoint']} -> {worst['endpoint']}), "
                     f"slack {bound - delay:.1f} ps, {len(ends)} PWM pins timed")
        if delay > bound:
            bad.append(scene)
    report = "\n".join(lines)
    print(report)
    with open(args.out, "w") as handle:
        handle.write(report + "\n")
    if bad:
        fail("trip: routed trip gate delay above its bound at " + ", ".join(bad))
    print("PASS trip: routed trip gate delay within its bound at WC and BC")


def cmd_redundancy(args):
    cell_line = re.compile(r"^\s*([A-Za-z_][\w]*)\s+(\\\S+|[A-Za-z_][\w.$\[\]]*)\s*\(")
    flops = []
    with open(need(args.netlist)) as handle:
        for line in handle:
            match = cell_line.match(line)
            if match and FLOP_CELL.match(match.group(1)):
                flops.append(match.group(2).lstrip("\\"))
    if not flops:
        fail(f"no flop parsed in {args.netlist}")
    bad = False
    print(f"redundancy in {os.path.basename(args.netlist)} ({len(flops)} flops):")
    for label, prefixes, want in REDUNDANT:
        got = sum(1 for name in flops if any(
            name.startswith(p) if p.endswith(".") else re.match(re.escape(p) + r"(\[|\$|$)", name)
            for p in prefixes))
        verdict = "ok" if got == want else "WRONG"
        bad |= got != want
        print(f"  {label:28s} {got:4d} of {want:4d} {verdict}")
    if bad:
        fail("redundancy: a redundant register was merged or renamed in the flow's netlist")
    print("PASS redundancy: every redundant flop survives the flow's synthesis")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    sub = parser.add_subparsers(dest="command", required=True)
    for name in ("paths", "pnr", "trip"):
        cmd = sub.add_parser(name)
        for option in ("--results", "--reports", "--logs", "--wc-libs", "--bc-libs", "--setrc",
                       "--out"):
            cmd.add_argument(option, required=True)
    sub.choices["paths"].add_argument("--stage", required=True)
    sub.choices["paths"].add_argument("--count", type=int, default=10)
    sub.choices["trip"].add_argument("--stage", default="6_final")
    sub.add_parser("redundancy").add_argument("--netlist", required=True)
    args = parser.parse_args()
    {"paths": cmd_paths, "pnr": cmd_pnr, "trip": cmd_trip,
     "redundancy": cmd_redundancy}[args.command](args)


if __name__ == "__main__":
    main()
