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


def design_file(path):
    return path.startswith("rtl/") and not path.startswith("rtl/chk/")


# ----------------------------------------------------------------------------
# Exclusions
# ----------------------------------------------------------------------------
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
        parts = re.split(r"(\*|\?|<\d+-\d+>)", text)
        self.ranges = []
        regex = ""
        for part in parts:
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
        if self.range:
            if not self.range[0] <= values.pop() <= self.range[1]:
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
                fail("%s:%d exclusion without a reason" % (name, number))
            where = fields[0]
            lines = re.fullmatch(r"([^:]+)(?::(\d+)(?:-(\d+))?)?", where)
            net = re.fullmatch(r"([^:]+):([A-Za-z_][^\s]*)", where)
            rule = {"text": where, "net": None, "first": None, "last": None, "points": 0}
            if lines:
                rule["path"] = lines.group(1)
                if lines.group(2):
                    rule["first"] = int(lines.group(2))
                    rule["last"] = int(lines.group(3)) if lines.group(3) else rule["first"]
            elif net:
                rule["path"] = net.group(1)
                rule["net"] = NetPattern(net.group(2))
            else:
                fail("%s:%d unparsed exclusion %r" % (name, number, where))
            rules.append(rule)
    return rules


def excluded(rules, path, line):
    for rule in rules:
        if rule["net"] is None and fnmatch.fnmatch(path, rule["path"]) and (
                rule["first"] is None or rule["first"] <= line <= rule["last"]):
            return True
    return False


def toggle_excluded(rules, path, line, net):
    hit = False
    for rule in rules:
        if not fnmatch.fnmatch(path, rule["path"]):
            continue
        if rule["net"] is not None:
            if rule["net"].match(net):
                rule["points"] += 1
                hit = True
        elif rule["first"] is None or rule["first"] <= line <= rule["last"]:
            hit = True
    return hit


# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------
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
    for keys, count in read_dat(name):
        if keys.get("t") == "user" and short(keys.get("f", "")) == COVER_FILE and keys.get("o", "").startswith("c_"):
            points[keys["o"]] = points.get(keys["o"], 0) + count
    return points


def read_dat(name):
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
            yield keys, int(match.group(2))


# Toggle points are kept per net bit and direction, and expression points
# per term combination, each summed over every instance and run.
def read_toggles(name, rules):
    toggles, exprs, dropped = {}, {}, {}
    for keys, count in read_dat(name):
        kind, path = keys.get("t"), short(keys.get("f", ""))
        if kind not in ("toggle", "expr"):
            fail("%s point in the toggle data %s" % (kind, name))
        if not design_file(path):
            fail("toggle data %s holds points of %s" % (name, path))
        line = int(keys.get("l", "0"))
        if kind == "toggle":
            toggle = re.fullmatch(r"(.+):(0->1|1->0)", keys.get("o", ""))
            if not toggle:
                fail("unparsed toggle point in %s: %r" % (name, keys.get("o")))
            if toggle_excluded(rules, path, line, toggle.group(1)):
                dropped[path] = dropped.get(path, 0) + 1
                continue
            bit = toggles.setdefault(path, {}).setdefault(toggle.group(1), [line, 0, 0])
            bit[1 if toggle.group(2) == "0->1" else 2] += count
        elif not excluded(rules, path, line):
            key = (line, keys.get("n", ""), keys.get("o", ""))
            exprs.setdefault(path, {})[key] = exprs.get(path, {}).get(key, 0) + count
    return toggles, exprs, dropped


def base_net(net):
    return re.sub(r"(\[\d+\])+$", "", net)


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--info", required=True)
    parser.add_argument("--dat", required=True)
    parser.add_argument("--toggle", required=True)
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--results", action="append", default=[])
    parser.add_argument("--known", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rules = read_exclusions(args.exclude)
    lines, branches = read_info(args.info, rules)
    points = read_points(args.dat)
    toggles, exprs, dropped = read_toggles(args.toggle, rules)
    rtl = sorted(set(path for path in lines if design_file(path)) | set(toggles) | set(exprs) | set(dropped))
    known = [path for _, files in UNITS for path in files]
    for path in rtl:
        if path not in known:
            fail("file %s belongs to no unit" % path)

    report = []
    verdicts = []
    report.append("%-10s %6s %6s %6s %8s %6s %6s %8s %6s %6s %7s %6s %6s %6s" %
                  ("Unit", "Lines", "Hit", "%", "Branches", "Hit", "%",
                   "Toggles", "Hit", "%", "Excl", "Exprs", "Hit", "%"))
    for unit, files in UNITS + [("block", rtl)]:
        counts = [0] * 9
        for path in files:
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
            fail("no toggle data for unit %s" % unit)
        toggle_pct = 100.0 * counts[5] / counts[4]
        expr_pct = 100.0 * counts[7] / counts[6] if counts[6] else 100.0
        toggle_text = "toggles %d of %d" % (counts[5], counts[4])
        verdicts.append("%s coverage_toggle_%s %s unexcluded points (%d excluded), expressions %d of %d" %
                        ("PASS" if counts[5] == counts[4] else "FAIL", unit, toggle_text, counts[8],
                         counts[7], counts[6]))
        if unit == "kx_top" and counts[0] == 0:
            report.append("%-10s %6s %6s %6s %8s %6s %6s %8d %6d %5.1f%% %7d %6d %6d %5.1f%%" %
                          (unit, "-", "-", "-", "-", "-", "-", counts[4], counts[5], toggle_pct,
                           counts[8], counts[6], counts[7], expr_pct))
            continue
        if counts[0] == 0:
            fail("no line data for unit %s" % unit)
        line_pct = 100.0 * counts[1] / counts[0]
        branch_pct = 100.0 * counts[3] / counts[2] if counts[2] else 100.0
        report.append("%-10s %6d %6d %5.1f%% %8d %6d %5.1f%% %8d %6d %5.1f%% %7d %6d %6d %5.1f%%" %
                      (unit, counts[0], counts[1], line_pct, counts[2], counts[3], branch_pct,
                       counts[4], counts[5], toggle_pct, counts[8], counts[6], counts[7], expr_pct))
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

    # A run listed as a known failure fails here as in make test, and its
    # coverage data still counts.
    known = set()
    with open(args.known) as handle:
        for text in handle:
            fields = text.split()
            if fields and not fields[0].startswith("#"):
                known.add(fields[0])
    failed_runs = []
    known_runs = []
    for name in args.results:
        with open(name) as handle:
            for text in handle:
                if text.startswith("FAIL "):
                    fields = text.split()
                    if len(fields) < 2:
                        fail("unparsed line in %s: %r" % (name, text.strip()))
                    (known_runs if fields[1] in known else failed_runs).append(fields[1])
                elif not text.startswith("PASS "):
                    fail("unparsed line in %s: %r" % (name, text.strip()))
    verdicts.append("%s coverage_runs %d failed in the instrumented builds, %d known failures" %
                    ("FAIL" if failed_runs else "PASS", len(failed_runs), len(known_runs)))

    # A net rule that matches no toggle point names a net that is gone.
    report.append("")
    report.append("Toggle exclusions by net")
    stale = []
    for rule in rules:
        if rule["net"] is not None:
            report.append("  %-44s %6d points" % (rule["text"], rule["points"]))
            if rule["points"] == 0:
                stale.append(rule["text"])
    verdicts.append("%s coverage_toggle_exclusions %d net rules%s" %
                    ("FAIL" if stale else "PASS", sum(1 for rule in rules if rule["net"] is not None),
                     (", matching no point: " + " ".join(stale)) if stale else ""))

    report.append("")
    report.append("Unreached lines and branches")
    for path in rtl:
        gone = sorted(number for number, count in lines.get(path, {}).items() if not count)
        gone_branch = sorted(set(key[0] for key, count in branches.get(path, {}).items() if not count))
        if gone or gone_branch:
            report.append("  %s lines %s" % (path, " ".join(map(str, gone))))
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
