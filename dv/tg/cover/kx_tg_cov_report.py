#!/usr/bin/env python3
# ============================================================================
# kx_tg_cov_report.py : Kalix-TG coverage figures per unit and cover points
# ============================================================================

import argparse
import fnmatch
import os
import re
import subprocess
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
# toggle:path:net[@bits]. The net is a glob over names with their generate
# scopes and without their bit index, in which only * and ? are wild
# (g_count[11].step_two or *ft_tree). bits is a comma-separated list of bit
# indices, and without it every bit of the net is excluded.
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
            toggle = re.fullmatch(r"toggle:([^:]+):([^@\s]+)(?:@([\d,]+))?", fields[0])
            match = re.fullmatch(r"([^:]+)(?::(\d+)(?:-(\d+))?)?", fields[0])
            if toggle:
                rules.append({"kind": "toggle", "pattern": toggle.group(1),
                              "net": toggle.group(2).replace("[", "[[]"),
                              "bits": set(toggle.group(3).split(",")) if toggle.group(3) else None,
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


def exclude_toggle(rules, path, net, bit):
    hit = False
    for rule in rules:
        if rule["kind"] == "toggle" and fnmatch.fnmatch(path, rule["pattern"]) and \
                fnmatch.fnmatchcase(net, rule["net"]) and \
                (rule["bits"] is None or bit in rule["bits"]):
            rule["points"] += 1
            hit = True
    return hit


# Lines and branches are counted as verilator_coverage counts them for lcov,
# the way of the other blocks' reports. --write-info would fold toggle and
# expression points into the lines, so the line and branch points alone are
# written to a data file of their own first and converted.
def write_info(points_file, work):
    kept = os.path.join(work, "line_branch.dat")
    info = os.path.join(work, "line_branch.info")
    with open(points_file, encoding="latin-1") as source, open(kept, "w", encoding="latin-1") as sink:
        for text in source:
            keys = point_keys(text, points_file)
            if keys is None or keys["t"] in ("line", "branch"):
                sink.write(text)
    result = subprocess.run(["verilator_coverage", "--write-info", info, kept],
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, universal_newlines=True)
    if result.returncode != 0 or not os.path.exists(info):
        raise Failure("verilator_coverage --write-info failed: %s" % result.stdout.strip()[:200])
    return info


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
                if not exclude_line(rules, path, int(number)):
                    key = int(number)
                    lines[path][key] = lines[path].get(key, 0) + int(count)
            elif text.startswith("BRDA:"):
                number, block, branch, count = text[5:].split(",")
                if not exclude_line(rules, path, int(number)):
                    key = (int(number), block, branch)
                    taken = 0 if count == "-" else int(count)
                    branches[path][key] = branches[path].get(key, 0) + taken
            elif text in ("end_of_record", "") or re.match(r"^(TN|FN|FNDA|FNF|FNH|LF|LH|BRF|BRH):", text):
                continue
            else:
                raise Failure("unparsed line in %s: %r" % (name, text))
    return lines, branches


POINT = re.compile(r"^C '(.*)' (\d+)$")


# The keys of one point line, or None for a header line
def point_keys(text, name):
    text = text.rstrip("\n")
    if text.startswith("# ") or not text:
        return None
    match = POINT.match(text)
    if not match:
        raise Failure("unparsed line in %s: %r" % (name, text[:80]))
    keys = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
    if "t" not in keys or "f" not in keys:
        raise Failure("point without type or file in %s: %r" % (name, text[:80]))
    keys["count"] = int(match.group(2))
    return keys


# Every point of the merged data file, summed over instances, by type
def read_points(name):
    points = {}
    with open(name, encoding="latin-1") as handle:
        for text in handle:
            keys = point_keys(text, name)
            if keys is None:
                continue
            # A covergroup bin is named by its hierarchy, the others by their comment
            comment = keys.get("h", "") if keys["t"] == "covergroup" else keys.get("o", "")
            key = (keys["t"], short(keys["f"]), keys.get("l", "0"), keys.get("n", "0"), comment)
            points[key] = points.get(key, 0) + keys["count"]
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
# is returned bare and with its scopes, with its bit index (empty for a
# one-bit net) and whether it is a vector.
def net_of(comment):
    scoped = comment.replace("__DOT__", ".").split(":")[0]
    bit = re.match(r"^(.*?)((?:\[\d+\])*)$", scoped)
    return bit.group(1).split(".")[-1], bit.group(1), bit.group(2)[1:-1], bit.group(2) != ""


def is_control(net, wide):
    name = re.sub(r"_(reg|next)$", "", net)
    return (not wide or name in CONTROL_NAMES or
            any(name == word or name.endswith("_" + word) for word in CONTROL_WORDS))


# Points and points hit per unit and for the block, a unit without points
# given as 100%
def unit_table(by_unit, report):
    rows = [(unit, by_unit.get(unit, [0, 0])) for unit in [name for name, _ in UNITS] + ["kx_tg_top"]]
    rows.append(("block", [sum(count[0] for _, count in rows), sum(count[1] for _, count in rows)]))
    for unit, (total, hit) in rows:
        report.append("%-14s %9d %7d %6.1f%%" % (unit, total, hit, 100.0 * hit / total if total else 100.0))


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
        net, scoped, index, wide = net_of(comment)
        entry = nets.setdefault((unit, path, net), {"bits": 0, "hit": 0, "wide": False, "open": set()})
        entry["bits"] += 1
        entry["hit"] += 1 if count else 0
        entry["wide"] |= wide
        if not count:
            entry["open"].add((scoped, index))
        totals = by_unit.setdefault(unit, [0, 0])
        totals[0] += 1
        totals[1] += 1 if count else 0
    if not by_unit:
        verdicts.append("FAIL %s_toggle no toggle points, build without --coverage-toggle" % NAME)
        return
    report.append("%-14s %9s %7s %7s" % ("Unit", "Toggles", "Hit", "%"))
    unit_table(by_unit, report)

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
        if all(exclude_toggle(rules, path, scoped, index) for scoped, index in sorted(entry["open"])):
            excused += control
            report.append("  excluded " + text)
        elif control:
            missing.append("%s:%s" % (path, net))
            report.append("  open     " + text)
            scopes = sorted("%s[%s]" % (name, index) if index else name for name, index in entry["open"])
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


# Expression terms carry no target of their own. The unit figures are given
# with every term never hit, by line.
def expr_rows(points, report, verdicts):
    by_unit = {}
    missed = {}
    for (kind, path, line, column, comment), count in points.items():
        if kind != "expr" or not design_file(path):
            continue
        unit = unit_of(path)
        if unit is None:
            verdicts.append("FAIL %s_expr %s belongs to no unit" % (NAME, path))
            continue
        totals = by_unit.setdefault(unit, [0, 0])
        totals[0] += 1
        totals[1] += 1 if count else 0
        if not count:
            missed.setdefault((path, int(line)), []).append(comment)
    if not by_unit:
        verdicts.append("FAIL %s_expr no expression points, build without --coverage-expr" % NAME)
        return
    report.append("%-14s %9s %7s %7s" % ("Unit", "Terms", "Hit", "%"))
    unit_table(by_unit, report)
    report.append("")
    report.append("Terms never hit")
    for (path, line), terms in sorted(missed.items()):
        report.append("  %s:%d, %d terms" % (path, line, len(terms)))
        for term in sorted(terms)[:4]:
            report.append("    " + term)
        if len(terms) > 4:
            report.append("    and %d more" % (len(terms) - 4))


# ----------------------------------------------------------------------------
# Cover points and runs
# ----------------------------------------------------------------------------
# The cover points of the verification plan are the cover properties of the
# cover module and of tb_top, and every bin of the bench's covergroups.
# Properties are named in their files, so one without a record is a
# failure. Covergroup bins are taken from the data, and a covergroup of the
# bench without any bin is a failure.
def plan_points(points, cover_files, plan_files, verdicts):
    expected = []
    for name in cover_files + plan_files:
        with open(name) as handle:
            text = handle.read()
        expected.extend((name, point) for point in re.findall(r"^\s*(c_\w+)\s*:", text, re.M))
        for group in re.findall(r"^\s*covergroup\s+(\w+)", text, re.M):
            expected.append((name, "covergroup " + group))
    counts, groups = {}, {}
    for (kind, path, line, column, comment), count in points.items():
        if kind == "user" and path in cover_files + plan_files:
            key = (path, comment)
            counts[key] = counts.get(key, 0) + count
        elif kind == "covergroup" and path in plan_files:
            group = comment.split(".")[0].replace("__vlAnonCG_", "")
            key = (path, "covergroup " + group)
            groups.setdefault(key, {})
            groups[key][comment.replace("__vlAnonCG_", "")] = \
                groups[key].get(comment.replace("__vlAnonCG_", ""), 0) + count
    rows = []
    for key in expected:
        if key[1].startswith("covergroup "):
            if key not in groups:
                rows.append((key[0], key[1], None))
            for name, count in sorted(groups.get(key, {}).items()):
                rows.append((key[0], name, count))
        else:
            rows.append((key[0], key[1], counts.get(key)))
    return rows


def cover_rows(points, cover_files, plan_files, report, verdicts):
    rows = plan_points(points, cover_files, plan_files, verdicts)
    if not rows:
        verdicts.append("FAIL %s_points no cover points found" % NAME)
        return
    report.append("Summed over instances, slots, threads and builds")
    missed, absent = [], []
    for path, name, count in rows:
        where = path.split("/")[-1]
        if count is None:
            absent.append(name)
            report.append("  %-18s %-44s %10s" % (where, name, "no record"))
            continue
        report.append("  %-18s %-44s %10d" % (where, name, count))
        if count == 0:
            missed.append(name)
    if absent:
        verdicts.append("FAIL %s_points %d cover points without a record: %s" %
                        (NAME, len(absent), " ".join(absent)))
    verdicts.append("%s %s_points %d of %d hit%s" %
                    ("FAIL" if missed or absent else "PASS", NAME, len(rows) - len(missed) - len(absent),
                     len(rows), (", missed " + " ".join(missed)) if missed else ""))

    # The cover properties of the checkers and proof properties are listed
    # for information only.
    report.append("")
    report.append("Cover properties of the checkers and proof properties (not part of the verdict)")
    other = {}
    for (kind, path, line, column, comment), count in points.items():
        if kind == "user" and path not in cover_files + plan_files and comment.startswith("c_"):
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
    parser.add_argument("--cover", action="append", required=True)
    parser.add_argument("--plan", action="append", default=[])
    parser.add_argument("--known", required=True)
    parser.add_argument("--results", action="append", default=[])
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    report, verdicts = [], []
    rules = read_exclusions(args.exclude)
    points = read_points(args.dat)
    lines, branches = read_info(write_info(args.dat, os.path.dirname(os.path.abspath(args.out))), rules)
    seen = set(key[1] for key in points)
    known = read_known(args.known)

    sections = [("Line and branch coverage of rtl/tg", lambda: unit_rows(lines, branches, seen, report, verdicts)),
                ("Toggle coverage of rtl/tg, small build", lambda: toggle_rows(points, rules, report, verdicts)),
                ("Expression coverage of rtl/tg, small build", lambda: expr_rows(points, report, verdicts)),
                ("Cover points", lambda: cover_rows(points, args.cover, args.plan, report, verdicts)),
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
