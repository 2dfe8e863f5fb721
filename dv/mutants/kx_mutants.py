#!/usr/bin/env python3
# ============================================================================
# kx_mutants.py : Apply each table fault to a copy and run its test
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

# Rows 1 to REQUIRED_ROWS hold the draw. A row with a higher id holds a fault
# added for a later RTL change, which runs like the others and counts in none
# of the draw checks.
REQUIRED_ROWS = 30
MAX_WAIVED = 2
COLUMNS = ["id", "file", "line", "control", "test", "old", "new", "waiver", "proof"]
UNITS = {
    "kx_table": ["rtl/kx_table.v"],
    "kx_spec": ["rtl/kx_spec.v", "rtl/kx_spec_log.v", "rtl/kx_spec_rewind.v"],
    "kx_pred": ["rtl/kx_pred.v"],
    "kx_train": ["rtl/kx_train.v", "rtl/kx_train_lane.v", "rtl/kx_train_lane1.v",
                 "rtl/kx_train_select.v", "rtl/kx_train_stage.v", "rtl/kx_train_sub.v",
                 "rtl/kx_train_try.v", "rtl/kx_train_useful.v"],
    "kx_share": ["rtl/kx_share.v"],
    "kx_iso": ["rtl/kx_iso.v"],
    "kx_regs": ["rtl/kx_regs.v"],
}
TEST_FORMAT = r"tb \w+ \d+( mc)?( small)?|unit \w+ \d+ (full|small)"
# proof is "eqy <config> <sby file>": the eqy run compares the product with the
# mutated copy under relations of the product that the sby run proves.
PROOF_FORMAT = r"eqy \S+\.eqy \S+\.sby"

# ----------------------------------------------------------------------------
# Build flavours
# ----------------------------------------------------------------------------
# A flavour with at least SPLIT_ROWS rows is built for the compiler cache.
# Every module is kept out of inlining and every C++ file is compiled on its
# own, so a fault leaves the generated C++ of the other modules byte for byte
# the same and the cache supplies them. Localizing, gate and DFG optimisation
# are off because a fault then adds or drops variables of a module header,
# and a header change misses the cache in every file. Such a build compiles
# its fast path at -O1, because the runs of random take up to 20 s at -O0.
# A flavour of one or two rows gains nothing from the cache, so its copies
# keep the inlined build in four groups at -O0, which compiles in less than
# half the time of the split one. The kx_spec unit builds, which no row
# names at present, always take the grouped build.
SPLIT_ROWS = 3
SPLIT_VFLAGS = "-fno-inline -fno-localize -fno-dfg -fno-gate --output-groups 0"
SPLIT_OPT = "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
GROUP_VFLAGS = "--output-groups 4"
GROUP_OPT = "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
# A schema build of three or more rows serves many runs, so its fast path is
# compiled at -O1 as in the test builds, because the runs of random are
# eight times slower at -O0. A schema build of fewer rows takes the grouped
# build at -O0, which costs less than its runs gain at -O1.
SCHEMA_VFLAGS = "--output-groups 4"
SCHEMA_OPT = "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
BUILD_MODES = {"split": (SPLIT_VFLAGS, SPLIT_OPT), "group": (GROUP_VFLAGS, GROUP_OPT),
               "schema": (SCHEMA_VFLAGS, SCHEMA_OPT)}
SMALL_DEFINES = ("+define+KX_TB_SETS=2 +define+KX_TB_FTQ_DEPTH=8 "
                 "+define+KX_TB_LOG_DEPTH=16 +define+KX_TB_LOG_BANKS=8")
TB_FLAGS = ("--cc --exe --main --timing --assert -j 1 -Wno-fatal "
            "--x-initial unique --x-assign unique -Irtl -Idv/tb --top-module tb_top")
UNIT_FLAGS = ("--cc --exe --main --timing --assert --x-initial unique --x-assign unique -Irtl "
              "--top-module tb_kx_spec -Wno-fatal -j 1")


def flavour(test):
    words = test.split()
    if words[0] == "tb":
        return "tb_small" if "small" in words else "tb"
    return "unit_" + words[3]


def read_table(name, root):
    with open(name, newline="") as handle:
        lines = [text for text in handle if text.strip() and not text.lstrip().startswith("#")]
    reader = csv.DictReader(lines, skipinitialspace=True)
    if reader.fieldnames != COLUMNS:
        raise SystemExit("FAIL mutants table header is %s, expected %s" % (reader.fieldnames, COLUMNS))
    owner = {path: unit for unit, paths in UNITS.items() for path in paths}
    rows = []
    for row in reader:
        if None in row or any(row[key] is None for key in COLUMNS):
            raise SystemExit("FAIL mutants unparsed row %s" % row)
        if not row["id"].isdigit() or any(row["id"] == other["id"] for other in rows):
            raise SystemExit("FAIL mutants row %s: id must be a number of its own" % row["id"])
        if row["control"] not in ("yes", "no") or not row["line"].isdigit():
            raise SystemExit("FAIL mutants row %s: control must be yes or no and line a number" % row["id"])
        if not re.fullmatch(TEST_FORMAT, row["test"]):
            raise SystemExit("FAIL mutants row %s: unparsed test %r" % (row["id"], row["test"]))
        if row["file"] not in owner:
            raise SystemExit("FAIL mutants row %s: %s belongs to no unit" % (row["id"], row["file"]))
        if row["proof"] and not re.fullmatch(PROOF_FORMAT, row["proof"]):
            raise SystemExit("FAIL mutants row %s: unparsed proof %r" % (row["id"], row["proof"]))
        for name in row["proof"].split()[1:]:
            if not os.path.exists(os.path.join(root, name)):
                raise SystemExit("FAIL mutants row %s: proof file %s not found" % (row["id"], name))
        if row["proof"] and row["waiver"].strip():
            raise SystemExit("FAIL mutants row %s: a row is either proved or waived" % row["id"])
        if row["old"] == row["new"]:
            raise SystemExit("FAIL mutants row %s: old and new text are the same" % row["id"])
        problem = check_line(root, row)
        if problem:
            raise SystemExit("FAIL mutants row %s: %s" % (row["id"], problem))
        row["unit"] = owner[row["file"]]
        rows.append(row)
    return rows


def check_line(root, row):
    with open(os.path.join(root, row["file"])) as handle:
        text = handle.read().split("\n")
    number = int(row["line"])
    if number > len(text) or text[number - 1].count(row["old"]) != 1:
        return "old text not found exactly once on %s:%s" % (row["file"], number)
    return None


# ----------------------------------------------------------------------------
# Copies and faults
# ----------------------------------------------------------------------------
def copy_tree(root, dest):
    if os.path.exists(dest):
        shutil.rmtree(dest)
    os.makedirs(dest)
    for part in ("rtl", "dv"):
        shutil.copytree(os.path.join(root, part), os.path.join(dest, part),
                        ignore=shutil.ignore_patterns("build", "__pycache__"))


def apply_fault(dest, row):
    path = os.path.join(dest, row["file"])
    with open(path) as handle:
        text = handle.read().split("\n")
    number = int(row["line"])
    text[number - 1] = text[number - 1].replace(row["old"], row["new"])
    with open(path, "w") as handle:
        handle.write("\n".join(text))


# ----------------------------------------------------------------------------
# Mutant schema
# ----------------------------------------------------------------------------
# A flavour's rows are placed in one copy of the RTL, each fault behind a
# select that the run sets by +kx_mut=N, so the flavour is built once. The
# token span where a row's old and new lines differ is widened to a whole
# operand, bounded by an assignment, a comma, a ternary arm, a part-select
# width or an enclosing bracket, and becomes ((kx_mut_sel == N) ? (new) :
# (old)) with the text of both lines. A fault in the target of a continuous
# assignment instead drives a shadow net in each form, and a mux of the two
# drives the target. A row that fits neither form is left to its own copy.
TOKEN = re.compile(r"\s*(`\w+|\d*'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_?]+|\d+|[A-Za-z_$][\w$]*|"
                   r"\+:|-:|<<<|>>>|===|!==|==|!=|<=|>=|&&|\|\||<<|>>|~&|~\||~\^|\^~|\*\*|\S)")
OPEN = {"(": ")", "[": "]", "{": "}"}
CLOSE = {")": "(", "]": "[", "}": "{"}
KEYWORDS = {"assign", "wire", "reg", "if", "else", "begin", "end", "case", "always", "for"}
SELECT = ("  integer kx_mut_sel;\n"
          "  initial if (!$value$plusargs(\"kx_mut=%d\", kx_mut_sel)) kx_mut_sel = 0;\n")


def tokens(text):
    words, places, position = [], [], 0
    text = text.rstrip()
    while position < len(text):
        match = TOKEN.match(text, position)
        if not match:
            return None, None
        words.append(match.group(1))
        places.append((match.start(1), match.end(1)))
        position = match.end()
    return words, places


def assign_point(line):
    depth = 0
    for index, token in enumerate(line):
        if token in OPEN:
            depth += 1
        elif token in CLOSE:
            depth -= 1
        elif depth == 0 and token in ("=", "<="):
            return index
    return None


def is_boundary(line, index, ternary):
    token = line[index]
    if token in (",", ";", "+:", "-:", "=") or token in KEYWORDS:
        return True
    if token == "<=" and index == assign_point(line):
        return True
    return ternary and token in ("?", ":")


def outer_tokens(span):
    depth, level = 0, []
    for token in span:
        if token in CLOSE:
            depth -= 1
            if depth < 0:
                return None
        if depth == 0:
            level.append(token)
        if token in OPEN:
            depth += 1
    return level if depth == 0 else None


def widen(line, start, stop, ternary):
    depth = 0
    while start > 0:
        token = line[start - 1]
        if token in CLOSE:
            depth += 1
        elif token in OPEN:
            if depth == 0:
                break
            depth -= 1
        elif depth == 0 and is_boundary(line, start - 1, ternary):
            break
        start -= 1
    if start == 0:
        return None
    depth = 0
    while stop < len(line):
        token = line[stop]
        if token in OPEN:
            depth += 1
        elif token in CLOSE:
            if depth == 0:
                break
            depth -= 1
        elif depth == 0 and is_boundary(line, stop, ternary):
            break
        stop += 1
    if stop == len(line):
        return None
    return start, stop


def guard_span(old, new):
    start = 0
    while start < min(len(old), len(new)) and old[start] == new[start]:
        start += 1
    tail = 0
    while tail < min(len(old), len(new)) - start and old[-1 - tail] == new[-1 - tail]:
        tail += 1
    ternary = True
    for _ in range(8):
        spans = [widen(line, start, len(line) - tail, ternary) for line in (old, new)]
        if None in spans:
            return None
        # Both lines share the context, so each takes the wider span
        start = min(span[0] for span in spans)
        tail = min(len(line) - span[1] for line, span in zip((old, new), spans))
        levels = [outer_tokens(line[start:len(line) - tail]) for line in (old, new)]
        if None in levels or not all(levels):
            return None
        if ternary and any(token in ("?", ":") for level in levels for token in level):
            ternary = False
            continue
        if any(token == "," for level in levels for token in level):
            # A changed list is guarded with its braces, unless it is the body
            # of a replication
            if old[start - 1] != "{" or old[len(old) - tail] != "}":
                return None
            if start >= 2 and re.match(r"[\w`)]", old[start - 2]):
                return None
            start, tail = start - 1, tail - 1
            continue
        return start, len(old) - tail, len(new) - tail
    return None


def statement_end(text, first):
    depth = 0
    for number in range(first, min(first + 200, len(text))):
        words, _ = tokens(re.sub(r"//.*", "", text[number]))
        if words is None:
            return None
        for token in words:
            if token in OPEN:
                depth += 1
            elif token in CLOSE:
                depth -= 1
            elif token == ";" and depth == 0:
                return number
    return None


def port_is_input(text, line, port, folder):
    for index in range(line, max(line - 60, -1), -1):
        match = re.match(r"\s*(\w+)\s*(#|\w+\s*\()", text[index])
        if match and os.path.exists(os.path.join(folder, match.group(1) + ".v")):
            with open(os.path.join(folder, match.group(1) + ".v")) as handle:
                return re.search(r"^\s*input\b[^;,]*\b%s\b" % re.escape(port), handle.read(), re.M) is not None
    return False


def guard_target(text, index, old_line, new_line, number, touched, folder):
    """Shadow nets for a fault in the target of a continuous assignment."""
    words, _ = tokens(old_line)
    if len(words) < 3 or words[0] != "assign":
        return "the changed target is not that of a continuous assignment"
    name = words[1]
    declared = [line for line, code in enumerate(text)
                if re.match(r"\s*wire\s*(\[[^\]]*\])?\s*%s\s*;" % re.escape(name), code)]
    driven = [line for line, code in enumerate(text) if re.match(r"\s*assign\s+%s\b" % re.escape(name), code)]
    used = [line for line, code in enumerate(text)
            if re.search(r"\b%s\b" % re.escape(name), re.sub(r"//.*", "", code))]
    if len(declared) != 1 or driven != [index] or declared[0] > index:
        return "%s is not a wire declared once and driven by this assignment alone" % name
    for line in used:
        port = re.search(r"\.(\w+)\s*\(\s*%s\b" % re.escape(name), text[line])
        if line not in (declared[0], index) and port and not port_is_input(text, line, port.group(1), folder):
            return "%s is connected to a port that is not an input" % name
    end = statement_end(text, index)
    if end is None:
        return "end of the assignment not found"
    if any(line in touched for line in range(index, end + 1)) or declared[0] in touched:
        return "line already holds another row"
    pattern = re.compile(r"(\bassign\s+)%s\b" % re.escape(name))
    body = text[index + 1:end + 1]
    shadow = {}
    for form, line in (("old", old_line), ("new", new_line)):
        shadow[form] = "kx_mut%d_%s" % (number, form)
        shadow[form + "_text"] = "\n".join([pattern.sub(r"\g<1>" + shadow[form], line, count=1)] + body)
    width = re.match(r"\s*wire\s*(\[[^\]]*\])?", text[declared[0]]).group(1) or ""
    text[declared[0]] += ("\n  wire %s %s;\n  wire %s %s;\n  assign %s = (kx_mut_sel == %d) ? %s : %s;" %
                          (width, shadow["old"], width, shadow["new"], name, number, shadow["new"], shadow["old"]))
    text[index] = shadow["old_text"] + "\n" + shadow["new_text"]
    for line in range(index + 1, end + 1):
        text[line] = ""
    touched.update(range(index, end + 1))
    touched.add(declared[0])
    return None


def guard_row(text, row, touched, folder):
    """Guard one row in the file text (a list of lines). Returns a problem or None."""
    index = int(row["line"]) - 1
    number = int(row["id"])
    if index in touched:
        return "line already holds another row"
    old_line = text[index]
    if "//" in old_line:
        old_line = old_line[:old_line.index("//")]
    if old_line.count(row["old"]) != 1:
        return "old text is in a comment"
    new_line = old_line.replace(row["old"], row["new"])
    old, old_places = tokens(old_line)
    new, new_places = tokens(new_line)
    if old is None or new is None:
        return "line not tokenized"
    span = guard_span(old, new)
    if span is None:
        return "no operand holds the change"
    start, old_stop, new_stop = span
    point = assign_point(old)
    if point is not None and start <= point and old[0] == "assign":
        return guard_target(text, index, old_line, new_line, number, touched, folder)
    if point is not None and start <= point:
        return "the change reaches the target of a procedural assignment"
    first, last = old_places[start][0], old_places[old_stop - 1][1]
    old_text = old_line[first:last]
    new_text = new_line[new_places[start][0]:new_places[new_stop - 1][1]]
    text[index] = (text[index][:first] + "((kx_mut_sel == %d) ? (%s) : (%s))" % (number, new_text, old_text) +
                   text[index][last:])
    touched.add(index)
    return None


def add_select(text):
    for index, code in enumerate(text):
        if re.match(r"\s*module\b", code):
            for header in range(index, len(text)):
                if re.match(r"\s*\);\s*(//.*)?$", text[header]):
                    text[header] += "\n" + SELECT.rstrip("\n")
                    return True
            return False
    return False


def make_schema(dest, rows):
    """Guard every row in the copy at dest. Returns the problem of each row left out."""
    problems, files = {}, {}
    for row in rows:
        if row["file"] not in files:
            with open(os.path.join(dest, row["file"])) as handle:
                files[row["file"]] = (handle.read().split("\n"), set())
        text, touched = files[row["file"]]
        try:
            problems[row["id"]] = guard_row(text, row, touched, os.path.join(dest, "rtl"))
        except (ValueError, IndexError, TypeError) as error:
            problems[row["id"]] = "schema transform error %r" % error
    for name, (text, touched) in files.items():
        if touched and not add_select(text):
            for row in rows:
                if row["file"] == name and not problems[row["id"]]:
                    problems[row["id"]] = "module header not found"
        with open(os.path.join(dest, name), "w") as handle:
            handle.write("\n".join(text))
    return problems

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
# token of the make's jobserver and hands it back when it ends. The builds
# inherit MAKEFLAGS, so their compile jobs draw on the same tokens.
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
def build(dest, kind, env, timeout, model, mode):
    log = os.path.join(dest, "build_%s.log" % kind)
    extra, opt = BUILD_MODES[mode]
    wrapper = "VERILATOR=\"python3 %s --verilate\"" % os.path.abspath(__file__) if mode == "split" else ""
    if kind.startswith("tb"):
        small = kind == "tb_small"
        flags = TB_FLAGS + " " + extra + (" " + SMALL_DEFINES if small else "")
        folder = "build/tb_small" if small else "build/tb"
        # The model library is the same in every copy and is taken from the base
        if model and os.path.exists(model):
            os.makedirs(os.path.join(dest, folder), exist_ok=True)
            shutil.copytree(model, os.path.join(dest, folder, "model"), dirs_exist_ok=True)
        command = "make -f dv/tb/tb.mk TB_SIZE=%s TB_JOBS=1 TB_VFLAGS=\"%s\" TB_OPT=\"%s\" %s tb-build" % (
            "small" if small else "full", flags, opt, wrapper)
        binary = folder + "/obj/kx_tb"
    else:
        size = kind.split("_")[1]
        command = "make -f dv/unit/kx_spec/unit.mk UNIT_JOBS=1 SPEC_VFLAGS=\"%s\" SPEC_OPT_%s=\"%s\" %s" % (
            UNIT_FLAGS + " " + (SCHEMA_VFLAGS if mode == "schema" else GROUP_VFLAGS), size,
            SCHEMA_OPT if mode == "schema" else GROUP_OPT, "build/unit_spec/%s/Vtb_kx_spec" % size)
        binary = "build/unit_spec/%s/Vtb_kx_spec" % size
    code, seconds = run(command, dest, log, timeout, env, "build")
    if code is None:
        return None, seconds, "build time-out after %d s" % timeout
    if code != 0:
        return None, seconds, "build error, see %s" % log
    return binary, seconds, None


def run_test(dest, binary, test, env, timeout, select=None):
    words = test.split()
    name, seed = words[1], words[2]
    plus = "+mode_changes" if "mc" in words[3:] else ""
    log = os.path.join(dest, "test_%s_%s.log" % (name, seed))
    if select is not None:
        plus += " +kx_mut=%d" % select
        log = os.path.join(dest, "test_%s_%s_m%d.log" % (name, seed, select))
    code, seconds = run("%s +test=%s +seed=%s %s +verilator+seed+%s +verilator+rand+reset+2 "
                        "+verilator+error+limit+100" % (binary, name, seed, plus, seed),
                        dest, log, timeout, env, "run")
    with open(log, errors="replace") as handle:
        text = handle.read()
    if code is None:
        return "timeout", seconds, "wall-clock time-out after %d s" % timeout
    failed = re.search(r"^FAIL .*", text, re.M)
    error = re.search(r"^(\[\d+\] )?%Error.*", text, re.M)
    passed = re.search(r"^PASS ", text, re.M)
    if failed:
        return "fail", seconds, failed.group(0)[:140]
    if error:
        return "fail", seconds, error.group(0)[:140]
    if passed and code == 0:
        return "pass", seconds, "test passed"
    return "other", seconds, "exit code %s without a verdict" % code


# ----------------------------------------------------------------------------
# Equivalence proof of a surviving mutant
# ----------------------------------------------------------------------------
# The eqy run sees the product as gold and the mutated copy as gate. The sby
# run proves, on the product, the relations that the eqy configuration builds
# in. Both must end in PASS, so a missing tool or an undecided proof fails.
def run_proof(base, dest, proof, env, timeout):
    words = proof.split()
    folder = os.path.join(dest, "proof")
    if os.path.exists(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    os.symlink(base, os.path.join(folder, "gold"))
    os.symlink(dest, os.path.join(folder, "gate"))
    for tool in ("eqy", "sby"):
        if not shutil.which(tool):
            return False, "%s not found" % tool
    steps = [("eqy", "eqy -f %s -d eqy" % os.path.join(base, words[1]), folder),
             ("sby", "sby -f %s -d %s" % (words[2], os.path.join(folder, "sby")), base)]
    for name, command, cwd in steps:
        log = os.path.join(folder, name + ".log")
        code, seconds = run(command, cwd, log, timeout, env, "proof")
        with open(log, errors="replace") as handle:
            text = handle.read()
        if code is None:
            return False, "%s time-out after %d s" % (name, timeout)
        if code != 0 or "DONE (PASS, rc=0)" not in text:
            return False, "%s did not prove it (exit code %s), see %s" % (name, code, log)
    return True, "proved equivalent by %s and %s" % (words[1], words[2])


# ----------------------------------------------------------------------------
# Verilator step of a split build
# ----------------------------------------------------------------------------
# Run as "--verilate <verilator arguments>", the runner stands in for
# verilator in the testbench make file. After Verilator it gathers the C++
# files of each module into one file of its own, the fast and the slow code
# apart, and the constructors of every module into one, as --output-groups
# does by size. The groups follow the module names, so a fault leaves the
# groups of the other modules as they are, and each compile loads the
# precompiled header, which takes about a second, once per module.
def group_key(name, kind):
    if kind == "SLOW" and not re.search(r"__\d+__Slow$", name):
        return "mutgroup_ctor__Slow"
    if kind == "SLOW":
        return re.sub(r"__\d+__Slow$", "", name) + "__mutgroup__Slow"
    return re.sub(r"__\d+$", "", name) + "__mutgroup"


def regroup(folder, prefix):
    path = os.path.join(folder, prefix + "_classes.mk")
    with open(path) as handle:
        text = handle.read()
    for kind in ("FAST", "SLOW"):
        match = re.search(r"VM_CLASSES_%s \+= \\\n((?:  \S+ \\\n)*)" % kind, text)
        if not match:
            raise SystemExit("FAIL mutants no VM_CLASSES_%s list in %s" % (kind, path))
        groups = {}
        for name in re.findall(r"  (\S+) \\", match.group(1)):
            groups.setdefault(group_key(name, kind), []).append(name)
        listed = []
        for key, members in groups.items():
            if len(members) == 1:
                listed.append(members[0])
                continue
            group = prefix + "_" + key if key.startswith("mutgroup_ctor") else key
            with open(os.path.join(folder, group + ".cpp"), "w") as handle:
                handle.write("// Verilated -*- C++ -*-\n")
                handle.write("".join('#include "%s.cpp"\n' % member for member in members))
            listed.append(group)
        text = text[:match.start(1)] + "".join("  %s \\\n" % name for name in listed) + text[match.end(1):]
    with open(path, "w") as handle:
        handle.write(text)


def verilate(arguments):
    code = subprocess.call(["verilator"] + arguments)
    if code != 0:
        return code
    folder = arguments[arguments.index("--Mdir") + 1]
    if "--prefix" in arguments:
        prefix = arguments[arguments.index("--prefix") + 1]
    else:
        prefix = "V" + arguments[arguments.index("--top-module") + 1]
    regroup(folder, prefix)
    return 0


# ----------------------------------------------------------------------------
# Campaign
# ----------------------------------------------------------------------------
def cpu_seconds():
    times = os.times()
    return times.user + times.system + times.children_user + times.children_system


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--build-timeout", type=int, default=900)
    parser.add_argument("--run-timeout", type=int, default=600)
    parser.add_argument("--out", required=True)
    parser.add_argument("--no-schema", dest="schema", action="store_false")
    args = parser.parse_args()

    start = time.time()
    root = os.getcwd()
    rows = read_table(args.table, root)
    work = os.path.abspath(args.work)
    os.makedirs(work, exist_ok=True)
    env = dict(os.environ)
    if shutil.which("ccache"):
        env["OBJCACHE"] = "ccache"
        env["CCACHE_DIR"] = os.path.join(work, "ccache")
        env["CCACHE_BASEDIR"] = work
        env["CCACHE_NOHASHDIR"] = "1"
        env["CCACHE_SLOPPINESS"] = "pch_defines,time_macros,include_file_mtime,include_file_ctime"
        cache = "ccache"
    else:
        print("mutants: ccache not found, every copy is compiled in full", flush=True)
        cache = "no ccache"
    lines = []
    lock = threading.Lock()
    slots = Slots()

    def report(text):
        with lock:
            lines.append(text)
            print(text, flush=True)

    # Schema copies, one per flavour, and the rows that each of them holds
    kinds = sorted(set(flavour(row["test"]) for row in rows))
    members = dict((kind, [row for row in rows if flavour(row["test"]) == kind]) for kind in kinds)
    base = os.path.join(work, "base")
    copy_tree(root, base)
    guarded = dict((kind, []) for kind in kinds)
    for kind in kinds if args.schema else []:
        folder = os.path.join(work, "schema_" + kind)
        copy_tree(root, folder)
        problems = make_schema(folder, members[kind])
        for row in members[kind]:
            if problems[row["id"]]:
                report("SCHEMA   m%-3s %s:%s on its own copy, %s" % (row["id"], row["file"], row["line"],
                                                                problems[row["id"]]))
            else:
                guarded[kind].append(row)

    # Reference builds. A flavour is built once from its schema copy, and a
    # mutant counts as killed only by a test that passes there with kx_mut=0.
    # A flavour without a schema build is built from the product as the
    # reference of its own copies.
    reference = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        built = dict((kind, pool.submit(slots.call, build, os.path.join(work, "schema_" + kind), kind, env,
                                        args.build_timeout, None,
                                        "schema" if len(guarded[kind]) >= SPLIT_ROWS else "group"))
                     for kind in kinds if guarded[kind])
        for kind in sorted(built):
            binary, seconds, problem = built[kind].result()
            report("SCHEMA   build %-9s %4.0f s  %s" % (kind, seconds, problem or
                                                     "built with %d rows" % len(guarded[kind])))
            if binary:
                reference[kind] = (os.path.join(work, "schema_" + kind), binary, "schema")
            else:
                guarded[kind] = []
    missing = [kind for kind in kinds if kind not in reference]
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        modes = dict((kind, "split" if len(members[kind]) >= SPLIT_ROWS else "group") for kind in missing)
        built = dict((kind, pool.submit(slots.call, build, base, kind, env, args.build_timeout, None,
                                        modes[kind])) for kind in missing)
        for kind in missing:
            binary, seconds, problem = built[kind].result()
            report("BASE     build %-9s %4.0f s  %s" % (kind, seconds, problem or "built"))
            reference[kind] = (base, binary, modes[kind])
    models = dict((kind, os.path.join(reference[kind][0], "build", kind, "model"))
                  for kind in kinds if kind.startswith("tb"))

    tests = sorted(set(row["test"] for row in rows))
    baseline = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        runs = {}
        for test in tests:
            folder, binary, mode = reference[flavour(test)]
            if binary:
                runs[test] = pool.submit(slots.call, run_test, folder, binary, test, env, args.run_timeout,
                                         0 if mode == "schema" else None)
        for test in tests:
            if test in runs:
                result, seconds, why = runs[test].result()
            else:
                result, seconds, why = "build", 0.0, "no baseline build"
            baseline[test] = result
            report("BASE     %-28s %-7s run %4.0f s  %s" % (test, result, seconds, why))

    def mutant(row):
        dest = os.path.join(work, "m%s" % row["id"])
        copy_tree(root, dest)
        apply_fault(dest, row)
        kind = flavour(row["test"])
        mode = "group" if reference[kind][2] == "schema" else reference[kind][2]
        binary, build_time, problem = build(dest, kind, env, args.build_timeout, models.get(kind), mode)
        if problem:
            return row, "build", "copy", build_time, 0.0, problem
        result, run_time, why = run_test(dest, binary, row["test"], env, args.run_timeout)
        if result == "pass" and row["proof"]:
            proved, why = run_proof(base, dest, row["proof"], env, args.run_timeout)
            result = "proved" if proved else "pass"
        if result != "pass" or not os.environ.get("MUT_KEEP"):
            shutil.rmtree(os.path.join(dest, "build"), ignore_errors=True)
        return row, result, "copy", build_time, run_time, why

    # A schema run that kills, or passes on a proved or waived row, stands.
    # Any other outcome, a time-out included, sends the row to its own copy.
    # The proof of a row compares the product with a copy that holds the
    # fault, which is not built.
    def schema_mutant(row):
        kind = flavour(row["test"])
        folder, binary, _ = reference[kind]
        result, run_time, why = run_test(folder, binary, row["test"], env, args.run_timeout, int(row["id"]))
        if result == "fail":
            return row, result, "schema", 0.0, run_time, why
        if result == "pass" and row["proof"]:
            dest = os.path.join(work, "m%s" % row["id"])
            copy_tree(root, dest)
            apply_fault(dest, row)
            proved, why = run_proof(base, dest, row["proof"], env, args.run_timeout)
            return row, "proved" if proved else "pass", "schema", 0.0, run_time, why
        if result == "pass" and row["waiver"].strip():
            return row, result, "schema", 0.0, run_time, why
        report("SCHEMA   m%-3s %s:%s on its own copy, schema run gave %s (%s)" %
               (row["id"], row["file"], row["line"], result, why))
        return mutant(row)

    on_schema = set(row["id"] for kind in kinds for row in guarded[kind])

    counts = {"KILLED": 0, "EQUIVALENT": 0, "WAIVED": 0, "SURVIVED": 0, "INVALID": 0}
    paths = {"schema": 0, "copy": 0}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(slots.call, schema_mutant if row["id"] in on_schema else mutant, row)
                   for row in rows]
        for future in concurrent.futures.as_completed(futures):
            row, result, path, build_time, run_time, why = future.result()
            paths[path] += 1
            if baseline.get(row["test"]) != "pass":
                verdict = "INVALID"
                why = "named test does not pass on the product"
            elif result == "fail":
                verdict = "KILLED"
            elif result == "proved":
                verdict = "EQUIVALENT"
            elif row["waiver"].strip():
                verdict = "WAIVED"
                why = "%s (%s)" % (row["waiver"], why)
            else:
                verdict = "SURVIVED"
            counts[verdict] += 1
            report("%-10s m%-3s %-8s %s:%s %-24s %-6s build %4.0f s run %4.0f s  %s" %
                   (verdict, row["id"], row["unit"], row["file"], row["line"], row["test"], path,
                    build_time, run_time, why))

    drawn = [row for row in rows if int(row["id"]) <= REQUIRED_ROWS]
    control = sum(1 for row in drawn if row["control"] == "yes")
    units = sorted(set(row["unit"] for row in drawn))
    elapsed = time.time() - start
    summary = ("mutants: %d rows, %d of them drawn, in %d units with %d drawn in control logic, %d killed, "
               "%d proved equivalent, %d waived, %d not killed, %d rows on the schema and %d on their own "
               "copies, %.0f s wall and %.0f s CPU (%.0f s builds, %.0f s runs, %.0f s proofs) at %d jobs "
               "with %s" %
               (len(rows), len(drawn), len(units), control, counts["KILLED"], counts["EQUIVALENT"],
                counts["WAIVED"], counts["SURVIVED"] + counts["INVALID"], paths["schema"], paths["copy"],
                elapsed, cpu_seconds(), CPU["build"], CPU["run"], CPU["proof"], args.jobs, cache))
    verdicts = []
    if len(drawn) != REQUIRED_ROWS:
        verdicts.append("FAIL mutants table has %d drawn rows, %d are required" % (len(drawn), REQUIRED_ROWS))
    if 2 * control != len(drawn):
        verdicts.append("FAIL mutants %d of %d drawn rows in control logic, half are required" %
                        (control, len(drawn)))
    if len(units) != len(UNITS):
        verdicts.append("FAIL mutants rows cover %d of %d units" % (len(units), len(UNITS)))
    if counts["WAIVED"] > MAX_WAIVED:
        verdicts.append("FAIL mutants %d waived, at most %d allowed" % (counts["WAIVED"], MAX_WAIVED))
    if counts["SURVIVED"] or counts["INVALID"]:
        verdicts.append("FAIL mutants %d neither killed, proved equivalent nor waived" %
                        (counts["SURVIVED"] + counts["INVALID"]))
    if not verdicts:
        verdicts.append("PASS mutants %d killed, %d proved equivalent, %d waived of %d in %.0f s" %
                        (counts["KILLED"], counts["EQUIVALENT"], counts["WAIVED"], len(rows), elapsed))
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
    if sys.argv[1:2] == ["--verilate"]:
        sys.exit(verilate(sys.argv[2:]))
    try:
        main()
    except SystemExit:
        raise
    except Exception as error:
        print("FAIL mutants runner error: %r" % error)
        sys.exit(1)
