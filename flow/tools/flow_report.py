#!/usr/bin/env python3
"""Reads the stock OpenROAD flow's results for one block and prints its figures.

paths       the worst setup paths at WC of a stage (data pins only), from
            OpenSTA on the stage's database (ideal clocks), the port delays
            and the hold slack of the port paths at WC and BC (informative
            before the clock tree); fails on negative setup slack at WC or a
            failed port-delay check.
pnr         cells, area, utilisation, setup and hold WNS/TNS at WC and BC
            (OpenSTA on the routed database with the flow's extracted
            parasitics and propagated clocks), hold WNS/TNS of the port paths
            (input ports to flops, flops to output ports) at WC and BC, the
            port delays, routed and unrouted nets and the router's DRC count;
            fails on a missing report, an unparsed figure, negative slack
            (the port paths' included), a DRC violation, an unrouted net or a
            failed port-delay check.
redundancy  the redundant flops of echo_check counted in the flow's netlist.
trip        pwm's asynchronous trip gate: the routed delay from the trip_i pins
            to the pwm_hi_o and pwm_lo_o pins (no clock) at WC and BC, the
            path's arrival less the trip pins' input delay, against the bound
            the SDC gives it (its set_max_delay less the PWM pins' maximum
            output delay and the trip pins' maximum input delay); fails when a
            corner exceeds the bound, a PWM pin has no path from a trip pin, or
            the bound cannot be read.

Port-delay check (paths and pnr), on the SDC the stage uses (the flow's
<stage>.sdc): every input port but the clocks and every output port needs
a minimum and a maximum delay, rise and fall, with the minimum below the
maximum. OpenSTA's write_sdc writes equal minimum and maximum values as one
command with neither -min nor -max, the same text as a delay given once for
both, which STA then also applies to hold: such a port has no minimum delay
of its own and fails. A port whose every path is cut by a set_false_path
with only a -from list of ports (rst_ni, por_ni) needs no delay: with
none it is listed as excluded, with both it is checked like any other.
A missing SDC, an unparsed delay or false-path command, a delay on an
object that is not a port of the design, or a port without a delay fails.

Port paths (paths and pnr): from the input ports (clocks excluded) to the
flops and from the flops to the output ports; per endpoint its worst hold
path, TNS the sum of the negative ones. A path from an input straight to an
output (pwm's trip gate) is in neither class, only in the totals.

A missing file or figure is a failure, never a zero.
"""
import argparse
import fnmatch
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
    ("store write bank", ["u_store.write_bank_q"], 1),
    ("store write bank copy", ["u_store.write_bank_copy_q"], 1),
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


# --- SDC as the flow writes it ------------------------------------------------

def tcl_words(text, where):
    """Splits one Tcl command into words: {braced}, [bracketed] (nested) and bare."""
    words, pos = [], 0
    while pos < len(text):
        if text[pos].isspace():
            pos += 1
            continue
        start = pos
        if text[pos] in "{[":
            opening = text[pos]
            closing = "}" if opening == "{" else "]"
            depth = 0
            while pos < len(text):
                if text[pos] == opening:
                    depth += 1
                elif text[pos] == closing:
                    depth -= 1
                    if not depth:
                        break
                pos += 1
            if depth:
                fail(f"port delays: unbalanced {opening} in {where}: {text[:160]}")
            pos += 1
        else:
            while pos < len(text) and not text[pos].isspace():
                pos += 1
        words.append(text[start:pos])
    return words


def sdc_commands(sdc):
    """The commands of a flow-written SDC, continuation lines joined, as word lists."""
    with open(need(sdc)) as handle:
        text = handle.read().replace("\\\n", " ")
    commands = []
    for line in text.splitlines():
        line = line.strip()
        if line and not line.startswith("#"):
            commands.append(tcl_words(line, os.path.basename(sdc)))
    return commands


def sdc_ports(word, where):
    """The port names of an object word: [get_ports {a}] or [list [get_ports {a}] ...];
    None when the word names anything else (pins, cells, clocks)."""
    if not (word.startswith("[") and word.endswith("]")):
        return None
    inner = tcl_words(word[1:-1], where)
    if not inner:
        return None
    if inner[0] == "get_ports":
        names = []
        for item in inner[1:]:
            if item.startswith("-") or item.startswith("["):
                return None
            names += item.strip("{}").split()
        return names or None
    if inner[0] == "list":
        names = []
        for item in inner[1:]:
            ports = sdc_ports(item, where)
            if ports is None:
                return None
            names += ports
        return names or None
    return None


def sdc_clock(word, where):
    """The clock name of a -clock argument: [get_clocks {clk}]."""
    inner = tcl_words(word[1:-1], where) if word.startswith("[") and word.endswith("]") else []
    if len(inner) != 2 or inner[0] != "get_clocks" or len(inner[1].strip("{}").split()) != 1:
        fail(f"port delays: -clock {word} in {where} is not one clock")
    return inner[1].strip("{}")


DELAY_FLAGS = {"-min", "-max", "-rise", "-fall", "-add_delay", "-clock_fall",
               "-network_latency_included", "-source_latency_included"}


def sdc_port_delays(sdc):
    """Reads every set_input_delay and set_output_delay of a flow-written SDC and
    every false path that cuts all paths from a list of ports. Returns
    ({(direction, port): {(clock, rise|fall, min|max): [ps, ...]}}, {excluded port})."""
    where = os.path.basename(sdc)
    delays, excluded = {}, set()
    for words in sdc_commands(sdc):
        command = " ".join(words)[:160]
        if words[0] in ("set_input_delay", "set_output_delay"):
            direction = "input" if words[0] == "set_input_delay" else "output"
            flags, values, objects, clock = set(), [], [], "(no clock)"
            rest = iter(words[1:])
            for word in rest:
                if word == "-clock":
                    clock = sdc_clock(next(rest, ""), where)
                elif word == "-reference_pin":
                    fail(f"port delays: -reference_pin is not read, in {where}: {command}")
                elif word.startswith("-") and not re.fullmatch(r"-[\d.]+(e-?\d+)?", word):
                    if word not in DELAY_FLAGS:
                        fail(f"port delays: unknown option {word} in {where}: {command}")
                    flags.add(word)
                elif re.fullmatch(r"-?[\d.]+(e-?\d+)?", word):
                    values.append(float(word))
                else:
                    objects.append(word)
            if len(values) != 1 or len(objects) != 1:
                fail(f"port delays: no single value and object list parsed in {where}: {command}")
            ports = sdc_ports(objects[0], where)
            if ports is None:
                fail(f"port delays: a delay on something other than ports in {where}: {command}")
            edges = [e for e in ("rise", "fall") if f"-{e}" in flags] or ["rise", "fall"]
            kinds = [k for k in ("min", "max") if f"-{k}" in flags] or ["min", "max"]
            for port in ports:
                table = delays.setdefault((direction, port), {})
                for edge in edges:
                    for kind in kinds:
                        table.setdefault((clock, edge, kind), []).append(values[0])
        elif words[0] == "set_false_path":
            options = [w for w in words[1:] if w.startswith("-")]
            if options == ["-from"] and len(words) == 3:
                ports = sdc_ports(words[2], where)
                if ports:
                    excluded.update(ports)
            elif not set(options) <= {"-from", "-to", "-through", "-setup", "-hold", "-rise_from",
                                      "-fall_from", "-rise_to", "-fall_to", "-rise_through",
                                      "-fall_through"}:
                fail(f"port delays: set_false_path not parsed in {where}: {command}")
    return delays, excluded


# The design's ports and clock sources, printed by OpenSTA beside its figures.
PORTS_TCL = [
    "foreach port [get_ports *] {",
    '  puts "PORT [get_property $port direction] [get_full_name $port]"',
    "}",
    "foreach clock [all_clocks] {",
    "  foreach source [get_property $clock sources] {",
    '    puts "CLOCKPORT [get_full_name $source]"',
    "  }",
    "}",
]


def design_ports(output):
    """{port: direction} and the set of clock source ports from PORTS_TCL's lines."""
    ports = dict((name, direction) for direction, name in re.findall(r"^PORT (\w+) (\S+)$", output, re.M))
    clocks = set(re.findall(r"^CLOCKPORT (\S+)$", output, re.M))
    if not ports:
        fail("port delays: no port of the design listed by OpenSTA")
    return ports, clocks


def ps_list(values):
    return "/".join(f"{v:.1f}" for v in values)


MIN_NOT_BELOW_MAX = "NO MINIMUM DELAY OF ITS OWN"


def delay_values(table, clock, kind):
    """The distinct values (ps) of one port's min or max delays on a clock, rise and fall."""
    return tuple(sorted({v for (c, _, k), found in table.items() if c == clock and k == kind for v in found}))


def port_delay_check(sdc, output):
    """The report lines of the delays per port class, and the failures."""
    delays, excluded = sdc_port_delays(sdc)
    ports, clocks = design_ports(output)
    bad = {}
    for (direction, port) in sorted(delays):
        if port not in ports:
            fail(f"port delays: {port} in {os.path.basename(sdc)} is not a port of the design")
        if ports[port] != direction:
            fail(f"port delays: {direction} delay on the {ports[port]} port {port}")
    for port in sorted(excluded):
        if port not in ports:
            fail(f"port delays: false path from {port}, not a port of the design")
    classes = {}
    for port, direction in ports.items():
        if direction in ("power", "ground"):
            continue  # supply pins of the layout, no timing
        if direction not in ("input", "output"):
            fail(f"port delays: port {port} is {direction}, the check places only inputs and outputs")
        if direction == "input" and port in clocks:
            continue
        if port in excluded and not delays.get((direction, port)):
            verdict, shape = "excluded (set_false_path -from)", ()
        else:
            table = delays.get((direction, port), {})
            faults = []
            for kind in ("min", "max"):
                missing = [e for e in ("rise", "fall")
                           if not any(e == edge and k == kind for (_, edge, k) in table)]
                if missing:
                    qualifier = "" if len(missing) == 2 else f" ({missing[0]})"
                    faults.append(f"NO {kind.upper()}IMUM DELAY{qualifier}")
            for (clock, edge, kind), low in sorted(table.items()):
                high = table.get((clock, edge, "max"))
                if kind == "min" and high and max(low) >= min(high):
                    faults.append(MIN_NOT_BELOW_MAX)
            verdict = "; ".join(dict.fromkeys(faults)) or "ok"
            if port in excluded and verdict == "ok":
                verdict = "ok (set_false_path -from)"
            shape = tuple((clock, delay_values(table, clock, "min"), delay_values(table, clock, "max"))
                          for clock in sorted({c for (c, _, _) in table}))
        base = re.sub(r"\[\d+\]$", "", port)
        classes.setdefault((direction, base, shape, verdict), []).append(port)
    clock_list = ", ".join(sorted(clocks)) or "none"
    lines = [f"Port delays in {os.path.basename(sdc)} (clock ports {clock_list}):"]
    for (direction, base, shape, verdict), members in sorted(classes.items()):
        label = base if len(members) == 1 and members[0] == base else f"{base} ({len(members)} bits)"
        figures = ", ".join(f"{clock} min {ps_list(low) or '-'} ps max {ps_list(high) or '-'} ps"
                            for clock, low, high in shape) or ("-" if "excluded" in verdict else "no delay")
        lines.append(f"  {direction:6s} {label:28s} {figures:44s} {verdict}")
        if not verdict.startswith("ok") and "excluded" not in verdict:
            bad.setdefault(verdict, []).append(label)
    if any(MIN_NOT_BELOW_MAX in verdict for verdict in bad):
        lines.append(f"  {MIN_NOT_BELOW_MAX}: the minimum is not below the maximum. write_sdc writes a delay")
        lines.append("  given with neither -min nor -max and equal -min and -max alike, as one value, and STA")
        lines.append("  checks hold against it too: the port's hold check starts from its setup budget.")
    if {"input", "output"} - {direction for (direction, _, _, _) in classes}:
        fail("port delays: the design lists no input or no output port besides the clocks")
    return lines, [f"port delays, {verdict}: {', '.join(labels)}" for verdict, labels in bad.items()]


# Hold slack of the port paths: input ports (clocks excluded) to flops, flops to
# output ports. Per endpoint the worst path; TNS sums the negative ones.
PORT_HOLD_TCL = [
    "proc flow_report_port_hold {label scene from to} {",
    "  set worst [dict create]",
    "  foreach path_end [find_timing_paths -path_delay min -from $from -to $to -scenes $scene"
    " -group_path_count 1000000 -endpoint_path_count 1] {",
    "    set pin [get_full_name [get_property $path_end endpoint]]",
    "    set slack [$path_end slack]",
    "    if {![dict exists $worst $pin] || $slack < [lindex [dict get $worst $pin] 0]} {",
    "      dict set worst $pin [list $slack [get_full_name [get_property $path_end startpoint]]]",
    "    }",
    "  }",
    '  set ws ""; set tns 0.0; set where "-"',
    "  dict for {pin entry} $worst {",
    "    set slack [lindex $entry 0]",
    '    if {$ws eq "" || $slack < $ws} { set ws $slack; set where "[lindex $entry 1]->$pin" }',
    "    if {$slack < 0} { set tns [expr {$tns + $slack}] }",
    "  }",
    '  if {$ws eq ""} { set ws none }',
    '  puts "PORTHOLD $label $scene [dict size $worst] [llength $to] $ws $tns $where"',
    "}",
    "set flow_report_inputs [all_inputs -no_clocks]",
    "foreach scene {WC BC} {",
    "  flow_report_port_hold in $scene $flow_report_inputs [all_registers]",
    "  flow_report_port_hold out $scene [all_registers] [all_outputs]",
    "}",
]
PORT_HOLD_LABEL = {"in": "input ports to flops", "out": "flops to output ports"}


def port_hold(output):
    """{(in|out, scene): (worst ps, tns ps, endpoints, worst path)} from PORT_HOLD_TCL's lines;
    the endpoints are "N flop pins" or "N of M output ports"."""
    found = {}
    for label, scene, count, ends, worst, total, where in re.findall(
            r"^PORTHOLD (in|out) (\w+) (\d+) (\d+) (\S+) (\S+) (\S+)$", output, re.M):
        if worst == "none" or not int(count):
            fail(f"port paths: no hold path from {PORT_HOLD_LABEL[label]} at {scene}")
        try:
            count = f"{count} flop pins" if label == "in" else f"{count} of {ends} output ports"
            found[(label, scene)] = (float(worst) * PS, float(total) * PS, count, where)
        except ValueError:
            fail(f"port paths: hold slack not parsed at {scene}: {worst} {total}")
    for label in ("in", "out"):
        for scene in ("WC", "BC"):
            if (label, scene) not in found:
                fail(f"port paths: no hold figure parsed for {PORT_HOLD_LABEL[label]} at {scene}")
    return found


def port_hold_lines(hold, scene, prefix=""):
    lines = []
    for label in ("in", "out"):
        worst, total, count, where = hold[(label, scene)]
        lines.append(f"{prefix}{scene} hold, {PORT_HOLD_LABEL[label]}: WNS {min(worst, 0.0):.1f} ps, "
                     f"TNS {total:.1f} ps (worst slack {worst:.1f} ps, {where}; {count})")
    return lines


def cmd_paths(args):
    odb = need(os.path.join(args.results, args.stage + ".odb"))
    sdc = need(os.path.join(args.results, args.stage + ".sdc"))
    json_path = os.path.abspath(args.out) + ".json"
    if os.path.exists(json_path):
        os.remove(json_path)
    output = run_sta(args, "timing_paths", [
        f"read_db {odb}", f"read_sdc {sdc}", f"source {need(args.setrc)}",
        f"report_checks -path_delay max -scenes WC -group_path_count {args.count} "
        f"-format json > {json_path}"] + SLACK_TCL + PORTS_TCL + PORT_HOLD_TCL)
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
    hold = port_hold(output)
    lines.append(f"worst setup slack at WC (data pins) {float(data[0]['slack']) * PS:.1f} ps; "
                 f"all checks: WC setup {slacks[('WC', 'max')][0]:.1f} ps, "
                 f"BC hold {slacks[('BC', 'min')][0]:.1f} ps")
    clocks = ("with propagated clocks" if any(words[0] == "set_propagated_clock" for words in sdc_commands(sdc))
              else "before the clock tree (ideal clocks)")
    lines.append(f"port paths' hold {clocks}, stage {args.stage} (informative):")
    for scene in ("WC", "BC"):
        lines += port_hold_lines(hold, scene, "  ")
    port_lines, bad = port_delay_check(sdc, output)
    report = "\n".join(lines + port_lines)
    print(report)
    with open(args.out, "w") as handle:
        handle.write(report + "\n")
    if float(data[0]["slack"]) < 0:
        bad.append("negative setup slack at WC")
    if bad:
        fail("paths: " + "; ".join(bad))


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
        "set_propagated_clock [all_clocks]", f"read_spef {spef}"] + SLACK_TCL + PORTS_TCL + PORT_HOLD_TCL + [
        # Signal nets with two or more pins and no routed wire are unrouted.
        "set routed 0", "set unrouted 0",
        "foreach net [[ord::get_db_block] getNets] {",
        "  if {[$net getSigType] in {POWER GROUND}} { continue }",
        "  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} { continue }",
        '  if {[$net getWire] == "NULL"} { incr unrouted } else { incr routed }',
        "}",
        'puts "NETS $routed $unrouted"'])
    slacks = corner_slacks(output)
    hold = port_hold(output)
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
        lines += port_hold_lines(hold, scene)
    lines.append(f"routed nets {routed}, unrouted nets {unrouted}")
    lines.append(f"detailed router DRC violations {drc} ({drc_listed} in {os.path.basename(drc_report)})")
    port_lines, port_bad = port_delay_check(sdc, output)
    report = "\n".join(lines + port_lines)
    print(report)
    with open(args.out, "w") as handle:
        handle.write(report + "\n")
    bad = [f"{s} {k} slack" for (s, k), (w, _) in slacks.items() if w < 0]
    bad += [f"{scene} hold slack of the {PORT_HOLD_LABEL[label]}" for scene in ("WC", "BC")
            for label in ("in", "out") if hold[(label, scene)][0] < 0]
    bad += port_bad
    if drc or drc_listed:
        bad.append("DRC violations")
    if unrouted or not routed:
        bad.append("unrouted nets")
    if bad:
        fail("pnr: " + "; ".join(bad))
    print("PASS pnr: routed, no DRC violation, no negative setup or hold slack at WC and BC "
          "(port paths included), a minimum and a maximum delay on every port")


# The trip gate's SDC bound: a set_max_delay from the trip pins to the PWM
# pins. STA adds the trip pins' clock-relative input delay to the path's
# arrival and subtracts the PWM pins' output delay from the maximum delay, so
# the pin-to-pin bound is the maximum delay less both (the SDC writes it so),
# and the pin-to-pin delay is the arrival less the input delay.
TRIP_FROM = "trip_i*"
TRIP_TO = "pwm_hi_o* pwm_lo_o*"


def sdc_max_delays(delays, direction, patterns, what, sdc):
    """The one maximum delay (ps) of the ports of a direction that match patterns."""
    values = {v for (d, port), table in delays.items()
              if d == direction and any(fnmatch.fnmatchcase(port, p) for p in patterns.split())
              for (_, _, kind), found in table.items() if kind == "max" for v in found}
    if len(values) != 1:
        fail(f"trip: the {what}' maximum {direction} delay is not one value in {sdc}: {sorted(values)}")
    return values.pop()


def sdc_trip_bound(sdc):
    """The trip gate's set_max_delay, the PWM pins' maximum output delay and the
    trip pins' maximum input delay (ps) from a flow-written SDC."""
    with open(need(sdc)) as handle:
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
    delays, _ = sdc_port_delays(sdc)
    out_delay = sdc_max_delays(delays, "output", TRIP_TO, "PWM pins", sdc)
    in_delay = sdc_max_delays(delays, "input", TRIP_FROM, "trip pins", sdc)
    return bounds[0], out_delay, in_delay


def cmd_trip(args):
    odb = need(os.path.join(args.results, args.stage + ".odb"))
    sdc = need(os.path.join(args.results, args.stage + ".sdc"))
    spef = os.path.join(args.results, args.stage + ".spef")
    max_delay, out_delay, in_delay = sdc_trip_bound(sdc)
    bound = max_delay - out_delay - in_delay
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
             f"bound {bound:.1f} ps (set_max_delay {max_delay:.1f} ps less the PWM pins' output delay "
             f"{out_delay:.1f} ps and the trip pins' input delay {in_delay:.1f} ps, "
             f"{os.path.basename(sdc)})"]
    bad = []
    for scene in ("WC", "BC"):
        with open(need(json_paths[scene])) as handle:
            checks = [c for c in json.load(handle).get("checks", []) if c.get("type") == "path_delay"]
        ends = {c["endpoint"] for c in checks}
        if len(ends) != int(pins.group(1)):
            fail(f"trip: {len(ends)} of {pins.group(1)} PWM pins have a timed path from trip_i at {scene}")
        worst = max(checks, key=lambda c: float(c["data_arrival_time"]))
        # The path starts at the trip pin with its input delay as arrival.
        start = (worst.get("source_path") or [{}])[0]
        if (start.get("pin") != worst["startpoint"] or "arrival" not in start
                or abs(float(start["arrival"]) * PS - in_delay) > 0.5):
            fail(f"trip: the arrival at {worst['startpoint']} at {scene} is not the trip pins' input delay "
                 f"{in_delay:.1f} ps: {start}")
        delay = float(worst["data_arrival_time"]) * PS - in_delay
        required = float(worst["required_time"]) * PS
        if abs(required - (max_delay - out_delay)) > 0.5:
            fail(f"trip: STA's required time {required:.1f} ps at {scene} is not the SDC's maximum delay "
                 f"less the output delay, {max_delay - out_delay:.1f} ps")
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
