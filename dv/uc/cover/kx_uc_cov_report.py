#!/usr/bin/env python3
# ============================================================================
# kx_uc_cov_report.py : Kalix-UC coverage figures per unit and cover points
# ============================================================================

import argparse
import fnmatch
import re
import sys

UNITS = [
    ("kx_uc_tag", ["rtl/uc/kx_uc_tag.v"]),
    ("kx_uc_lookup", ["rtl/uc/kx_uc_lookup.v", "rtl/uc/kx_uc_lookup_trim.v"]),
    ("kx_uc_rsp", ["rtl/uc/kx_uc_rsp.v"]),
    ("kx_uc_fill", ["rtl/uc/kx_uc_fill.v"]),
    ("kx_uc_install", ["rtl/uc/kx_uc_install.v", "rtl/uc/kx_uc_install_victim.v"]),
    ("kx_uc_inval", ["rtl/uc/kx_uc_inval.v"]),
    ("kx_uc_ram", ["rtl/uc/kx_uc_ram.v"]),
    ("kx_uc_regs", ["rtl/uc/kx_uc_regs.v"]),
]

# kx_uc_top holds instances and continuous assignments only, which line
# coverage does not instrument.
WIRING = ["rtl/uc/kx_uc_top.v"]
LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
NAME = "uc_coverage"


def short(path):
    for part in ("/rtl/", "/dv/"):
        at = path.find(part)
        if at >= 0:
            return path[at + 1:]
    return path


def design_file(path):
    return path.startswith("rtl/uc/") and not path.startswith("rtl/uc/chk/")


# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------
class Failure(Exception):
    pass


def read_exclusions(name):
    rules = []
    with open(name) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            fields = text.split(None, 1)
            if len(fields) < 2:
                raise Failure("%s:%d exclusion without a reason" % (name, number))
            match = re.fullmatch(r"([^:]+)(?::(\d+)(?:-(\d+))?)?", fields[0])
            if not match:
                raise Failure("%s:%d unparsed exclusion %r" % (name, number, fields[0]))
            first = int(match.group(2)) if match.group(2) else None
            last = int(match.group(3)) if match.group(3) else first
            rules.append({"pattern": match.group(1), "first": first, "last": last,
                          "text": fields[0], "reason": fields[1], "points": 0})
    return rules


def exclude(rules, path, line):
    hit = False
    for rule in rules:
        if fnmatch.fnmatch(path, rule["pattern"]) and (rule["first"] is None or
                                                       rule["first"] <= line <= rule["last"]):
            rule["points"] += 1
            hit = True
    return hit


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
                if not exclude(rules, path, int(number)):
                    key = int(number)
                    lines[path][key] = lines[path].get(key, 0) + int(count)
            elif text.startswith("BRDA:"):
                number, block, branch, count = text[5:].split(",")
                if not exclude(rules, path, int(number)):
                    key = (int(number), block, branch)
                    taken = 0 if count == "-" else int(count)
                    branches[path][key] = branches[path].get(key, 0) + taken
            elif text in ("end_of_record", "") or re.match(r"^(TN|FN|FNDA|FNF|FNH|LF|LH|BRF|BRH):", text):
                continue
            else:
                raise Failure("unparsed line in %s: %r" % (name, text))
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
                raise Failure("unparsed line in %s: %r" % (name, text[:80]))
            keys = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
            if keys.get("t") != "user" or not keys.get("o", "").startswith("c_"):
                continue
            key = (short(keys.get("f", "")), keys["o"])
            points[key] = points.get(key, 0) + int(match.group(2))
    return points


def read_known(name):
    known = {}
    with open(name) as handle:
        for text in handle:
            fields = text.split(None, 1)
            if fields and not fields[0].startswith("#"):
                known[fields[0]] = text.strip()
    return known


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------
def unit_rows(lines, branches, report, verdicts):
    rtl = sorted(path for path in lines if design_file(path))
    owned = [path for _, files in UNITS for path in files]
    for path in rtl:
        if path not in owned and path not in WIRING:
            verdicts.append("FAIL %s_units %s belongs to no unit" % (NAME, path))
    report.append("%-14s %7s %7s %7s %9s %7s %7s" % ("Unit", "Lines", "Hit", "%", "Branches", "Hit", "%"))
    for unit, files in UNITS + [("block", rtl)]:
        counts = [0, 0, 0, 0]
        for path in files:
            if path not in lines:
                verdicts.append("FAIL %s_%s no data for %s" % (NAME, unit, path))
                continue
            counts[0] += len(lines[path])
            counts[1] += sum(1 for count in lines[path].values() if count)
            counts[2] += len(branches[path])
            counts[3] += sum(1 for count in branches[path].values() if count)
        if counts[0] == 0:
            verdicts.append("FAIL %s_%s no line points" % (NAME, unit))
            continue
        line_pct = 100.0 * counts[1] / counts[0]
        branch_pct = 100.0 * counts[3] / counts[2] if counts[2] else 100.0
        report.append("%-14s %7d %7d %6.1f%% %9d %7d %6.1f%%" %
                      (unit, counts[0], counts[1], line_pct, counts[2], counts[3], branch_pct))
        good = line_pct >= LINE_TARGET and branch_pct >= BRANCH_TARGET
        verdicts.append("%s %s_%s lines %.1f%% of %d, branches %.1f%% of %d" %
                        ("PASS" if good else "FAIL", NAME, unit, line_pct, counts[0], branch_pct, counts[2]))
    for path in WIRING:
        count = len(lines.get(path, {}))
        report.append("%-14s %7s  %s" % (path.split("/")[-1][:-2], count, "line points, wiring only"))
    return rtl


def cover_rows(points, cover_file, report, verdicts):
    expected = []
    with open(cover_file) as handle:
        for text in handle:
            match = re.match(r"\s*(c_\w+)\s*:", text)
            if match:
                expected.append(match.group(1))
    if not expected:
        verdicts.append("FAIL %s_points no cover points found in %s" % (NAME, cover_file))
        return
    report.append("Cover points of %s" % cover_file)
    missed, absent = [], []
    for name in expected:
        count = points.get((cover_file, name))
        if count is None:
            absent.append(name)
            report.append("  %-28s %10s" % (name, "no record"))
            continue
        report.append("  %-28s %10d" % (name, count))
        if count == 0:
            missed.append(name)
    if absent:
        verdicts.append("FAIL %s_points %d cover points without a record: %s" %
                        (NAME, len(absent), " ".join(absent)))
    verdicts.append("%s %s_points %d of %d hit%s" %
                    ("FAIL" if missed or absent else "PASS", NAME, len(expected) - len(missed) - len(absent),
                     len(expected), (", missed " + " ".join(missed)) if missed else ""))

    # Cover points of the bound checkers are listed for information only.
    report.append("")
    report.append("Cover points of the bound checkers (not part of the verdict)")
    checker = sorted((key, count) for key, count in points.items() if key[0].startswith("rtl/uc/chk/"))
    for (path, name), count in checker:
        report.append("  %-36s %-28s %10d" % (path.split("/")[-1], name, count))
    report.append("  %d of %d hit" % (sum(1 for _, count in checker if count), len(checker)))


def run_rows(names, known, report, verdicts):
    failed, listed, passed = [], [], 0
    for name in names:
        with open(name) as handle:
            for text in handle:
                text = text.strip()
                if text.startswith("PASS "):
                    passed += 1
                elif text.startswith("FAIL "):
                    run = text.split()[1]
                    (listed if run in known else failed).append(text[5:])
                elif text:
                    verdicts.append("FAIL %s_runs unparsed line in %s: %r" % (NAME, name, text))
    report.append("Runs of the instrumented build: %d passed, %d known, %d failed" %
                  (passed, len(listed), len(failed)))
    report.extend("  KNOWN " + text for text in listed)
    report.extend("  FAIL " + text for text in failed)
    if passed + len(listed) + len(failed) == 0:
        verdicts.append("FAIL %s_runs no runs" % NAME)
    else:
        verdicts.append("%s %s_runs %d passed, %d known, %d failed in the instrumented build" %
                        ("FAIL" if failed else "PASS", NAME, passed, len(listed), len(failed)))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--info", required=True)
    parser.add_argument("--dat", required=True)
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--cover", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--results", action="append", default=[])
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    report, verdicts = [], []
    rules = read_exclusions(args.exclude)
    lines, branches = read_info(args.info, rules)
    points = read_points(args.dat)
    known = read_known(args.known)

    report.append("Line and branch coverage of rtl/uc")
    rtl = unit_rows(lines, branches, report, verdicts)
    report.append("")
    cover_rows(points, args.cover, report, verdicts)
    report.append("")
    run_rows(args.results, known, report, verdicts)

    report.append("")
    report.append("Exclusions")
    for rule in rules:
        report.append("  %-24s %6d points  %s" % (rule["text"], rule["points"], rule["reason"]))
        if rule["points"] == 0:
            verdicts.append("FAIL %s_exclusions %s matches no coverage point" % (NAME, rule["text"]))

    report.append("")
    report.append("Unreached lines and branches")
    for path in rtl:
        gone = sorted(number for number, count in lines[path].items() if not count)
        gone_branch = sorted(set(key[0] for key, count in branches[path].items() if not count))
        if gone:
            report.append("  %s lines %s" % (path, " ".join(map(str, gone))))
        if gone_branch:
            report.append("  %s branches %s" % (path, " ".join(map(str, gone_branch))))

    with open(args.out, "w") as handle:
        handle.write("\n".join(report + [""] + verdicts) + "\n")
    print("\n".join(report[:len(UNITS) + 4]))
    print("\n".join(verdicts))
    sys.exit(1 if any(text.startswith("FAIL") for text in verdicts) else 0)


if __name__ == "__main__":
    try:
        main()
    except Failure as error:
        print("FAIL %s_report %s" % (NAME, error))
        sys.exit(1)
    except (OSError, ValueError) as error:
        print("FAIL %s_report %r" % (NAME, error))
        sys.exit(1)
