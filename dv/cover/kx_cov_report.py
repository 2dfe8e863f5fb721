#!/usr/bin/env python3
# ============================================================================
# kx_cov_report.py : Per-unit coverage figures and cover-point counts
# ============================================================================

import argparse
import fnmatch
import re
import sys

UNITS = [
    ("kx_table", ["rtl/kx_table.v"]),
    ("kx_spec", ["rtl/kx_spec.v", "rtl/kx_spec_log.v", "rtl/kx_spec_rewind.v"]),
    ("kx_pred", ["rtl/kx_pred.v"]),
    ("kx_train", ["rtl/kx_train.v", "rtl/kx_train_lane.v", "rtl/kx_train_lane1.v", "rtl/kx_train_select.v",
                  "rtl/kx_train_stage.v", "rtl/kx_train_sub.v", "rtl/kx_train_try.v", "rtl/kx_train_useful.v"]),
    ("kx_share", ["rtl/kx_share.v"]),
    ("kx_iso", ["rtl/kx_iso.v"]),
    ("kx_regs", ["rtl/kx_regs.v"]),
    ("kx_top", ["rtl/kx_top.v", "rtl/kx_func.vh"]),
]
LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
COVER_FILE = "dv/cover/kx_cover.sv"


def fail(message):
    print("FAIL coverage_report " + message)
    sys.exit(1)


def short(path):
    at = path.find("/rtl/")
    if at >= 0:
        return path[at + 1:]
    at = path.find("/dv/")
    return path[at + 1:] if at >= 0 else path


def read_exclusions(name):
    rules = []
    with open(name) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            fields = text.split(None, 1)
            if len(fields) < 2:
                fail("%s:%d exclusion without a reason" % (name, number))
            where = fields[0]
            match = re.fullmatch(r"([^:]+)(?::(\d+)(?:-(\d+))?)?", where)
            if not match:
                fail("%s:%d unparsed exclusion %r" % (name, number, where))
            first = int(match.group(2)) if match.group(2) else None
            last = int(match.group(3)) if match.group(3) else first
            rules.append((match.group(1), first, last))
    return rules


def excluded(rules, path, line):
    for pattern, first, last in rules:
        if fnmatch.fnmatch(path, pattern) and (first is None or first <= line <= last):
            return True
    return False


def read_info(name, rules):
    lines, branches = {}, {}
    path = None
    with open(name) as handle:
        for text in handle:
            text = text.strip()
            if text.startswith("SF:"):
                path = short(text[3:])
                lines.setdefault(path, {})
                branches.setdefault(path, {})
            elif text.startswith("DA:"):
                number, count = text[3:].split(",")[:2]
                if not excluded(rules, path, int(number)):
                    key = int(number)
                    lines[path][key] = lines[path].get(key, 0) + int(count)
            elif text.startswith("BRDA:"):
                number, block, branch, count = text[5:].split(",")
                if not excluded(rules, path, int(number)):
                    key = (int(number), block, branch)
                    taken = 0 if count == "-" else int(count)
                    branches[path][key] = branches[path].get(key, 0) + taken
            elif text in ("end_of_record", "") or re.match(r"^(TN|FN|FNDA|FNF|FNH|LF|LH|BRF|BRH):", text):
                continue
            else:
                fail("unparsed line in %s: %r" % (name, text))
    return lines, branches


def read_points(name):
    points = {}
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(name, encoding="latin-1") as handle:
        for text in handle:
            text = text.rstrip("\n")
            if text.startswith("# ") or not text:
                continue
            match = pattern.match(text)
            if not match:
                fail("unparsed line in %s: %r" % (name, text[:80]))
            keys = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
            if keys.get("t") == "user" and short(keys.get("f", "")) == COVER_FILE and keys.get("o", "").startswith("c_"):
                points[keys["o"]] = points.get(keys["o"], 0) + int(match.group(2))
    return points


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--info", required=True)
    parser.add_argument("--dat", required=True)
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--results", action="append", default=[])
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rules = read_exclusions(args.exclude)
    lines, branches = read_info(args.info, rules)
    points = read_points(args.dat)
    rtl = sorted(path for path in lines if path.startswith("rtl/") and not path.startswith("rtl/chk/"))
    known = [path for _, files in UNITS for path in files]
    for path in rtl:
        if path not in known:
            fail("file %s belongs to no unit" % path)

    report = []
    verdicts = []
    total = [0, 0, 0, 0]
    report.append("%-10s %8s %8s %7s %8s %8s %7s" % ("Unit", "Lines", "Hit", "%", "Branches", "Hit", "%"))
    for unit, files in UNITS + [("block", rtl)]:
        counts = [0, 0, 0, 0]
        for path in files:
            counts[0] += len(lines.get(path, {}))
            counts[1] += sum(1 for count in lines.get(path, {}).values() if count)
            counts[2] += len(branches.get(path, {}))
            counts[3] += sum(1 for count in branches.get(path, {}).values() if count)
        if unit == "kx_top" and counts[0] == 0:
            report.append("%-10s %8s" % (unit, "no coverage points"))
            continue
        if counts[0] == 0:
            fail("no line data for unit %s" % unit)
        line_pct = 100.0 * counts[1] / counts[0]
        branch_pct = 100.0 * counts[3] / counts[2] if counts[2] else 100.0
        report.append("%-10s %8d %8d %6.1f%% %8d %8d %6.1f%%" %
                      (unit, counts[0], counts[1], line_pct, counts[2], counts[3], branch_pct))
        ok = line_pct >= LINE_TARGET and branch_pct >= BRANCH_TARGET
        verdicts.append("%s coverage_%s lines %.1f%% branches %.1f%%" %
                        ("PASS" if ok else "FAIL", unit, line_pct, branch_pct))

    report.append("")
    report.append("Cover points")
    expected = []
    with open(COVER_FILE) as handle:
        for text in handle:
            match = re.match(r"\s*(c_\w+)\s*:", text)
            if match:
                expected.append(match.group(1))
    if not expected:
        fail("no cover points found in %s" % COVER_FILE)
    missed = []
    for name in expected:
        count = points.get(name)
        if count is None:
            fail("cover point %s has no record in %s" % (name, args.dat))
        report.append("  %-28s %10d" % (name, count))
        if count == 0:
            missed.append(name)
    verdicts.append("%s coverage_points %d of %d hit%s" %
                    ("FAIL" if missed else "PASS", len(expected) - len(missed), len(expected),
                     (", missed " + " ".join(missed)) if missed else ""))

    failed_runs = []
    for name in args.results:
        with open(name) as handle:
            for text in handle:
                if text.startswith("FAIL "):
                    failed_runs.append(text.strip()[5:])
                elif not text.startswith("PASS "):
                    fail("unparsed line in %s: %r" % (name, text.strip()))
    verdicts.append("%s coverage_runs %d failed in the instrumented build" %
                    ("FAIL" if failed_runs else "PASS", len(failed_runs)))

    report.append("")
    report.append("Unreached lines and branches")
    for path in rtl:
        gone = sorted(number for number, count in lines[path].items() if not count)
        gone_branch = sorted(set(key[0] for key, count in branches[path].items() if not count))
        if gone or gone_branch:
            report.append("  %s lines %s" % (path, " ".join(map(str, gone))))
            report.append("  %s branches %s" % (path, " ".join(map(str, gone_branch))))
    report.append("")
    report.append("Failed runs")
    report.extend("  " + text for text in failed_runs)

    with open(args.out, "w") as handle:
        handle.write("\n".join(report + [""] + verdicts) + "\n")
    print("\n".join(report[:len(UNITS) + 3]))
    print("\n".join(verdicts))
    sys.exit(1 if any(text.startswith("FAIL") for text in verdicts) else 0)


if __name__ == "__main__":
    main()
