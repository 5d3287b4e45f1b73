#!/usr/bin/env python3
# Layout report of one unit

import argparse
import json
import re
import sys
from pathlib import Path

PLATFORM = "ihp-sg13g2"
CORNERS = ("slow", "fast")
FLOW_STAGES = ("synth", "floorplan", "place", "cts", "grt", "route", "finish")
SLACK_STAGES = ("floorplan", "place", "cts", "grt", "final")
SLACK_KEYS = ("setup_ws", "setup_tns", "hold_ws", "hold_tns")


class Report:
    def __init__(self):
        self.problems = []
        self.misses = []

    def problem(self, text):
        self.problems.append(text)
        print(f"pnr_report: MISSING {text}")


def read_times(path, report):
    times = {}
    if not path.is_file():
        report.problem(f"stage times ({path})")
        return times
    for line in path.read_text().splitlines():
        fields = line.split()
        if len(fields) == 2 and fields[1].isdigit():
            times[fields[0]] = ("done", int(fields[1]))
        elif len(fields) == 3 and fields[1] == "failed" and fields[2].isdigit():
            times[fields[0]] = ("failed", int(fields[2]))
        else:
            report.problem(f"unparsed stage time line '{line}'")
    return times


def read_slack(path, report):
    slack = {}
    if not path.is_file():
        report.problem(f"corner slack report ({path})")
        return slack
    pattern = re.compile(r"^(\w+) (\w+) setup_ws (\S+) setup_tns (\S+) hold_ws (\S+) hold_tns (\S+)$")
    for line in path.read_text().splitlines():
        match = pattern.match(line)
        if not match:
            report.problem(f"unparsed corner slack line '{line}'")
            continue
        stage, corner = match.group(1), match.group(2)
        try:
            values = [float(value) for value in match.groups()[2:]]
        except ValueError:
            report.problem(f"unparsed corner slack line '{line}'")
            continue
        # Keep the last line of a stage, which is the latest run
        slack[(stage, corner)] = dict(zip(SLACK_KEYS, values))
    return slack


def read_metrics(path, report, keys):
    if not path.is_file():
        report.problem(f"flow metrics ({path})")
        return {}
    try:
        metrics = json.loads(path.read_text())
    except json.JSONDecodeError:
        report.problem(f"unparsed flow metrics ({path})")
        return {}
    found = {}
    for key in keys:
        if key in metrics:
            found[key] = metrics[key]
        else:
            report.problem(f"metric {key} in {path.name}")
    return found


def read_power(path, report):
    if not path.is_file():
        report.problem(f"final report ({path})")
        return {}
    power = {}
    corner = None
    in_power = False
    for line in path.read_text().splitlines():
        if "report_power" in line:
            in_power = True
            continue
        if not in_power:
            continue
        match = re.match(r"^Corner: (\w+)", line)
        if match:
            corner = match.group(1)
            continue
        match = re.match(r"^Total\s+\S+\s+\S+\s+\S+\s+(\S+)", line)
        if match and corner:
            power[corner] = float(match.group(1))
    for corner in CORNERS:
        if corner not in power:
            report.problem(f"{corner} corner power in {path.name}")
    return power


def expand_ports(netlist, report):
    ports = {"input": [], "output": []}
    if not netlist.is_file():
        report.problem(f"final netlist ({netlist})")
        return ports
    pattern = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?([\w$]+)\s*;")
    for line in netlist.read_text().splitlines():
        match = pattern.match(line)
        if not match:
            continue
        direction, high, low, name = match.groups()
        if high is None:
            ports[direction].append(name)
        else:
            step = 1 if int(high) >= int(low) else -1
            for bit in range(int(low), int(high) + step, step):
                ports[direction].append(f"{name}[{bit}]")
    if not ports["input"] and not ports["output"]:
        report.problem(f"ports of the final netlist ({netlist})")
    return ports


def read_port_delays(sdc, report):
    """Return the clock ports, the ports with a false path from them, and the delay kinds per port."""
    clocks, async_inputs = set(), set()
    delays = {"input": {}, "output": {}}
    if not sdc.is_file():
        report.problem(f"final constraints ({sdc})")
        return clocks, async_inputs, delays
    text = sdc.read_text().replace("\\\n", " ")
    for command in text.splitlines():
        names = re.findall(r"get_ports \{([^}]+)\}", command)
        if command.startswith("create_clock"):
            clocks.update(names)
        elif command.startswith("set_false_path"):
            source = command.split(" -to ")[0]
            async_inputs.update(re.findall(r"get_ports \{([^}]+)\}", source))
        elif command.startswith(("set_input_delay", "set_output_delay")):
            direction = "input" if command.startswith("set_input") else "output"
            kinds = {"min", "max"}
            if " -min" in command and " -max" not in command:
                kinds = {"min"}
            elif " -max" in command and " -min" not in command:
                kinds = {"max"}
            for name in names:
                delays[direction].setdefault(name, set()).update(kinds)
    return clocks, async_inputs, delays


def format_slack(values):
    if values is None:
        return "missing"
    return f"{values['setup_ws']:8.3f} {values['setup_tns']:10.3f} {values['hold_ws']:8.3f} {values['hold_tns']:10.3f}"


def main():
    parser = argparse.ArgumentParser(description="Print the layout figures of one unit")
    parser.add_argument("--unit", required=True)
    parser.add_argument("--work", required=True, type=Path)
    parser.add_argument("--times", required=True, type=Path)
    args = parser.parse_args()

    report = Report()
    base = Path(PLATFORM) / args.unit / "base"
    logs = args.work / "logs" / base
    reports = args.work / "reports" / base
    print(f"pnr_report: {args.unit} from {args.work}")

    # Print how far the flow got
    times = read_times(args.times, report)
    print("")
    print(f"{'stage':10} {'status':8} {'wall (s)':>9}")
    total = 0
    for stage in FLOW_STAGES:
        status, seconds = times.get(stage, ("not run", None))
        total += seconds or 0
        shown = "" if seconds is None else str(seconds)
        print(f"{stage:10} {status:8} {shown:>9}")
        if status != "done":
            report.problem(f"flow stage {stage} ({status})")
    print(f"{'total':10} {'':8} {total:>9}")

    # Print setup and hold slack per corner
    slack = read_slack(reports / "corner_slack.rpt", report)
    print("")
    print(f"{'stage':10} {'corner':6} {'setup WNS':>8} {'setup TNS':>10} {'hold WNS':>8} {'hold TNS':>10}  (ns)")
    for stage in SLACK_STAGES:
        for corner in CORNERS:
            values = slack.get((stage, corner))
            if values is None:
                report.problem(f"{stage} slack at the {corner} corner")
            print(f"{stage:10} {corner:6} {format_slack(values)}")

    # Print the router, antenna, area and power figures
    route_keys = [
        "detailedroute__route__drc_errors",
        "detailedroute__antenna__violating__nets",
        "detailedroute__antenna__violating__pins",
    ]
    route = read_metrics(logs / "5_2_route.json", report, route_keys)
    antennas = None
    if route_keys[1] in route and route_keys[2] in route:
        antennas = (route[route_keys[1]], route[route_keys[2]])
    final_keys = [
        "finish__design__die__area",
        "finish__design__core__area",
        "finish__design__instance__count__stdcell",
        "finish__design__instance__area__stdcell",
        "finish__design__instance__count__macros",
        "finish__design__instance__area__macros",
        "finish__design__instance__utilization",
    ]
    final = read_metrics(logs / "6_report.json", report, final_keys)

    # Check that every port has a minimum and a maximum delay
    results = args.work / "results" / base
    ports = expand_ports(results / "6_final.v", report)
    clocks, async_inputs, delays = read_port_delays(results / "6_final.sdc", report)
    timed_ports = 0
    bare_ports = []
    for direction in ("input", "output"):
        for name in ports[direction]:
            if direction == "input" and (name in clocks or (name in async_inputs and name not in delays["input"])):
                continue
            timed_ports += 1
            if delays[direction].get(name, set()) != {"min", "max"}:
                bare_ports.append(name)
    power = read_power(reports / "6_finish.rpt", report)

    def shown(value, form="{}"):
        return "missing" if value is None else form.format(value)

    drc = route.get("detailedroute__route__drc_errors")
    print("")
    print(f"{'figure':34} value")
    rows = [
        ("router DRC violations", shown(drc)),
        ("antenna violations (nets, pins)", shown(antennas, "{0[0]}, {0[1]}")),
        ("die area (um^2)", shown(final.get("finish__design__die__area"), "{:.0f}")),
        ("core area (um^2)", shown(final.get("finish__design__core__area"), "{:.0f}")),
        ("standard cells", shown(final.get("finish__design__instance__count__stdcell"))),
        ("standard cell area (um^2)", shown(final.get("finish__design__instance__area__stdcell"), "{:.0f}")),
        ("macros", shown(final.get("finish__design__instance__count__macros"))),
        ("macro area (um^2)", shown(final.get("finish__design__instance__area__macros"), "{:.0f}")),
        ("ports with min and max delays", f"{timed_ports - len(bare_ports)} of {timed_ports}"),
        ("utilization (%)", shown(final.get("finish__design__instance__utilization"), "{:.1%}").rstrip("%")),
    ]
    for corner in CORNERS:
        value = power.get(corner)
        rows.append((f"power at the {corner} corner (mW)", shown(None if value is None else value * 1e3, "{:.3f}")))
    for name, value in rows:
        print(f"{name:34} {value}")

    # Name every missed target
    for corner in CORNERS:
        values = slack.get(("final", corner))
        if values and values["setup_ws"] < 0:
            report.misses.append(f"negative setup slack at the {corner} corner")
        if values and values["hold_ws"] < 0:
            report.misses.append(f"negative hold slack at the {corner} corner")
    if drc is not None and drc != 0:
        report.misses.append(f"{drc} router DRC violations")
    if antennas is not None and sum(antennas) != 0:
        report.misses.append("antenna violations after the router")
    if bare_ports:
        report.misses.append(f"{len(bare_ports)} ports without both delays (first {bare_ports[0]})")

    print("")
    if report.problems:
        print(f"pnr_report: FAILED, {len(report.problems)} sections missing or unparsed")
        return 1
    if report.misses:
        print(f"pnr_report: FAILED, targets missed: {'; '.join(report.misses)}")
        return 2
    print("pnr_report: every target met")
    return 0


if __name__ == "__main__":
    sys.exit(main())
