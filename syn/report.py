import glob
import json
import os
import re
import sys

# Reads the stock flow's statistics, metrics and logs, and fails on a missing,
# unparsed or failing figure.
# Usage: report.py synth REPORT_DIR LOG_DIR, report.py pnr REPORT_DIR LOG_DIR WORK_DIR,
# or report.py sta REPORT_DIR STA_LOG

CORNERS = ["WC", "BC"]
CLOCK = "clk"
CHECKS = {"setup": "max", "recovery": "max", "hold": "min", "removal": "min"}
TABLE = [(CLOCK, "setup"), (CLOCK, "hold"), ("asynchronous", "recovery"), ("asynchronous", "removal")]
SLACK_KINDS = ["reg2reg", "in2reg", "reg2out", "in2out"]


def fail(message):
    print("FAIL " + message)
    sys.exit(1)


def need(path):
    if not os.path.exists(path):
        fail("missing " + path)
    return path


def cell_counts(report_dir):
    path = need(os.path.join(report_dir, "synth_stat.txt"))
    cells = flops = None
    for line in open(path):
        fields = line.split()
        if len(fields) == 3 and fields[2] == "cells" and cells is None:
            cells = int(fields[0])
        elif len(fields) == 3 and re.match(r"(ASYNC_)?DFF|SDF|DHL|DLL", fields[2]):
            flops = (flops or 0) + int(fields[0])
    if cells is None or flops is None:
        fail("no cell or flop count in " + path)
    return cells, flops


def metrics(path, stage, keys):
    data = json.load(open(need(path)))
    values = {}
    for key in keys:
        full = stage + "__" + key
        if not isinstance(data.get(full), (int, float)):
            fail("no %s in %s" % (full, path))
        values[key] = data[full]
    return values


# SLACK PER PATH GROUP

def path_figure(fields, path, line):
    # <slack> <from> <to>, or none
    if fields == ["none"]:
        return None
    try:
        if len(fields) == 3:
            return (float(fields[0]), fields[1], fields[2])
    except ValueError:
        pass
    fail("unparsed line in %s: %s" % (path, line.strip()))


def group_line(fields, path, line, groups):
    # CORNER <corner> <group> <check> ..., where group all is the worst of every group
    checks = {"all": ("max", "min"), "asynchronous": ("recovery", "removal")}
    if len(fields) < 5 or fields[1] not in CORNERS or fields[3] not in checks.get(fields[2], ("setup", "hold")) \
            or (fields[2], fields[3]) in groups.get(fields[1], {}):
        fail("unparsed line in %s: %s" % (path, line.strip()))
    groups.setdefault(fields[1], {})[(fields[2], fields[3])] = path_figure(fields[4:], path, line)


def check_groups(groups, path):
    # The clock group must be timed at every corner. The asynchronous group is
    # empty where the reset port has its false path. The worst line of each
    # delay must be the worst path over all groups.
    for corner in CORNERS:
        lines = groups.get(corner, {})
        for key in TABLE + [("all", "max"), ("all", "min")]:
            if key not in lines:
                fail("no %s %s line at %s in %s" % (key + (corner, path)))
        for key in TABLE[:2]:
            if lines[key] is None:
                fail("no timed %s %s path at %s in %s" % (key + (corner, path)))
        for delay in ("max", "min"):
            slacks = [value[0] for (group, check), value in lines.items()
                      if group != "all" and CHECKS[check] == delay and value is not None]
            if lines[("all", delay)] is None or lines[("all", delay)][0] != min(slacks):
                fail("worst %s path at %s is in no group line of %s" % (delay, corner, path))


def print_groups(groups):
    for corner in CORNERS:
        lines = groups[corner]
        for group, check in TABLE + [key for key in lines if key not in TABLE and key[0] != "all"]:
            value = lines[(group, check)]
            if value is None:
                print("  %s %-12s %-8s no timed path" % (corner, group, check))
            else:
                print("  %s %-12s %-8s %8.1f ps  %s -> %s" % ((corner, group, check) + value))


def negative_lines(groups, checks):
    status = 0
    for corner in CORNERS:
        for (group, check), value in groups[corner].items():
            if group != "all" and check in checks and value is not None and value[0] < 0:
                print("FAIL negative %s %s slack at %s" % (group, check, corner))
                status = 1
    return status


# STA LOG OF SYNTH_STA

def sta_slacks(path):
    slacks = {}
    groups = {}
    for line in open(need(path)):
        fields = line.split()
        if line.startswith("CORNER "):
            group_line(fields, path, line, groups)
        elif line.startswith("SLACK "):
            if len(fields) < 3 or fields[1] not in SLACK_KINDS:
                fail("unparsed line in %s: %s" % (path, line.strip()))
            slacks[fields[1]] = path_figure(fields[2:], path, line)
    for kind in SLACK_KINDS:
        if kind not in slacks:
            fail("no %s slack in %s" % (kind, path))
    check_groups(groups, path)
    return slacks, groups


def report_sta(report_dir, sta_log):
    cells, flops = cell_counts(report_dir)
    slacks, groups = sta_slacks(sta_log)
    print("after synthesis: %d cells, %d flops" % (cells, flops))
    print("setup slack at WC before placement, no wires:")
    for kind in SLACK_KINDS:
        if slacks[kind] is None:
            print("  %-8s no path" % kind)
        else:
            print("  %-8s %8.1f ps  %s -> %s" % ((kind,) + slacks[kind]))
    print("worst slack per corner and path group, ideal clock, no wires (hold before repair):")
    print_groups(groups)
    # Hold is repaired after placement, so only the maximum delay checks count here.
    status = negative_lines(groups, ("setup", "recovery"))
    print("PASS" if status == 0 else "FAIL")
    sys.exit(status)


# PLACED AND ROUTED RUNS

def route_drc(log_dir):
    path = need(os.path.join(log_dir, "5_2_route.json"))
    count = json.load(open(path)).get("detailedroute__route__drc_errors")
    if not isinstance(count, int):
        fail("no detailedroute__route__drc_errors in " + path)
    return count


def corner_log(log_dir):
    path = need(os.path.join(log_dir, "corners.log"))
    groups = {}
    unrouted = None
    for line in open(path):
        fields = line.split()
        if line.startswith("CORNER "):
            group_line(fields, path, line, groups)
        elif line.startswith("UNROUTED "):
            if len(fields) != 2 or not fields[1].isdigit():
                fail("unparsed line in %s: %s" % (path, line.strip()))
            unrouted = int(fields[1])
    check_groups(groups, path)
    if unrouted is None:
        fail("no unrouted net count in " + path)
    return groups, unrouted


PORT_DECL = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\w+)\s*;")
PORT_DELAY = re.compile(r"^set_(input|output)_delay \S+ -clock \[get_clocks \{clk\}\] -(min|max) "
                        r"-add_delay \[get_ports \{([^}]+)\}\]$")


def port_delays(results_dir):
    # Every port bit but the clock needs a minimum and a maximum delay, and
    # rst_n, where there is one, needs its false path.
    netlist = need(os.path.join(results_dir, "6_final.v"))
    sdc = need(os.path.join(results_dir, "6_final.sdc"))
    ports = {}
    for line in open(netlist):
        match = PORT_DECL.match(line)
        if not match:
            continue
        direction, msb, lsb, name = match.groups()
        if msb is None:
            ports[name] = direction
        else:
            for bit in range(min(int(msb), int(lsb)), max(int(msb), int(lsb)) + 1):
                ports["%s[%d]" % (name, bit)] = direction
    if "clk" not in ports:
        fail("no clk port in " + netlist)
    del ports["clk"]
    seen = set()
    text = open(sdc).read()
    for line in text.splitlines():
        match = PORT_DELAY.match(line)
        if match:
            seen.add(match.groups())
    missing = [(name, kind) for name, direction in sorted(ports.items()) for kind in ("min", "max")
               if (direction, kind, name) not in seen]
    if missing:
        fail("%d port delays missing in %s, first %s -%s" % ((len(missing), sdc) + missing[0]))
    if "rst_n" in ports and not re.search(r"set_false_path\\?\s+-from \[get_ports \{rst_n\}\]", text):
        fail("no false path from rst_n in " + sdc)
    return len(ports)


ELAPSED = re.compile(r"^Elapsed time: ([0-9:.]+)\[h:\]min:sec\.")


def flow_seconds(log_dir):
    # Every step of the flow logs its own wall time
    total = 0.0
    steps = 0
    for path in sorted(glob.glob(os.path.join(log_dir, "*.log"))):
        for line in open(path, errors="replace"):
            match = ELAPSED.match(line)
            if not match:
                continue
            seconds = 0.0
            try:
                for part in match.group(1).split(":"):
                    seconds = seconds * 60 + float(part)
            except ValueError:
                fail("unparsed line in %s: %s" % (path, line.strip()))
            total += seconds
            steps += 1
    if steps == 0:
        fail("no step time in " + log_dir)
    return total


def read_word(path):
    words = open(need(path)).read().split()
    if len(words) != 1:
        fail("unparsed " + path)
    return words[0]


def report_pnr(report_dir, log_dir, work_dir):
    cells, flops = cell_counts(report_dir)
    finish = metrics(os.path.join(log_dir, "6_report.json"), "finish",
                     ["design__instance__count", "design__instance__area"])
    drc = route_drc(log_dir)
    groups, unrouted = corner_log(log_dir)
    seconds = flow_seconds(log_dir)
    commit = read_word(os.path.join(work_dir, "commit"))
    ports = port_delays(report_dir.replace("/reports/", "/results/"))
    print("after synthesis: %d cells, %d flops" % (cells, flops))
    print("routed: %d instances, %.1f um2 of cells" % (
        finish["design__instance__count"], finish["design__instance__area"]))
    print_groups(groups)
    print("ports with minimum and maximum delays: %d, clock apart" % ports)
    print("router DRC violations: %d" % drc)
    print("unrouted nets: %d" % unrouted)
    print("flow time: %.0f min, RTL commit %s" % (seconds / 60, commit))
    row = [os.path.basename(os.path.normpath(work_dir)), str(cells), str(flops),
           "%.0f" % finish["design__instance__area"]]
    row += ["none" if groups[corner][key] is None else "%.1f" % groups[corner][key][0]
            for corner in CORNERS for key in TABLE]
    row += [str(drc), "%.0f" % (seconds / 60), commit]
    open(os.path.join(work_dir, "pnr.row"), "w").write(" ".join(row) + "\n")
    status = negative_lines(groups, CHECKS)
    if drc != 0:
        print("FAIL router DRC violations")
        status = 1
    if unrouted != 0:
        print("FAIL unrouted nets")
        status = 1
    print("PASS" if status == 0 else "FAIL")
    sys.exit(status)


def report_synth(report_dir, log_dir):
    cells, flops = cell_counts(report_dir)
    values = metrics(os.path.join(log_dir, "3_5_place_dp.json"), "detailedplace",
                     ["timing__setup__ws", "timing__setup__tns", "timing__hold__ws",
                      "timing__hold__tns", "design__instance__count"])
    print("after synthesis: %d cells, %d flops" % (cells, flops))
    print("detailedplace, worst of the WC and BC corners: setup slack %.1f ps (TNS %.1f), "
          "hold slack %.1f ps (TNS %.1f), %d instances" % (
              values["timing__setup__ws"], values["timing__setup__tns"],
              values["timing__hold__ws"], values["timing__hold__tns"],
              values["design__instance__count"]))
    if values["timing__setup__ws"] < 0 or values["timing__hold__ws"] < 0:
        print("FAIL negative slack")
        sys.exit(1)
    print("PASS")
    sys.exit(0)


def main():
    args = sys.argv[1:]
    if len(args) == 3 and args[0] == "sta":
        report_sta(args[1], args[2])
    elif len(args) == 3 and args[0] == "synth":
        report_synth(args[1], args[2])
    elif len(args) == 4 and args[0] == "pnr":
        report_pnr(args[1], args[2], args[3])
    fail("usage: report.py synth REPORT_DIR LOG_DIR, report.py pnr REPORT_DIR LOG_DIR WORK_DIR, "
         "or report.py sta REPORT_DIR STA_LOG")


if __name__ == "__main__":
    main()
