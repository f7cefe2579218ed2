#!/usr/bin/env python3
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CLOCK_PERIOD_PS = 2500
EXCEPTIONS = ("set_false_path", "set_multicycle_path", "set_max_delay", "set_min_delay",
              "set_disable_timing", "set_case_analysis")


def fail(message):
    print(f"signoff: FAIL {message}")
    sys.exit(1)


def read(path):
    if not path.is_file():
        fail(f"missing report {path.name}")
    return path.read_text(errors="replace").splitlines()


def route_violations(log_dir, report_dir):
    counts = []
    for line in read(log_dir / "5_2_route.log"):
        if "Number of violations" in line:
            match = re.search(r"Number of violations = (\d+)\.?\s*$", line)
            if not match:
                fail(f"unparsed route line: {line.strip()}")
            counts.append(int(match.group(1)))
    if not counts:
        fail("route log has no violation count")

    # the marker file lists every violation left after the last iteration
    markers = 0
    for line in read(report_dir / "5_route_drc.rpt"):
        if line.startswith("violation type"):
            markers += 1
        elif line.strip() and not line.startswith((" ", "\t", "srcs", "bbox", "layer")):
            fail(f"unparsed drc line: {line.strip()}")
    return counts[-1], markers


def final_timing(log_dir):
    routed = None
    slack = {}
    tns = {}
    corner = None
    for line in read(log_dir / "timing_final.log"):
        if line.startswith("nets routed"):
            match = re.fullmatch(r"nets routed (\d+) of (\d+)", line.strip())
            if not match:
                fail(f"unparsed line: {line.strip()}")
            routed = (int(match.group(1)), int(match.group(2)))
        elif line.startswith("corner "):
            corner = line.split()[1]
        elif line.startswith(("worst setup", "worst hold")):
            match = re.match(r"worst (setup|hold)\s+slack\s+(-?\d+) ps", line)
            if not match or corner not in CORNERS:
                fail(f"unparsed line: {line.strip()}")
            slack[(corner, match.group(1))] = int(match.group(2))
        elif line.startswith(("setup tns", "hold tns")):
            match = re.fullmatch(r"(setup|hold) tns (-?\d+) ps", line.strip())
            if not match or corner not in CORNERS:
                fail(f"unparsed line: {line.strip()}")
            tns[(corner, match.group(1))] = int(match.group(2))
    if routed is None:
        fail("timing log has no routed net count")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if (corner, check) not in slack or (corner, check) not in tns:
                fail(f"timing log has no {corner} {check} slack")
    return routed, slack, tns


def netlist_ports(result_dir):
    modules = 0
    ports = {"input": set(), "output": set()}
    for line in read(result_dir / "6_final.v"):
        words = line.split()
        if not words:
            continue
        if words[0] == "module":
            modules += 1
        elif words[0] in ("input", "output", "inout"):
            match = re.fullmatch(r"(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\S+);",
                                 line.strip())
            if not match or match.group(1) == "inout":
                fail(f"unparsed netlist port: {line.strip()}")
            direction, high, low, name = match.groups()
            if high is None:
                ports[direction].add(name)
            else:
                first, last = sorted((int(high), int(low)))
                ports[direction].update(f"{name}[{bit}]" for bit in range(first, last + 1))
    if modules != 1:
        fail(f"final netlist holds {modules} modules, expected the flat top alone")
    return ports


def port_names(line):
    match = re.search(r"\[get_ports \{([^}]*)\}\]\s*$", line)
    if not match:
        fail(f"unparsed port line: {line.strip()}")
    return match.group(1).split()


def port_constraints(result_dir):
    # the flow rewrites the constraints at every stage, and a port delay that has
    # lost its reference pin is timed against the ideal clock edge
    clocks = set()
    found = {(kind, bound): set() for kind in ("input", "output") for bound in ("min", "max")}
    driven = set()
    loaded = set()
    for line in read(result_dir / "6_final.sdc"):
        if line.startswith("create_clock"):
            match = re.search(r"-period\s+([\d.]+)\s.*\[get_ports \{([^}]*)\}\]\s*$", line)
            if not match:
                fail(f"unparsed clock line: {line.strip()}")
            if float(match.group(1)) != CLOCK_PERIOD_PS:
                fail(f"clock period {match.group(1)} ps, not {CLOCK_PERIOD_PS} ps")
            clocks.update(match.group(2).split())
        elif line.startswith(EXCEPTIONS):
            # the constraints hold no timing exception, so one here was added without
            # its reason being written down
            fail(f"timing exception: {line.strip()}")
        elif line.startswith(("set_input_delay", "set_output_delay")):
            if "-reference_pin" not in line:
                fail(f"port delay without reference pin: {line.strip()}")
            match = re.search(r"\s-(min|max)\s.*\[get_ports \{([^}]*)\}\]\s*$", line)
            if not match:
                fail(f"unparsed port delay: {line.strip()}")
            kind = "input" if line.startswith("set_input_delay") else "output"
            found[(kind, match.group(1))].update(match.group(2).split())
        elif line.startswith("set_driving_cell"):
            if not re.match(r"set_driving_cell\s.*-lib_cell\s+\S+\s.*-pin\s", line):
                fail(f"driving cell without a cell and pin: {line.strip()}")
            driven.update(port_names(line))
        elif line.startswith("set_input_transition"):
            match = re.match(r"set_input_transition\s.*?([\d.]+)\s+\[get_ports", line)
            if not match or float(match.group(1)) <= 0:
                fail(f"input transition without a positive value: {line.strip()}")
            driven.update(port_names(line))
        elif line.startswith("set_load"):
            match = re.match(r"set_load\s.*?([\d.]+)\s+\[get_ports", line)
            if not match or float(match.group(1)) <= 0:
                fail(f"port load without a positive value: {line.strip()}")
            loaded.update(port_names(line))
    if not clocks:
        fail("final constraints have no clock on a port")

    # Every input, the clock too, needs a drive and the load of the wire outside, and
    # every output its load. Every data port also needs its minimum and maximum delay.
    ports = netlist_ports(result_dir)
    for kind, named, what in (("input", driven, "drive"), ("input", loaded, "load"),
                              ("output", loaded, "load")):
        missing = ports[kind] - named
        if missing:
            fail(f"{len(missing)} {kind} ports without a {what}, first {sorted(missing)[0]}")
    inputs = len(ports["input"])
    outputs = len(ports["output"])
    ports["input"] -= clocks
    for (kind, bound), named in found.items():
        missing = ports[kind] - named
        if missing:
            fail(f"{len(missing)} {kind} ports without a {bound} delay, "
                 f"first {sorted(missing)[0]}")
    return len(ports["input"]) + len(ports["output"]), inputs, outputs


def main():
    if len(sys.argv) != 4:
        fail("usage: signoff.py <log directory> <report directory> <result directory>")
    log_dir = Path(sys.argv[1])
    report_dir = Path(sys.argv[2])
    result_dir = Path(sys.argv[3])

    delays, inputs, outputs = port_constraints(result_dir)
    violations, markers = route_violations(log_dir, report_dir)
    (routed, nets), slack, tns = final_timing(log_dir)

    print(f"{delays} ports with minimum and maximum delays against the reference pin")
    print(f"{inputs} inputs with a drive and a load, {outputs} outputs with a load")
    print(f"nets routed {routed} of {nets}")
    print(f"router drc violations {violations} (markers {markers})")
    for corner in CORNERS:
        print(f"{corner} setup {slack[(corner, 'setup')]:+d} ps  "
              f"hold {slack[(corner, 'hold')]:+d} ps")

    faults = []
    if nets == 0 or routed != nets:
        faults.append(f"{nets - routed} nets unrouted")
    if violations or markers:
        faults.append("router drc violations")
    faults += [f"{corner} {check} slack negative"
               for (corner, check), value in slack.items() if value < 0]
    # the worst path line names one path group, and the total covers them all
    faults += [f"{corner} {check} total negative slack {value} ps"
               for (corner, check), value in tns.items() if value < 0]
    if faults:
        fail(", ".join(faults))
    print("signoff: PASS")


if __name__ == "__main__":
    main()
