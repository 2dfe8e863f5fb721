#!/usr/bin/env python3
# ============================================================================
# kx_tg_mutants.py : Apply each Kalix-TG table fault to a copy and run it
# ============================================================================

import argparse
import concurrent.futures
import csv
import os
import re
import select
import shutil
import signal
import subprocess
import sys
import threading
import time

REQUIRED_ROWS = 30
MAX_WAIVED = 2
NAME = "tg_mutants"
COLUMNS = ["id", "file", "line", "current", "control", "test", "old", "new", "notes"]
UNITS = {
    "kx_tg_hash": ["rtl/tg/kx_tg_hash.v"],
    "kx_tg_hist": ["rtl/tg/kx_tg_hist.v", "rtl/tg/kx_tg_hist_fold.v"],
    "kx_tg_pred": ["rtl/tg/kx_tg_pred.v", "rtl/tg/kx_tg_pred_slot.v"],
    "kx_tg_bank": ["rtl/tg/kx_tg_bank.v"],
    "kx_tg_ram": ["rtl/tg/kx_tg_ram.v"],
    "kx_tg_base": ["rtl/tg/kx_tg_base.v"],
    "kx_tg_meta": ["rtl/tg/kx_tg_meta.v"],
    "kx_tg_update": ["rtl/tg/kx_tg_update.v", "rtl/tg/kx_tg_update_slot.v"],
    "kx_tg_regs": ["rtl/tg/kx_tg_regs.v"],
    "kx_tg_top": ["rtl/tg/kx_tg_top.v"],
}
CONFIGS = ("default", "macro", "small")
TEST_FORMAT = r"(%s) [a-z0-9_]+( \d+)?" % "|".join(CONFIGS)
TB_MK = "dv/tg/tb/tb.mk"
COPIED = ("rtl/tg", "dv/tg", "dv/model")

# ----------------------------------------------------------------------------
# Build flags
# ----------------------------------------------------------------------------
# A schema or a copy is built once and runs only short tests, so its C++ is
# compiled at -O0 with one job, and the compile dominates. The other flags are
# those of the plain test build of tb.mk.
BUILD_OPT = "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"


def fail(message):
    raise SystemExit("FAIL %s %s" % (NAME, message))


def test_words(test):
    words = test.split()
    return words[0], words[1], (words[2] if len(words) > 2 else "")


# ----------------------------------------------------------------------------
# Table
# ----------------------------------------------------------------------------
def read_table(name, root):
    with open(name, newline="") as handle:
        lines = [text for text in handle if text.strip() and not text.lstrip().startswith("#")]
    reader = csv.DictReader(lines, skipinitialspace=True)
    if reader.fieldnames != COLUMNS:
        fail("table header is %s, expected %s" % (reader.fieldnames, COLUMNS))
    owner = {path: unit for unit, paths in UNITS.items() for path in paths}
    rows = []
    for row in reader:
        if None in row or any(row[key] is None for key in COLUMNS):
            fail("unparsed row %s" % row)
        if row["control"] not in ("yes", "no") or not (row["line"].isdigit() and row["current"].isdigit()):
            fail("row %s: control must be yes or no, line and current numbers" % row["id"])
        if not re.fullmatch(TEST_FORMAT, row["test"]):
            fail("row %s: unparsed test %r" % (row["id"], row["test"]))
        if row["file"] not in owner:
            fail("row %s: %s belongs to no unit" % (row["id"], row["file"]))
        if row["old"] == row["new"]:
            fail("row %s: old and new text are the same" % row["id"])
        row["unit"] = owner[row["file"]]
        row["at"] = locate(root, row)
        row["waiver"] = row["notes"][len("waived:"):].strip() if row["notes"].startswith("waived:") else ""
        rows.append(row)
    if len(set(row["id"] for row in rows)) != len(rows):
        fail("table ids are not unique")
    return rows


def locate(root, row):
    with open(os.path.join(root, row["file"])) as handle:
        text = handle.read().split("\n")
    number = int(row["current"])
    if number < 1 or number > len(text) or text[number - 1].count(row["old"]) != 1:
        fail("row %s: old text not found exactly once on %s:%d" % (row["id"], row["file"], number))
    return number


# ----------------------------------------------------------------------------
# Copies and faults
# ----------------------------------------------------------------------------
def copy_tree(root, dest):
    if os.path.exists(dest):
        shutil.rmtree(dest)
    for part in COPIED:
        shutil.copytree(os.path.join(root, part), os.path.join(dest, part),
                        ignore=shutil.ignore_patterns("build", "__pycache__"))


def apply_fault(dest, row):
    path = os.path.join(dest, row["file"])
    with open(path) as handle:
        text = handle.read().split("\n")
    text[row["at"] - 1] = text[row["at"] - 1].replace(row["old"], row["new"])
    with open(path, "w") as handle:
        handle.write("\n".join(text))


# ----------------------------------------------------------------------------
# Mutant schema
# ----------------------------------------------------------------------------
# A schema copy holds every row of one build at once. Each row's right-hand
# side, or the condition of its if, is replaced by a choice between the new
# and the old text on kx_mut_sel, which each module that holds a row reads
# from the plusarg kx_mut (0 runs the unchanged design). A row whose line has
# neither form, or sits in a function that a parameter calls, stays out and
# runs on a copy of its own.
SELECT = "kx_mut_sel"
SELECT_LINES = ("  integer %s;" % SELECT,
                "  initial if (!$value$plusargs(\"kx_mut=%%d\", %s)) %s = 0;" % (SELECT, SELECT))


class SchemaError(Exception):
    pass


def depth_scan(text, start):
    # Yields index and bracket depth of every character from start
    depth = 0
    for index in range(start, len(text)):
        char = text[index]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        yield index, depth, char


def assign_span(text):
    # Right-hand side of the one assignment of a line, as start and end
    start = None
    for index, depth, char in depth_scan(text, 0):
        if depth != 0 or char != "=":
            continue
        before = text[index - 1] if index else ""
        after = text[index + 1] if index + 1 < len(text) else ""
        if after == "=" or before in "=!>":
            continue
        start = index + 1
        break
    if start is None:
        return None
    ends = [index for index, depth, char in depth_scan(text, start) if depth == 0 and char == ";"]
    if len(ends) != 1 or text[ends[0] + 1:].strip() not in ("", "end"):
        return None
    return start, ends[0]


def condition_span(text):
    match = re.match(r"\s*(end\s+else\s+|else\s+)?if\s*\(", text)
    if not match:
        return None
    start = match.end()
    for index, depth, char in depth_scan(text, start - 1):
        if depth == 0:
            return start, index
    return None


def guard_line(line, row, number):
    changed = line.replace(row["old"], row["new"], 1)
    for span in (condition_span, assign_span):
        old_span, new_span = span(line), span(changed)
        if not old_span or not new_span:
            continue
        if line[:old_span[0]] != changed[:new_span[0]] or line[old_span[1]:] != changed[new_span[1]:]:
            continue
        old_text = line[old_span[0]:old_span[1]].strip()
        new_text = changed[new_span[0]:new_span[1]].strip()
        pad = " " if span is assign_span else ""
        return "%s%s((%s == %d) ? (%s) : (%s))%s" % (line[:old_span[0]], pad, SELECT, number, new_text,
                                                   old_text, line[old_span[1]:])
    raise SchemaError("line is neither an assignment nor an if")


def module_of(text, index):
    # Line after the header of the module that holds line index
    starts = [at for at in range(index + 1) if re.match(r"\s*module\s+\w+", text[at])]
    if not starts:
        raise SchemaError("no module header above the line")
    joined = "\n".join(text[starts[-1]:])
    for offset, depth, char in depth_scan(joined, 0):
        if depth == 0 and char == ";":
            return starts[-1] + joined[:offset].count("\n") + 1
    raise SchemaError("module header not closed")


def function_of(text, index):
    for at in range(index, -1, -1):
        if re.match(r"\s*endfunction\b", text[at]):
            return None
        match = re.match(r"\s*function\b.*?(\w+)\s*;", text[at])
        if match:
            return match.group(1)
    return None


# A function that a parameter calls cannot read the select. Each parameter
# that calls it becomes a wire of the same range, which is allowed only where
# the parameter is used in no constant expression.
def unfix_calls(text, name):
    call = re.compile(r"\b(localparam|parameter)\b[^;]*\b%s\s*\(" % name)
    form = re.compile(r"(\s*)localparam\s+(\[[^\]]+\])\s+(\w+)\s*(=\s*%s\s*\(.*\);\s*)$" % name)
    changes = {}
    for at, line in enumerate(text):
        if not call.search(line):
            continue
        match = form.match(line)
        if not match:
            raise SchemaError("parameter %s call is not a ranged localparam" % name)
        used = re.compile(r"\b%s\b" % match.group(3))
        for other, line_other in enumerate(text):
            if other != at and used.search(line_other) and (
                    re.search(r"\b(localparam|parameter|genvar|for|if|case)\b", line_other) or
                    re.search(r"\[[^\]]*\b%s\b" % match.group(3), line_other)):
                raise SchemaError("%s is used in a constant expression" % match.group(3))
        changes[at] = "%swire %s %s %s" % match.groups()
    return changes


def schema_tree(root, dest, rows):
    copy_tree(root, dest)
    placed, left = [], []
    where = {}
    by_file = {}
    for row in rows:
        by_file.setdefault(row["file"], []).append(row)
    notes = []
    for name, group in sorted(by_file.items()):
        path = os.path.join(dest, name)
        with open(path) as handle:
            text = handle.read().split("\n")
        headers = set()
        taken = set()
        held = {}
        for row in group:
            index = row["at"] - 1
            try:
                if index in taken:
                    raise SchemaError("another row holds the line")
                guarded = guard_line(text[index], row, int(row["id"]))
                function = function_of(text, index)
                changes = unfix_calls(text, function) if function else {}
                headers.add(module_of(text, index))
            except SchemaError as error:
                left.append((row, str(error)))
                notes.append("m%-3s copy    %s" % (row["id"], error))
                continue
            text[index] = guarded
            for at, line in changes.items():
                text[at] = line
                held[at] = row
                notes.append("m%-3s wire    %s:%d %s" % (row["id"], name, at + 1, line.strip()))
            held[index] = row
            taken.add(index)
            placed.append(row)
            notes.append("m%-3s schema  %s:%d %s" % (row["id"], name, row["at"], guarded.strip()))
        for at in sorted(headers, reverse=True):
            text[at:at] = list(SELECT_LINES)
        for at, row in held.items():
            moved = at + len(SELECT_LINES) * sum(1 for header in headers if header <= at)
            where[(name, moved + 1)] = row
        with open(path, "w") as handle:
            handle.write("\n".join(text))
    with open(os.path.join(dest, "schema.txt"), "w") as handle:
        handle.write("\n".join(notes) + "\n")
    return placed, left, where


# Rows whose guarded lines carry a Verilator error or width warning
def rows_flagged(log, where):
    flagged = {}
    try:
        with open(log, errors="replace") as handle:
            text = handle.read()
    except OSError:
        return flagged
    for match in re.finditer(r"^%(Error|Warning-WIDTH\w*): (?:\S*/)?(rtl/tg/[\w.]+):(\d+):", text, re.M):
        row = where.get((match.group(2), int(match.group(3))))
        if row is not None:
            flagged.setdefault(row["id"], (row, match.group(1)))
    return list(flagged.values())


def dropped_rows(rows, config, dropped):
    return [row for row in rows if row["id"] in dropped and test_words(row["test"])[0] == config]


# A step runs in a session of its own. Its CPU time, with that of every
# process it waited for, is added to the account of its kind, and a time-out
# ends the whole session.
CPU = {"build": 0.0, "run": 0.0, "proof": 0.0}
CPU_STEPS = []
CPU_LOCK = threading.Lock()


def run(command, cwd, log, timeout, env, account):
    start = time.time()
    expired = []

    def stop(group):
        expired.append(True)
        try:
            os.killpg(group, signal.SIGKILL)
        except OSError:
            pass

    with open(log, "w") as handle:
        process = subprocess.Popen(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                   shell=True, env=env, start_new_session=True)
        timer = threading.Timer(timeout, stop, (process.pid,))
        timer.start()
        _, status, usage = os.wait4(process.pid, 0)
        timer.cancel()
        process.returncode = os.waitstatus_to_exitcode(status)
    with CPU_LOCK:
        CPU[account] += usage.ru_utime + usage.ru_stime
        CPU_STEPS.append("%8.1f %-6s %s" % (usage.ru_utime + usage.ru_stime, account, log))
    return (None if expired else process.returncode), time.time() - start


# ----------------------------------------------------------------------------
# Job slots
# ----------------------------------------------------------------------------
# Under a parent make every step beyond the campaign's own slot waits for a
# token of the make's jobserver and hands it back when it ends.
class Slots:
    def __init__(self):
        match = re.search(r"--jobserver-auth=fifo:(\S+)", os.environ.get("MAKEFLAGS", ""))
        self.fifo = os.open(match.group(1), os.O_RDWR | os.O_NONBLOCK) if match else None
        self.own = threading.Semaphore(1)

    # A step that waits for a token also takes the campaign's own slot when
    # it comes free, because the parent make may hold every token for hours.
    def take(self):
        while True:
            if self.fifo is None or self.own.acquire(blocking=False):
                return None
            ready, _, _ = select.select([self.fifo], [], [], 0.5)
            if ready:
                try:
                    return os.read(self.fifo, 1)
                except BlockingIOError:
                    pass

    def give(self, token):
        if token is not None:
            os.write(self.fifo, token)
        elif self.fifo is not None:
            self.own.release()

    def call(self, step, *args):
        token = self.take()
        try:
            return step(*args)
        finally:
            self.give(token)


# ----------------------------------------------------------------------------
# Build and run of one copy
# ----------------------------------------------------------------------------
# The copy's make runs without the parent's jobserver, because the slot of
# this step already pays for its single compile job. Each build has a folder
# of its own, so the two baseline builds never write one model object.
def build(dest, config, env, timeout, cache, extra=""):
    log = os.path.join(dest, "build_%s.log" % config)
    folder = os.path.join(dest, "build", "tg_tb_" + config)
    binary = os.path.join(folder, config, "obj", "kx_tg_tb")
    command = ("make --no-print-directory -f %s TG_TB_BUILD=%s TB_JOBS=1 TG_TB_COVERAGE=0 "
               "TG_TB_OPT='%s' OBJCACHE=%s %s %s" % (TB_MK, folder, BUILD_OPT, cache, extra, binary))
    quiet = dict(env)
    quiet.pop("MAKEFLAGS", None)
    quiet.pop("MFLAGS", None)
    code, seconds = run(command, dest, log, timeout, quiet, "build")
    if code is None:
        return None, seconds, "build time-out after %d s" % timeout
    if code != 0 or not os.path.exists(binary):
        return None, seconds, "build error, see %s" % log
    return binary, seconds, None


# A kill is a FAIL line of the testbench, its cycle watchdog included, or a
# simulator error such as a failed assertion. A crash without either and a
# wall-clock time-out are no kill.
def run_test(dest, binary, test, env, timeout, select=None):
    config, name, seed = test_words(test)
    seed = seed or "1"
    folder = os.path.join(dest, "run_%s%s_%s_%s" % ("" if select is None else "m%d_" % select,
                                                   config, name, seed))
    os.makedirs(folder, exist_ok=True)
    log = folder + ".log"
    extra = "" if select is None else " +kx_mut=%d" % select
    code, seconds = run("%s +test=%s +name=%s +seed=%s +verilator+seed+%s +verilator+rand+reset+2%s" %
                        (binary, name, name, seed, seed, extra), folder, log, timeout, env, "run")
    with open(log, errors="replace") as handle:
        text = handle.read()
    if code is None:
        return "timeout", seconds, "wall-clock time-out after %d s" % timeout
    failed = re.search(r"^FAIL .*", text, re.M)
    error = re.search(r"^(\[\d+\] )?%Error.*", text, re.M)
    passed = re.search(r"^PASS ", text, re.M)
    if failed:
        return "fail", seconds, failed.group(0)[:160]
    if error:
        return "fail", seconds, error.group(0)[:160]
    if passed and code == 0:
        return "pass", seconds, "test passed"
    return "other", seconds, "exit code %s without a verdict" % code


# ----------------------------------------------------------------------------
# Campaign
# ----------------------------------------------------------------------------
def cache_env(work):
    env = dict(os.environ)
    cache = shutil.which("ccache")
    if not cache:
        return env, "", "no ccache"
    env["CCACHE_DIR"] = os.environ.get("CCACHE_DIR", os.path.join(work, "ccache"))
    env["CCACHE_BASEDIR"] = work
    env["CCACHE_NOHASHDIR"] = "1"
    env["CCACHE_SLOPPINESS"] = "pch_defines,time_macros,include_file_mtime,include_file_ctime"
    return env, cache, "ccache"


def cpu_seconds():
    times = os.times()
    return times.user + times.system + times.children_user + times.children_system


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--check", action="store_true", help="check the table against the tree and stop")
    parser.add_argument("--work")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--build-timeout", type=int, default=1200)
    parser.add_argument("--run-timeout", type=int, default=300)
    parser.add_argument("--only", default="", help="comma-separated row ids, for development runs")
    parser.add_argument("--flow", choices=("schema", "copy"), default="schema",
                        help="copy builds every row on a copy of its own")
    parser.add_argument("--out")
    args = parser.parse_args()

    start = time.time()
    root = os.getcwd()
    rows = read_table(args.table, root)
    table_rows = len(rows)
    control = sum(1 for row in rows if row["control"] == "yes")
    if args.check:
        if table_rows != REQUIRED_ROWS or 2 * control != table_rows:
            fail("table has %d rows with %d in control logic, %d with half in control are required" %
                 (table_rows, control, REQUIRED_ROWS))
        print("PASS %s table of %d rows, every old text found once on its current line" % (NAME, table_rows))
        sys.exit(0)
    if not args.work or not args.out:
        fail("--work and --out are required for a campaign")
    if args.only:
        wanted = set(args.only.split(","))
        rows = [row for row in rows if row["id"] in wanted]
    work = os.path.abspath(args.work)
    os.makedirs(work, exist_ok=True)
    env, cache, cache_name = cache_env(work)
    lines = []
    lock = threading.Lock()
    slots = Slots()

    def report(text):
        with lock:
            lines.append(text)
            print(text, flush=True)

    # Baseline on the unchanged tree, one build per configuration, in the same
    # pool as the mutants. It is built only for a configuration with a row on a
    # copy of its own, and such a row counts as killed only by a test that
    # passes here.
    configs = sorted(set(test_words(row["test"])[0] for row in rows))
    tests = sorted(set(row["test"] for row in rows))
    base = os.path.join(work, "base")
    baseline = {}
    copied = []

    def base_config(config):
        with lock:
            if not copied:
                copy_tree(root, base)
                copied.append(base)
        binary, seconds, problem = build(base, config, env, args.build_timeout, cache)
        report("BASE     build %-8s %4.0f s  %s" % (config, seconds, problem or "built"))
        for test in tests:
            if test_words(test)[0] != config:
                continue
            if binary:
                result, seconds, why = run_test(base, binary, test, env, args.run_timeout)
            else:
                result, seconds, why = "build", 0.0, "no baseline build"
            baseline[test] = result
            report("BASE     %-34s %-7s run %4.0f s  %s" % (test, result, seconds, why))
        return "base", config

    def mutant(row):
        dest = os.path.join(work, "m%s" % row["id"])
        copy_tree(root, dest)
        apply_fault(dest, row)
        config = test_words(row["test"])[0]
        binary, build_time, problem = build(dest, config, env, args.build_timeout, cache)
        if problem:
            return "copy", (row, "build", build_time, 0.0, problem)
        result, run_time, why = run_test(dest, binary, row["test"], env, args.run_timeout)
        if not os.environ.get("MUT_KEEP"):
            shutil.rmtree(os.path.join(dest, "build"), ignore_errors=True)
        return "copy", (row, result, build_time, run_time, why)

    # One schema build per configuration. Its tests run first with kx_mut=0,
    # and a row runs only where its test passed so. Only a failed check is
    # taken from the schema, and every other row goes to a copy.
    schema_base = {}

    # Width warnings are turned back on for the schema build alone, so that a
    # guard that changes a width sends its row to a copy. A build error on a
    # guarded line sends that row to a copy, and the schema is built once more
    # without it.
    def schema_config(config, dest, placed, where):
        dropped = {}
        log = os.path.join(dest, "build", "tg_tb_" + config, config, "build.log")
        for attempt in (1, 2):
            binary, seconds, problem = build(dest, config, env, args.build_timeout, cache,
                                             "TG_TB_XFLAGS=-Wwarn-WIDTH")
            built = "built with %d row%s" % (len(placed), "" if len(placed) == 1 else "s")
            report("BASE     schema %-7s %4.0f s  %s" % (config, seconds, problem or built))
            flagged = rows_flagged(log, where)
            for row, kind in flagged:
                kind = "error" if kind == "Error" else "width warning"
                dropped[row["id"]] = "schema build %s on its line" % kind
            if not problem or attempt == 2 or not flagged or len(flagged) == len(placed):
                break
            placed = [row for row in placed if row["id"] not in dropped]
            placed, kept, where = schema_tree(root, dest, placed)
            for row, reason in kept:
                dropped[row["id"]] = reason
        results = {}
        if binary:
            for test in tests:
                if test_words(test)[0] != config:
                    continue
                result, run_time, why = run_test(dest, binary, test, env, args.run_timeout, 0)
                schema_base[test] = result
                report("BASE     %-34s %-7s run %4.0f s  kx_mut=0, %s" % (test, result, run_time, why))
            for row in placed:
                if schema_base.get(row["test"]) != "pass" or row["id"] in dropped:
                    continue
                result, run_time, why = run_test(dest, binary, row["test"], env, args.run_timeout,
                                                 int(row["id"]))
                results[row["id"]] = (result, run_time, why)
        if not os.environ.get("MUT_KEEP"):
            shutil.rmtree(os.path.join(dest, "build"), ignore_errors=True)
        return "schema", (config, placed, results, problem, dropped)

    # The large configurations go first, so the pool does not end on one.
    order = {"macro": 0, "default": 1, "small": 2}
    outcomes = []
    flows = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        pending = set()
        based = set()

        def to_copy(row, reason):
            config = test_words(row["test"])[0]
            if reason:
                report("COPY     m%-3s %s" % (row["id"], reason))
            if config not in based:
                based.add(config)
                pending.add(pool.submit(slots.call, base_config, config))
            pending.add(pool.submit(slots.call, mutant, row))

        left = []
        for config in sorted(configs, key=lambda item: order[item]):
            members = [row for row in rows if test_words(row["test"])[0] == config]
            if args.flow == "copy":
                left.extend((row, "") for row in members)
                continue
            dest = os.path.join(work, "schema_" + config)
            placed, kept, where = schema_tree(root, dest, members)
            left.extend(kept)
            if placed:
                pending.add(pool.submit(slots.call, schema_config, config, dest, placed, where))
        for row, reason in left:
            to_copy(row, reason)

        while pending:
            done, pending = concurrent.futures.wait(pending, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                kind, value = future.result()
                if kind == "copy":
                    outcomes.append(value)
                    flows[value[0]["id"]] = "copy"
                elif kind == "schema":
                    config, placed, results, problem, dropped = value
                    for row in dropped_rows(rows, config, dropped):
                        to_copy(row, dropped[row["id"]])
                    for row in placed:
                        result, run_time, why = results.get(row["id"], (None, 0.0, ""))
                        if row["id"] in dropped:
                            continue
                        if result == "fail":
                            outcomes.append((row, result, 0.0, run_time, why))
                            flows[row["id"]] = "schema"
                        elif problem:
                            to_copy(row, "schema %s" % problem)
                        elif result is None:
                            to_copy(row, "schema test %s does not pass with kx_mut=0" % row["test"])
                        else:
                            to_copy(row, "schema run %s, %s" % (result, why))

    counts = {"KILLED": 0, "WAIVED": 0, "SURVIVED": 0, "INVALID": 0, "BROKEN": 0}
    for row, result, build_time, run_time, why in sorted(outcomes, key=lambda item: int(item[0]["id"])):
        if flows[row["id"]] == "schema":
            verdict = "KILLED"
            why = "schema, " + why
        elif result in ("build", "timeout"):
            verdict = "BROKEN"
        elif baseline.get(row["test"]) != "pass":
            verdict = "INVALID"
            why = "named test does not pass on the unchanged tree"
        elif result == "fail":
            verdict = "KILLED"
        elif row["waiver"]:
            verdict = "WAIVED"
            why = "%s (%s)" % (row["waiver"], why)
        else:
            verdict = "SURVIVED"
        counts[verdict] += 1
        report("%-8s m%-3s %-13s %s:%d %-30s build %4.0f s run %4.0f s  %s" %
               (verdict, row["id"], row["unit"], row["file"], row["at"], row["test"],
                build_time, run_time, why))

    control = sum(1 for row in rows if row["control"] == "yes")
    units = sorted(set(row["unit"] for row in rows))
    elapsed = time.time() - start
    schema_rows = sum(1 for flow in flows.values() if flow == "schema")
    summary = ("%s: %d rows in %d of %d units, %d in control logic, %d killed, %d waived, "
               "%d not killed, %d broken, %d rows on the schema and %d on copies, "
               "%.0f s wall and %.0f s CPU (%.0f s builds, %.0f s runs) at %d jobs with %s" %
               (NAME, len(rows), len(units), len(UNITS), control, counts["KILLED"], counts["WAIVED"],
                counts["SURVIVED"] + counts["INVALID"], counts["BROKEN"], schema_rows,
                len(flows) - schema_rows, elapsed, cpu_seconds(), CPU["build"], CPU["run"], args.jobs,
                cache_name))
    verdicts = []
    if args.only:
        verdicts.append("FAIL %s development run of rows %s only" % (NAME, args.only))
    if table_rows != REQUIRED_ROWS:
        verdicts.append("FAIL %s table has %d rows, %d are required" % (NAME, table_rows, REQUIRED_ROWS))
    if 2 * control != len(rows) and not args.only:
        verdicts.append("FAIL %s %d of %d rows in control logic, half are required" % (NAME, control, len(rows)))
    if counts["WAIVED"] > MAX_WAIVED:
        verdicts.append("FAIL %s %d waived, at most %d allowed" % (NAME, counts["WAIVED"], MAX_WAIVED))
    if counts["BROKEN"]:
        verdicts.append("FAIL %s %d rows with a build error or a time-out" % (NAME, counts["BROKEN"]))
    if counts["SURVIVED"] or counts["INVALID"]:
        verdicts.append("FAIL %s %d neither killed nor waived" % (NAME, counts["SURVIVED"] + counts["INVALID"]))
    if not verdicts:
        verdicts.append("PASS %s %d killed, %d waived of %d in %.0f s" %
                        (NAME, counts["KILLED"], counts["WAIVED"], len(rows), elapsed))
    lines.append(summary)
    lines.extend(verdicts)
    with open(args.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    with open(os.path.join(work, "cpu_steps.txt"), "w") as handle:
        handle.write("\n".join(CPU_STEPS) + "\n")
    print(summary)
    print("\n".join(verdicts))
    sys.exit(0 if verdicts[0].startswith("PASS") else 1)


if __name__ == "__main__":
    try:
        main()
    except SystemExit:
        raise
    except Exception as error:
        print("FAIL %s runner error: %r" % (NAME, error))
        sys.exit(1)
