#!/usr/bin/env python3
# Layout sign-off check
import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
SIZE_FIGURES = (
    "finish__design__instance__count__stdcell",
    "finish__design__instance__count__macros",
    "finish__design__instance__area",
    "finish__design__instance__utilization",
)
PORTS = r"\[get_ports (?:\{([^}]*)\}|([^\]\s]+))\]"
CONSTRAINTS = Path(__file__).resolve().parent / "constraints.sdc"


class Check:
    def __init__(self, top):
        self.top = top
        self.misses = []

    def say(self, text):
        print(f"check {self.top}: {text}", flush=True)

    def miss(self, text):
        self.misses.append(text)
        self.say(f"FAIL {text}")

    def read(self, path):
        if not path.is_file():
            self.miss(f"missing file {path}")
            return None
        return path.read_text()


def raw_reset_designs(check):
    # Designs whose rst_n is the raw reset pin, as the constraints list them
    text = check.read(CONSTRAINTS)
    if text is None:
        return None
    match = re.search(r"^set raw_reset_designs \{([^}]*)\}$", text, re.M)
    if not match:
        check.miss(f"{CONSTRAINTS.name} has no list raw_reset_designs")
        return None
    return match.group(1).split()


def reset_false_path(sdc):
    # A false path from rst_n alone, as the layout wrote it back
    pattern = re.compile(r"^set_false_path\b(?!.*-(?:to|through)\b).*-from " + PORTS)
    for line in re.sub(r"\\\n\s*", " ", sdc).splitlines():
        match = pattern.match(line)
        if match and "rst_n" in (match.group(1) or match.group(2)).split():
            return True
    return False


def check_signoff(check, text, raw_reset):
    # Setup and hold at each corner
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            match = re.search(rf"^signoff {corner} {kind} worst slack (\S+) ps (\S+)$", text, re.M)
            if not match:
                check.miss(f"signoff.txt has no {corner} {kind} slack")
                continue
            slack = float(match.group(1))
            if slack < 0 or match.group(2) != "met":
                check.miss(f"{corner} {kind} worst slack {slack} ps")
            else:
                check.say(f"{corner} {kind} worst slack {slack} ps")

    # Recovery and removal at each corner. Only a raw reset pin, which is a
    # false path, may leave them without a figure.
    for corner in CORNERS:
        for kind in ("recovery", "removal"):
            match = re.search(rf"^signoff {corner} {kind} worst slack (\S+) (?:ps (\S+)|at (\d+) asynchronous pins)$",
                              text, re.M)
            if not match:
                check.miss(f"signoff.txt has no {corner} {kind} slack")
            elif match.group(1) == "none":
                if raw_reset:
                    check.say(f"{corner} {kind} not timed, rst_n is the raw reset pin")
                else:
                    check.miss(f"{corner} {kind} has no timed path at {match.group(3)} asynchronous pins")
            elif match.group(2) is None:
                check.miss(f"signoff.txt {corner} {kind} line does not parse")
            else:
                slack = float(match.group(1))
                if slack < 0 or match.group(2) != "met":
                    check.miss(f"{corner} {kind} worst slack {slack} ps")
                else:
                    check.say(f"{corner} {kind} worst slack {slack} ps")

    # Wires and router violations
    match = re.search(r"^signoff unrouted (\d+) of (\d+) nets$", text, re.M)
    if not match:
        check.miss("signoff.txt has no unrouted net count")
    elif int(match.group(1)) != 0 or int(match.group(2)) == 0:
        check.miss(f"{match.group(1)} of {match.group(2)} nets unrouted")
    else:
        check.say(f"every one of {match.group(2)} nets routed")
    match = re.search(r"^signoff drc (\d+) violations$", text, re.M)
    if not match:
        check.miss("signoff.txt has no router violation count")
    elif int(match.group(1)) != 0:
        check.miss(f"{match.group(1)} router violations")
    else:
        check.say("no router violation in the sign-off count")


def check_metrics(check, route, final):
    # Read the flow's own figures
    misses = len(check.misses)
    figures = {}
    for name, text in (("route", route), ("final", final)):
        if text is None:
            continue
        try:
            figures.update(json.loads(text))
        except json.JSONDecodeError as error:
            check.miss(f"{name} metrics do not parse: {error}")
    limits = (
        ("detailedroute__route__drc_errors", "router violations"),
        ("finish__timing__drv__setup_violation_count", "setup violations"),
        ("finish__timing__drv__hold_violation_count", "hold violations"),
    )
    for key, label in limits:
        if key not in figures:
            check.miss(f"flow metrics have no {key}")
        elif figures[key] != 0:
            check.miss(f"{figures[key]} {label} in the flow metrics")
    for key in ("finish__timing__setup__ws", "finish__timing__hold__ws"):
        if key not in figures:
            check.miss(f"flow metrics have no {key}")
        elif figures[key] < 0:
            check.miss(f"{key} is {figures[key]}")
    if len(check.misses) == misses:
        check.say("flow metrics agree: no router violation, no setup or hold violation")

    # Size of the layout, for the record
    size = [figures.get(key) for key in SIZE_FIGURES]
    if None in size:
        check.miss("flow metrics have no cell count, area or utilization")
    else:
        cells, macros, area, utilization = size
        check.say(f"{cells} standard cells, {macros} macros, {area:.1f} um2 of cells, "
                  f"utilization {100 * utilization:.1f}%")


def check_report(check, text):
    # Every section the final report must hold, with its figure
    sections = (
        ("report_tns", r"^tns max (\S+)$"),
        ("report_wns", r"^wns max (\S+)$"),
        ("setup_violation_count", r"^setup violation count (\d+)$"),
        ("hold_violation_count", r"^hold violation count (\d+)$"),
    )
    for name, pattern in sections:
        match = re.search(rf"^finish {name}\n-+\n(.*)$", text, re.M)
        if not match or not re.match(pattern, match.group(1)):
            check.miss(f"6_finish.rpt has no {name} section")
            continue
        value = float(re.match(pattern, match.group(1)).group(1))
        if value != 0:
            check.miss(f"6_finish.rpt {name} is {value}")
    for name in ("max_slew_violation_count", "max_cap_violation_count", "max_fanout_violation_count"):
        match = re.search(rf"^finish {name}\n-+\n.*count (\d+)$", text, re.M)
        if not match:
            check.miss(f"6_finish.rpt has no {name} section")
        else:
            check.say(f"{name.replace('_', ' ')} {match.group(1)}")


def netlist_ports(check, text):
    # Ports of the top module, one name per bit
    match = re.search(rf"^module {re.escape(check.top)}\s*\(.*?\);(.*?)^endmodule", text, re.M | re.S)
    if not match:
        check.miss(f"6_final.v has no module {check.top}")
        return {}
    ports = {}
    declaration = re.compile(r"^\s*(input|output|inout)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s*)?(\S+?)\s*;", re.M)
    for direction, high, low, name in declaration.findall(match.group(1)):
        name = name.lstrip("\\")
        if high:
            step = 1 if int(high) >= int(low) else -1
            for index in range(int(low), int(high) + step, step):
                ports[f"{name}[{index}]"] = direction
        else:
            ports[name] = direction
    return ports


def check_ports(check, sdc, netlist):
    ports = netlist_ports(check, netlist)
    if not ports:
        check.miss("no ports read from 6_final.v")
        return

    # Clock sources need no port delay
    clocks = set()
    for line in sdc.splitlines():
        if line.startswith("create_clock"):
            for braced, bare in re.findall(PORTS, line):
                clocks.update((braced or bare).split())

    # Delays as the layout wrote its constraints back
    delays = {}
    pattern = re.compile(r"^set_(input|output)_delay .*" + PORTS)
    for line in sdc.splitlines():
        match = pattern.match(line)
        if not match:
            continue
        side = re.search(r" -(min|max) ", line)
        sides = [side.group(1)] if side else ["min", "max"]
        for name in (match.group(2) or match.group(3)).split():
            for one in sides:
                delays.setdefault((name, match.group(1)), set()).add(one)

    # Every other port has a minimum and a maximum on its own side
    lacking = []
    for name, direction in sorted(ports.items()):
        if name in clocks:
            continue
        kind = "input" if direction == "input" else "output"
        if delays.get((name, kind), set()) != {"min", "max"}:
            lacking.append(name)
    timed = len(ports) - len(clocks & set(ports))
    if lacking:
        shown = " ".join(lacking[:8])
        check.miss(f"{len(lacking)} of {timed} ports lack a minimum or maximum delay, such as {shown}")
    else:
        check.say(f"all {timed} ports but the clock have a minimum and a maximum delay")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--work", required=True, type=Path, help="the flow's WORK_HOME")
    parser.add_argument("--platform", default="asap7")
    parser.add_argument("--variant", default="base")
    arguments = parser.parse_args()

    check = Check(arguments.top)
    part = Path(arguments.platform) / arguments.top / arguments.variant
    reports = arguments.work / "reports" / part
    logs = arguments.work / "logs" / part
    results = arguments.work / "results" / part

    # Read every file before judging any
    signoff = check.read(reports / "signoff.txt")
    finish = check.read(reports / "6_finish.rpt")
    route = check.read(logs / "5_2_route.json")
    final = check.read(logs / "6_report.json")
    sdc = check.read(results / "6_final.sdc")
    netlist = check.read(results / "6_final.v")

    # The reset is a false path exactly where it is the raw pin
    raw_designs = raw_reset_designs(check)
    raw_reset = raw_designs is not None and arguments.top in raw_designs
    if sdc is not None and raw_designs is not None:
        if reset_false_path(sdc) != raw_reset:
            check.miss("rst_n is " + ("not " if raw_reset else "") + "a false path in 6_final.sdc")
        else:
            check.say("rst_n is " + ("a false path, the raw reset pin" if raw_reset else "timed as an input"))

    # The constraints that layout wrote back must leave the reset checks on
    if sdc is not None:
        switch = re.findall(r"^set sta_recovery_removal_checks_enabled (\S+)$", sdc, re.M)
        if switch and switch[-1] != "1":
            check.miss("6_final.sdc turns recovery and removal checks off")

    if signoff is not None:
        check_signoff(check, signoff, raw_reset)
    if route is not None and final is not None:
        check_metrics(check, route, final)
    if finish is not None:
        check_report(check, finish)
    if sdc is not None and netlist is not None:
        check_ports(check, sdc, netlist)

    if check.misses:
        check.say(f"{len(check.misses)} sign-off misses")
        return 1
    check.say("sign-off met")
    return 0


if __name__ == "__main__":
    sys.exit(main())
