#!/usr/bin/env python3
# ============================================================================
# kx_tg_cov_report.py : Kalix-TG coverage figures per unit and cover points
# ============================================================================

import argparse
import fnmatch
import re
import sys

UNITS = [
    ("kx_tg_hist", ["rtl/tg/kx_tg_hist.v", "rtl/tg/kx_tg_hist_fold.v"]),
    ("kx_tg_hash", ["rtl/tg/kx_tg_hash.v"]),
    ("kx_tg_pred", ["rtl/tg/kx_tg_pred.v", "rtl/tg/kx_tg_pred_slot.v"]),
    ("kx_tg_bank", ["rtl/tg/kx_tg_bank.v"]),
    ("kx_tg_ram", ["rtl/tg/kx_tg_ram.v"]),
    ("kx_tg_base", ["rtl/tg/kx_tg_base.v"]),
    ("kx_tg_meta", ["rtl/tg/kx_tg_meta.v"]),
    ("kx_tg_update", ["rtl/tg/kx_tg_update.v", "rtl/tg/kx_tg_update_slot.v"]),
    ("kx_tg_regs", ["rtl/tg/kx_tg_regs.v"]),
]

# kx_tg_top holds instances and continuous assignments only.
WIRING = ["rtl/tg/kx_tg_top.v"]
LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
NAME = "tg_coverage"

# A net is control when it is one bit wide, or when its name without a _reg
# or _next suffix is one of the names below or ends in one of the words, so
# vectors of flags count bit by bit.
CONTROL_NAMES = ("rotate", "tree", "repair", "seen_any", "seen_one", "cases", "take", "live",
                 "event_slot0", "event_slot1")
CONTROL_WORDS = ("valid", "ready", "en", "sel", "prev", "need", "train", "misp", "alloc", "fail",
                 "match", "hit", "free", "pick", "clear", "tag_en", "prov_table", "longer",
                 "alt_up", "alt_down", "on", "mine", "decided", "base_prov", "useful_write")


def short(path):
    for part in ("/rtl/", "/dv/"):
        at = path.find(part)
        if at >= 0:
            return path[at + 1:]
    return path


def design_file(path):
    return path.startswith("rtl/tg/") and not path.startswith("rtl/tg/chk/")


def unit_of(path):
    for unit, files in UNITS:
        if path in files:
            return unit
    return "kx_tg_top" if path in WIRING else None


# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------
class Failure(Exception):
    pass


# Line and branch exclusions are path[:line[-line]], and toggle exclusions
# toggle:path:net, the net a glob over names with their generate scopes and
# without their bit index (g_count?10?.step_two or *ft_tree).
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
            toggle = re.fullmatch(r"toggle:([^:]+):(\S+)", fields[0])
            match = re.fullmatch(r"([^:]+)(?::(\d+)(?:-(\d+))?)?", fields[0])
            if toggle:
                rules.append({"kind": "toggle", "pattern": toggle.group(1), "net": toggle.group(2),
                              "text": fields[0], "reason": fields[1], "points": 0})
            elif match:
                first = int(match.group(2)) if match.group(2) else None
                last = int(match.group(3)) if match.group(3) else first
                rules.append({"kind": "line", "pattern": match.group(1), "first": first,
                              "last": last, "text": fields[0], "reason": fields[1], "points": 0})
            else:
                raise Failure("%s:%d unparsed exclusion %r" % (name, number, fields[0]))
    return rules


def exclude_line(rules, path, line):
    hit = False
    for rule in rules:
        if rule["kind"] == "line" and fnmatch.fnmatch(path, rule["pattern"]) and \
                (rule["first"] is None or rule["first"] <= line <= rule["last"]):
            rule["points"] += 1
            hit = True
    return hit


def exclude_toggle(rules, path, net):
    hit = False
    for rule in rules:
        if rule["kind"] == "toggle" and fnmatch.fnmatch(path, rule["pattern"]) and \
                fnmatch.fnmatch(net, rule["net"]):
            rule["points"] += 1
            hit = True
    return hit


# Line points cover the lines of their block, given as ranges in S, and
# branch points are the arms of one if or case line. Both are summed over
# instances and builds. verilator_coverage --write-info would fold toggle
# and expression points into these, so the data file is read directly.
def line_figures(points, spans, rules):
    lines, branches = {}, {}
    for (kind, path, line, column, comment), count in points.items():
        if kind == "line":
            lines.setdefault(path, {})
            for number in spans[(path, line, column, comment)]:
                if not exclude_line(rules, path, number):
                    lines[path][number] = lines[path].get(number, 0) + count
        elif kind == "branch":
            branches.setdefault(path, {})
            lines.setdefault(path, {})
            if not exclude_line(rules, path, int(line)):
                key = (int(line), column, comment)
                branches[path][key] = branches[path].get(key, 0) + count
    for path in lines:
        branches.setdefault(path, {})
    return lines, branches


def span_lines(text, line):
    numbers = []
    for part in (text or line).split(","):
        if "-" in part:
            first, last = part.split("-")
            numbers.extend(range(int(first), int(last) + 1))
        elif part:
            numbers.append(int(part))
    return numbers


# Every point of the merged data file, summed over instances, by type
def read_points(name):
    points = {}
    spans = {}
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
            if "t" not in keys or "f" not in keys:
                raise Failure("point without type or file in %s: %r" % (name, text[:80]))
            key = (keys["t"], short(keys["f"]), keys.get("l", "0"), keys.get("n", "0"), keys.get("o", ""))
            points[key] = points.get(key, 0) + int(match.group(2))
            if keys["t"] == "line":
                spans[key[1:]] = span_lines(keys.get("S"), keys.get("l", "0"))
    return points, spans


def read_known(name):
    known = {}
    with open(name) as handle:
        for text in handle:
            fields = text.split(None, 1)
            if fields and not fields[0].startswith("#"):
                known[fields[0]] = text.strip()
    return known


# ----------------------------------------------------------------------------
# Line and branch
# ----------------------------------------------------------------------------
def unit_rows(lines, branches, seen, report, verdicts):
    rtl = sorted(path for path in seen if design_file(path))
    owned = [path for _, files in UNITS for path in files]
    for path in rtl:
        if path not in owned and path not in WIRING:
            verdicts.append("FAIL %s_units %s belongs to no unit" % (NAME, path))
    report.append("%-14s %7s %7s %7s %9s %7s %7s" % ("Unit", "Lines", "Hit", "%", "Branches", "Hit", "%"))
    for unit, files in UNITS + [("block", rtl)]:
        counts = [0, 0, 0, 0]
        for path in files:
            if path not in seen:
                verdicts.append("FAIL %s_%s no data for %s" % (NAME, unit, path))
                continue
            if path not in lines:
                continue
            counts[0] += len(lines[path])
            counts[1] += sum(1 for count in lines[path].values() if count)
            counts[2] += len(branches[path])
            counts[3] += sum(1 for count in branches[path].values() if count)
        if counts[0] == 0 and counts[2] == 0:
            if all(path in seen for path in files):
                report.append("%-14s %7s  %s" % (unit, 0, "line points, continuous assignments only"))
                verdicts.append("PASS %s_%s no line or branch points, continuous assignments only" %
                                (NAME, unit))
            continue
        line_pct = 100.0 * counts[1] / counts[0] if counts[0] else 100.0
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


# ----------------------------------------------------------------------------
# Toggle and expression
# ----------------------------------------------------------------------------
# A toggle point names one bit of a net, as net or net[bit] after the
# generate scopes of the net, with __DOT__ or a dot between them. The net
# is returned bare and with its scopes.
def net_of(comment):
    scoped = comment.replace("__DOT__", ".").split(":")[0]
    bit = re.match(r"^(.*?)((?:\[\d+\])*)$", scoped)
    return bit.group(1).split(".")[-1], bit.group(1), bit.group(2) != ""


def is_control(net, wide):
    name = re.sub(r"_(reg|next)$", "", net)
    return (not wide or name in CONTROL_NAMES or
            any(name == word or name.endswith("_" + word) for word in CONTROL_WORDS))


def toggle_rows(points, rules, report, verdicts):
    by_unit = {}
    nets = {}
    for (kind, path, line, column, comment), count in points.items():
        if kind != "toggle" or not design_file(path):
            continue
        unit = unit_of(path)
        if unit is None:
            verdicts.append("FAIL %s_toggle %s belongs to no unit" % (NAME, path))
            continue
        net, scoped, wide = net_of(comment)
        entry = nets.setdefault((unit, path, net), {"bits": 0, "hit": 0, "wide": False, "open": set()})
        entry["bits"] += 1
        entry["hit"] += 1 if count else 0
        entry["wide"] |= wide
        if not count:
            entry["open"].add(scoped)
        totals = by_unit.setdefault(unit, [0, 0])
        totals[0] += 1
        totals[1] += 1 if count else 0
    if not by_unit:
        verdicts.append("FAIL %s_toggle no toggle points, build without --coverage-toggle" % NAME)
        return
    report.append("%-14s %9s %7s %7s" % ("Unit", "Toggles", "Hit", "%"))
    for unit in [name for name, _ in UNITS] + ["kx_tg_top"]:
        total, hit = by_unit.get(unit, [0, 0])
        report.append("%-14s %9d %7d %6.1f%%" % (unit, total, hit, 100.0 * hit / total if total else 100.0))

    # Control nets with a bit that never toggles need a test or a reason.
    # Data nets are listed with the reason of their group, when there is one.
    report.append("")
    report.append("Nets with a bit that never toggles")
    missing, excused, data = [], 0, 0
    for (unit, path, net), entry in sorted(nets.items()):
        if entry["hit"] == entry["bits"]:
            continue
        control = is_control(net, entry["wide"])
        text = "%-7s %s %s, %d of %d toggle points hit" % (
            "control" if control else "data", path, net, entry["hit"], entry["bits"])
        if all(exclude_toggle(rules, path, scoped) for scoped in sorted(entry["open"])):
            excused += control
            report.append("  excluded " + text)
        elif control:
            missing.append("%s:%s" % (path, net))
            report.append("  open     " + text)
            scopes = sorted(name for name in entry["open"] if name != net)
            if scopes:
                report.append("           never toggled in %s%s" %
                              (" ".join(scopes[:6]), " and %d more" % (len(scopes) - 6) if len(scopes) > 6 else ""))
        else:
            data += 1
            report.append("  listed   " + text)
    report.append("  %d control nets excluded with a reason, %d open, %d data nets without a group" %
                  (excused, len(missing), data))
    verdicts.append("%s %s_toggle_control %d control nets never toggle without a reason%s" %
                    ("FAIL" if missing else "PASS", NAME, len(missing),
                     (": " + " ".join(missing[:12]) + (" ..." if len(missing) > 12 else "")) if missing else ""))


def expr_rows(points, report, verdicts):
    by_unit = {}
    for (kind, path, line, column, comment), count in points.items():
        if kind != "expr" or not design_file(path):
            continue
        unit = unit_of(path)
        totals = by_unit.setdefault(unit, [0, 0])
        totals[0] += 1
        totals[1] += 1 if count else 0
    if not by_unit:
        verdicts.append("FAIL %s_expr no expression points, build without --coverage-expr" % NAME)
        return
    report.append("%-14s %9s %7s %7s" % ("Unit", "Terms", "Hit", "%"))
    for unit in [name for name, _ in UNITS] + ["kx_tg_top"]:
        total, hit = by_unit.get(unit, [0, 0])
        report.append("%-14s %9d %7d %6.1f%%" % (unit, total, hit, 100.0 * hit / total if total else 100.0))


# ----------------------------------------------------------------------------
# Cover points and runs
# ----------------------------------------------------------------------------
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
    counts = {}
    for (kind, path, line, column, comment), count in points.items():
        if kind == "user" and path == cover_file:
            counts[comment] = counts.get(comment, 0) + count
    report.append("Of %s, each summed over its slots and threads" % cover_file)
    missed, absent = [], []
    for name in expected:
        count = counts.get(name)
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

    # The bench's own cover properties are listed for information only.
    report.append("")
    report.append("Cover properties of the testbench and the checkers (not part of the verdict)")
    other = {}
    for (kind, path, line, column, comment), count in points.items():
        if kind == "user" and path != cover_file and comment.startswith("c_"):
            key = (path.split("/")[-1], comment)
            other[key] = other.get(key, 0) + count
    for (path, name), count in sorted(other.items()):
        report.append("  %-24s %-28s %10d" % (path, name, count))
    report.append("  %d of %d hit" % (sum(1 for count in other.values() if count), len(other)))


def run_rows(names, known, report, verdicts):
    failed, listed, passed = [], [], 0
    for name in names:
        with open(name) as handle:
            for text in handle:
                text = text.strip()
                if text.startswith("PASS "):
                    passed += 1
                elif text.startswith("KNOWN "):
                    listed.append(text[6:])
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
        verdicts.append("%s %s_runs %d passed, %d known, %d failed in the instrumented builds" %
                        ("FAIL" if failed else "PASS", NAME, passed, len(listed), len(failed)))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dat", required=True)
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--cover", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--results", action="append", default=[])
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    report, verdicts = [], []
    rules = read_exclusions(args.exclude)
    points, spans = read_points(args.dat)
    lines, branches = line_figures(points, spans, rules)
    seen = set(key[1] for key in points)
    known = read_known(args.known)

    sections = [("Line and branch coverage of rtl/tg", lambda: unit_rows(lines, branches, seen, report, verdicts)),
                ("Toggle coverage of rtl/tg", lambda: toggle_rows(points, rules, report, verdicts)),
                ("Expression coverage of rtl/tg", lambda: expr_rows(points, report, verdicts)),
                ("Cover points", lambda: cover_rows(points, args.cover, report, verdicts)),
                ("Runs", lambda: run_rows(args.results, known, report, verdicts))]
    rtl = []
    for title, step in sections:
        report.append("")
        report.append(title)
        result = step()
        if title.startswith("Line"):
            rtl = result

    report.append("")
    report.append("Exclusions")
    for rule in rules:
        report.append("  %-44s %6d  %s" % (rule["text"], rule["points"], rule["reason"]))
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

    # A failing figure named in the known-failures list is reported as KNOWN.
    final = []
    for text in verdicts:
        words = text.split()
        if words[0] == "FAIL" and words[1] in known:
            final.append("KNOWN %s (%s)" % (known[words[1]], " ".join(words[2:])))
        else:
            final.append(text)

    with open(args.out, "w") as handle:
        handle.write("\n".join(report + [""] + final) + "\n")
    print("\n".join(report[:len(UNITS) + 5]))
    print("\n".join(final))
    sys.exit(1 if any(text.startswith("FAIL") for text in final) else 0)


if __name__ == "__main__":
    try:
        main()
    except Failure as error:
        print("FAIL %s_report %s" % (NAME, error))
        sys.exit(1)
    except (OSError, ValueError, KeyError) as error:
        print("FAIL %s_report %r" % (NAME, error))
        sys.exit(1)
