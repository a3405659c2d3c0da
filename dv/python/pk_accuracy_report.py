import argparse
import os
import re
import sys

TOLERANCE_DB = 0.5
REQUIRED_FRACTION = 0.9

RESULT = re.compile(r"^RESULT (accuracy|convergence) (ch\d\d) (.*)$")
FIRST = re.compile(r"first ADC sample (\d+)")
DROP = re.compile(r"\[acc\] lock dropped after symbol (\d+)")


def read_table(path):
    rows = []
    with open(path) as handle:
        for line in handle:
            if line.startswith("//") or not line.strip():
                continue
            words = line.split()
            rows.append({"name": words[0], "sigma": float(words[1]), "seed": int(words[2]),
                         "snr_db": float(words[7]), "first_lock": int(words[8]),
                         "first_sample": int(words[11]), "lock_drops": int(words[13]),
                         "window": (int(words[5]), int(words[6]))})
    return rows


def read_log(path, test):
    # Returns the RESULT fields and whether the testbench passed, or None if the run is missing
    if not os.path.exists(path):
        return None
    fields = None
    passed = False
    first_sample = None
    drops = []
    with open(path, errors="replace") as handle:
        for line in handle:
            match = FIRST.search(line)
            if match:
                first_sample = int(match.group(1))
            match = DROP.search(line)
            if match:
                drops.append(int(match.group(1)))
            match = RESULT.match(line.strip())
            if match and match.group(1) == test:
                words = match.group(3).split()
                fields = dict(zip(words[0::2], words[1::2]))
            if line.startswith("PASS %s" % test):
                passed = True
    return {"fields": fields, "passed": passed, "first_sample": first_sample, "drops": drops}


def sample_note(row, log):
    # The float run only sees the same noise and symbols when the grid starts on the same sample
    if log["first_sample"] == row["first_sample"]:
        return ""
    return " (grid starts on sample %s, float model on %d)" % (log["first_sample"],
                                                              row["first_sample"])


def accuracy(table, logs):
    rows = read_table(table)
    within = 0
    lines = ["%-6s %9s %9s %7s %-6s %s" % ("chan", "rtl_db", "float_db", "diff", "snr",
                                            "bit-exact run")]
    misses = []
    broken = []
    for row in rows:
        log = read_log(os.path.join(logs, row["name"] + ".log"), "accuracy")
        if log is None or log["fields"] is None or "snr_db" not in log["fields"]:
            lines.append("%-6s %9s %9.2f %7s %-6s %s" % (row["name"], "-", row["snr_db"], "-",
                                                        "miss", "no result"))
            misses.append(row["name"])
            broken.append(row["name"])
            continue
        rtl = float(log["fields"]["snr_db"])
        diff = rtl - row["snr_db"]
        ok = abs(diff) <= TOLERANCE_DB
        within += ok
        if not ok:
            misses.append(row["name"])
        if not log["passed"]:
            broken.append(row["name"])
        lines.append("%-6s %9.2f %9.2f %+7.2f %-6s %s%s" % (
            row["name"], rtl, row["snr_db"], diff, "pass" if ok else "miss",
            "pass" if log["passed"] else "FAIL", sample_note(row, log)))
    print("\n".join(lines))
    need = int(-(-REQUIRED_FRACTION * len(rows) // 1))
    for name in misses:
        print("miss %s" % name)
    for name in broken:
        print("testbench failure %s (see %s)" % (name, os.path.join(logs, name + ".log")))
    print("%d of %d channels within %.1f dB, %d required; %d testbench failures" % (
        within, len(rows), TOLERANCE_DB, need, len(broken)))
    ok = within >= need and not broken and len(rows) > 0
    print("accuracy: %s" % ("PASSED" if ok else "FAILED"))
    return 0 if ok else 1


def convergence(table, log_path):
    rows = read_table(table)
    if len(rows) != 1:
        print("convergence: table %s must hold one row" % table)
        return 1
    row = rows[0]
    log = read_log(log_path, "convergence")
    if log is None or log["fields"] is None:
        print("convergence: no result in %s" % log_path)
        print("convergence: FAILED")
        return 1
    fields = log["fields"]
    print("%s sigma %.6g: lock at symbol %s (%s after reset, limit %s), float model lock at "
          "symbol %d" % (row["name"], row["sigma"], fields.get("lock_symbol"),
                         fields.get("since_reset"), fields.get("limit"), row["first_lock"])
          + sample_note(row, log))
    for symbol in log["drops"]:
        print("lock dropped after symbol %d" % symbol)
    print("%d lock drops after the first lock (float model %d)" % (len(log["drops"]),
                                                                   row["lock_drops"]))
    if row["window"][1] > row["window"][0]:
        print("SNR over symbols %d to %d: %s dB (float model %.2f dB)" % (
            row["window"][0], row["window"][1], fields.get("snr_db"), row["snr_db"]))
    ok = log["passed"]
    print("convergence: %s" % ("PASSED" if ok else "FAILED (see %s)" % log_path))
    return 0 if ok else 1


def main(argv=None):
    parser = argparse.ArgumentParser(description="Compare top-level runs with the float64 "
                                     "model tables.")
    parser.add_argument("kind", choices=("accuracy", "convergence"))
    parser.add_argument("table")
    parser.add_argument("logs", help="log folder (accuracy) or log file (convergence)")
    args = parser.parse_args(argv)
    if args.kind == "accuracy":
        return accuracy(args.table, args.logs)
    return convergence(args.table, args.logs)


if __name__ == "__main__":
    sys.exit(main())
