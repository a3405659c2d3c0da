import json
import os
import re
import sys

# Reads the stock flow's statistics and metrics and fails on a missing,
# unparsed or failing figure.
# Usage: report.py synth|pnr REPORT_DIR LOG_DIR, or report.py sta REPORT_DIR STA_LOG

STAGES = {
    "synth": ("3_5_place_dp.json", "detailedplace"),
    "pnr": ("6_report.json", "finish"),
}


def fail(message):
    print("FAIL " + message)
    sys.exit(1)


def cell_counts(report_dir):
    path = os.path.join(report_dir, "synth_stat.txt")
    if not os.path.exists(path):
        fail("missing " + path)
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


def metrics(log_dir, name, stage):
    path = os.path.join(log_dir, name)
    if not os.path.exists(path):
        fail("missing " + path)
    data = json.load(open(path))
    keys = ["timing__setup__ws", "timing__setup__tns", "timing__hold__ws", "timing__hold__tns",
            "design__instance__count"]
    values = {}
    for key in keys:
        full = stage + "__" + key
        if not isinstance(data.get(full), (int, float)):
            fail("no %s in %s" % (full, path))
        values[key] = data[full]
    return values


def route_drc(log_dir):
    path = os.path.join(log_dir, "5_2_route.json")
    if not os.path.exists(path):
        fail("missing " + path)
    data = json.load(open(path))
    count = data.get("detailedroute__route__drc_errors")
    if not isinstance(count, int):
        fail("no detailedroute__route__drc_errors in " + path)
    return count


SLACK_KINDS = ["all", "reg2reg", "in2reg", "reg2out", "in2out"]


def sta_slacks(path):
    if not os.path.exists(path):
        fail("missing " + path)
    slacks = {}
    for line in open(path):
        if not line.startswith("SLACK "):
            continue
        fields = line.split()
        if len(fields) == 3 and fields[2] == "none" and fields[1] in SLACK_KINDS:
            slacks[fields[1]] = None
            continue
        if len(fields) != 5 or fields[1] not in SLACK_KINDS:
            fail("unparsed line in %s: %s" % (path, line.strip()))
        try:
            slacks[fields[1]] = (float(fields[2]), fields[3], fields[4])
        except ValueError:
            fail("unparsed line in %s: %s" % (path, line.strip()))
    for kind in SLACK_KINDS:
        if kind not in slacks:
            fail("no %s slack in %s" % (kind, path))
    if slacks["all"] is None:
        fail("no timed path in " + path)
    return slacks


def report_sta(report_dir, sta_log):
    cells, flops = cell_counts(report_dir)
    slacks = sta_slacks(sta_log)
    print("after synthesis: %d cells, %d flops" % (cells, flops))
    print("setup slack at WC before placement, no wires:")
    for kind in SLACK_KINDS:
        if slacks[kind] is None:
            print("  %-8s no path" % kind)
        else:
            print("  %-8s %8.1f ps  %s -> %s" % ((kind,) + slacks[kind]))
    if slacks["all"][0] < 0:
        print("FAIL negative slack")
        sys.exit(1)
    print("PASS")
    sys.exit(0)


def main():
    if len(sys.argv) == 4 and sys.argv[1] == "sta":
        report_sta(sys.argv[2], sys.argv[3])
    if len(sys.argv) != 4 or sys.argv[1] not in STAGES:
        fail("usage: report.py synth|pnr REPORT_DIR LOG_DIR, or report.py sta REPORT_DIR STA_LOG")
    step, report_dir, log_dir = sys.argv[1:]
    cells, flops = cell_counts(report_dir)
    name, stage = STAGES[step]
    values = metrics(log_dir, name, stage)
    print("after synthesis: %d cells, %d flops" % (cells, flops))
    print("%s, worst of the WC and BC corners: setup slack %.1f ps (TNS %.1f), "
          "hold slack %.1f ps (TNS %.1f), %d instances" % (
              stage, values["timing__setup__ws"], values["timing__setup__tns"],
              values["timing__hold__ws"], values["timing__hold__tns"],
              values["design__instance__count"]))
    status = 0
    if values["timing__setup__ws"] < 0 or values["timing__hold__ws"] < 0:
        print("FAIL negative slack")
        status = 1
    if step == "pnr":
        drc = route_drc(log_dir)
        print("router DRC violations: %d" % drc)
        if drc != 0:
            print("FAIL router DRC violations")
            status = 1
    if status == 0:
        print("PASS")
    sys.exit(status)


if __name__ == "__main__":
    main()
