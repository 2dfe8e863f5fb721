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


# A rule names a file pattern, optionally with a line range, or with a net
# pattern that applies to toggle points alone. In a net pattern * and ? are
# wildcards, <a-b> stands for a number from a to b, and a closing [hi:lo]
# keeps the bits hi to lo of the last index. Brackets match literally, and a
# pattern without a bit index matches every bit of its net.
class NetPattern:
    def __init__(self, pattern):
        bits = re.fullmatch(r"(.*)\[(\d+):(\d+)\]", pattern)
        self.range = (int(bits.group(3)), int(bits.group(2))) if bits else None
        text = bits.group(1) if bits else pattern
        self.ranges = []
        regex = ""
        for part in re.split(r"(\*|\?|<\d+-\d+>)", text):
            if part == "*":
                regex += ".*"
            elif part == "?":
                regex += "."
            elif re.fullmatch(r"<\d+-\d+>", part):
                regex += r"(\d+)"
                self.ranges.append(tuple(int(value) for value in part[1:-1].split("-")))
            else:
                regex += re.escape(part)
        self.regex = re.compile(regex + (r"\[(\d+)\]" if self.range else "") + r"\Z")

    def match(self, net):
        found = self.regex.match(net)
        if not found and not self.range:
            found = self.regex.match(re.sub(r"(\[\d+\])+$", "", net))
        if not found:
            return False
        values = [int(value) for value in found.groups()]
        if self.range and not self.range[0] <= values.pop() <= self.range[1]:
            return False
        return all(low <= value <= high for value, (low, high) in zip(values, self.ranges))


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
            rule = {"text": fields[0], "reason": fields[1], "points": 0, "net": None, "first": None, "last": None}
            lines = re.fullmatch(r"([^:]+)(?::(\d+)(?:-(\d+))?)?", fields[0])
            net = re.fullmatch(r"([^:]+):([A-Za-z_]\S*)", fields[0])
            if lines:
                rule["pattern"] = lines.group(1)
                if lines.group(2):
                    rule["first"] = int(lines.group(2))
                    rule["last"] = int(lines.group(3)) if lines.group(3) else rule["first"]
            elif net:
                rule["pattern"] = net.group(1)
                rule["net"] = NetPattern(net.group(2))
            else:
                raise Failure("%s:%d unparsed exclusion %r" % (name, number, fields[0]))
            rules.append(rule)
    return rules


def exclude(rules, path, line, net=None):
    hit = False
    for rule in rules:
        if not fnmatch.fnmatch(path, rule["pattern"]):
            continue
        if rule["net"] is not None:
            found = net is not None and rule["net"].match(net)
        else:
            found = rule["first"] is None or rule["first"] <= line <= rule["last"]
        if found:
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


def read_dat(name):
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
            yield keys, int(match.group(2))


def read_points(name):
    points = {}
    for keys, count in read_dat(name):
        if keys.get("t") != "user" or not keys.get("o", "").startswith("c_"):
            continue
        key = (short(keys.get("f", "")), keys["o"])
        points[key] = points.get(key, 0) + count
    return points


# Toggle points are kept per net bit and direction, and expression points
# per term combination, each summed over every instance and run.
def read_toggles(name, rules):
    toggles, exprs, dropped = {}, {}, {}
    for keys, count in read_dat(name):
        kind, path = keys.get("t"), short(keys.get("f", ""))
        if kind not in ("toggle", "expr"):
            raise Failure("%s point in the toggle data %s" % (kind, name))
        if not design_file(path):
            raise Failure("toggle data %s holds points of %s" % (name, path))
        line = int(keys.get("l", "0"))
        if kind == "toggle":
            toggle = re.fullmatch(r"(.+):(0->1|1->0)", keys.get("o", ""))
            if not toggle:
                raise Failure("unparsed toggle point in %s: %r" % (name, keys.get("o")))
            if exclude(rules, path, line, toggle.group(1)):
                dropped[path] = dropped.get(path, 0) + 1
                continue
            bit = toggles.setdefault(path, {}).setdefault(toggle.group(1), [line, 0, 0])
            bit[1 if toggle.group(2) == "0->1" else 2] += count
        elif not exclude(rules, path, line):
            key = (line, keys.get("n", ""), keys.get("o", ""))
            exprs.setdefault(path, {})[key] = exprs.get(path, {}).get(key, 0) + count
    return toggles, exprs, dropped


def base_net(net):
    return re.sub(r"(\[\d+\])+$", "", net)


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
def unit_rows(lines, branches, toggles, exprs, dropped, report, verdicts):
    rtl = sorted(set(path for path in lines if design_file(path)) | set(toggles) | set(exprs) | set(dropped))
    owned = [path for _, files in UNITS for path in files]
    for path in rtl:
        if path not in owned and path not in WIRING:
            verdicts.append("FAIL %s_units %s belongs to no unit" % (NAME, path))
    report.append("%-14s %6s %6s %6s %8s %6s %6s %8s %6s %6s %7s %6s %6s %6s" %
                  ("Unit", "Lines", "Hit", "%", "Branches", "Hit", "%", "Toggles", "Hit", "%", "Excl", "Exprs", "Hit",
                   "%"))
    for unit, files in UNITS + [("kx_uc_top", WIRING), ("block", rtl)]:
        counts = [0] * 9
        for path in files:
            if path not in lines and path not in WIRING:
                verdicts.append("FAIL %s_%s no data for %s" % (NAME, unit, path))
                continue
            counts[0] += len(lines.get(path, {}))
            counts[1] += sum(1 for count in lines.get(path, {}).values() if count)
            counts[2] += len(branches.get(path, {}))
            counts[3] += sum(1 for count in branches.get(path, {}).values() if count)
            for _, up, down in toggles.get(path, {}).values():
                counts[4] += 2
                counts[5] += (up > 0) + (down > 0)
            counts[6] += len(exprs.get(path, {}))
            counts[7] += sum(1 for count in exprs.get(path, {}).values() if count)
            counts[8] += dropped.get(path, 0)
        if counts[4] == 0:
            verdicts.append("FAIL %s_toggle_%s no toggle points" % (NAME, unit))
            continue
        toggle_pct = 100.0 * counts[5] / counts[4]
        expr_pct = 100.0 * counts[7] / counts[6] if counts[6] else 100.0
        verdicts.append("%s %s_toggle_%s toggles %d of %d unexcluded points (%d excluded), expressions %d of %d" %
                        ("PASS" if counts[5] == counts[4] else "FAIL", NAME, unit, counts[5], counts[4], counts[8],
                         counts[7], counts[6]))
        if unit == "kx_uc_top":
            report.append("%-14s %6s %6s %6s %8s %6s %6s %8d %6d %5.1f%% %7d %6d %6d %5.1f%%" %
                          (unit, "-", "-", "-", "-", "-", "-", counts[4], counts[5], toggle_pct,
                           counts[8], counts[6], counts[7], expr_pct))
            continue
        if counts[0] == 0:
            verdicts.append("FAIL %s_%s no line points" % (NAME, unit))
            continue
        line_pct = 100.0 * counts[1] / counts[0]
        branch_pct = 100.0 * counts[3] / counts[2] if counts[2] else 100.0
        report.append("%-14s %6d %6d %5.1f%% %8d %6d %5.1f%% %8d %6d %5.1f%% %7d %6d %6d %5.1f%%" %
                      (unit, counts[0], counts[1], line_pct, counts[2], counts[3], branch_pct,
                       counts[4], counts[5], toggle_pct, counts[8], counts[6], counts[7], expr_pct))
        good = line_pct >= LINE_TARGET and branch_pct >= BRANCH_TARGET
        verdicts.append("%s %s_%s lines %.1f%% of %d, branches %.1f%% of %d" %
                        ("PASS" if good else "FAIL", NAME, unit, line_pct, counts[0], branch_pct, counts[2]))
    for path in WIRING:
        count = len(lines.get(path, {}))
        report.append("%-14s %6s  %s" % (path.split("/")[-1][:-2], count, "line points, wiring only"))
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
    report.append("Runs of the instrumented builds: %d passed, %d known, %d failed" %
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
    parser.add_argument("--toggle", required=True)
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
    toggles, exprs, dropped = read_toggles(args.toggle, rules)
    known = read_known(args.known)

    report.append("Coverage of rtl/uc: lines and branches at full size, toggles and expressions at 2 sets")
    rtl = unit_rows(lines, branches, toggles, exprs, dropped, report, verdicts)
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
        gone = sorted(number for number, count in lines.get(path, {}).items() if not count)
        gone_branch = sorted(set(key[0] for key, count in branches.get(path, {}).items() if not count))
        if gone:
            report.append("  %s lines %s" % (path, " ".join(map(str, gone))))
        if gone_branch:
            report.append("  %s branches %s" % (path, " ".join(map(str, gone_branch))))

    report.append("")
    report.append("Untoggled nets, by bit: never, no rise (0->1) or no fall (1->0)")
    for path in rtl:
        nets = {}
        for net, (_, up, down) in sorted(toggles.get(path, {}).items()):
            if up and down:
                continue
            state = "never" if not up and not down else "no rise" if not up else "no fall"
            nets.setdefault(base_net(net), []).append((net[len(base_net(net)):] + " " + state).strip())
        for net, bits in sorted(nets.items()):
            report.append("  %s %s: %s" % (path, net, ", ".join(bits)))

    report.append("")
    report.append("Expression points never hit")
    for path in rtl:
        for (line, _, term), count in sorted(exprs.get(path, {}).items()):
            if not count:
                report.append("  %s:%d %s" % (path, line, term))

    with open(args.out, "w") as handle:
        handle.write("\n".join(report + [""] + verdicts) + "\n")
    print("\n".join(report[:len(UNITS) + 5]))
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
