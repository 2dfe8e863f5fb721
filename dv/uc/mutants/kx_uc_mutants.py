#!/usr/bin/env python3
# ============================================================================
# kx_uc_mutants.py : Apply each Kalix-UC table fault to a copy and run it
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
NAME = "uc_mutants"
COLUMNS = ["id", "file", "line", "current", "control", "test", "old", "new", "waiver"]
UNITS = {
    "kx_uc_tag": ["rtl/uc/kx_uc_tag.v"],
    "kx_uc_lookup": ["rtl/uc/kx_uc_lookup.v", "rtl/uc/kx_uc_lookup_trim.v"],
    "kx_uc_rsp": ["rtl/uc/kx_uc_rsp.v"],
    "kx_uc_fill": ["rtl/uc/kx_uc_fill.v"],
    "kx_uc_install": ["rtl/uc/kx_uc_install.v", "rtl/uc/kx_uc_install_victim.v"],
    "kx_uc_inval": ["rtl/uc/kx_uc_inval.v"],
    "kx_uc_ram": ["rtl/uc/kx_uc_ram.v"],
    "kx_uc_regs": ["rtl/uc/kx_uc_regs.v"],
}
TEST_FORMAT = r"tb \w+ \d+( small)?"
TB_MK = "dv/uc/tb/tb.mk"

# ----------------------------------------------------------------------------
# Build flavours
# ----------------------------------------------------------------------------
# A size with at least SPLIT_ROWS rows is built for the compiler cache.
# Every module is kept out of inlining and every C++ file is compiled on its
# own, so a fault leaves the generated C++ of the other modules byte for byte
# the same and the cache supplies them. Localizing, gate and DFG optimisation
# are off because a fault then adds or drops variables of a module header,
# and a header change misses the cache in every file. Such a build compiles
# its fast path at -O1, because a run of random at -O0 costs more than the
# compile of the few files that change. A size of one or two rows gains
# nothing from the cache, so its copies keep the inlined build in four
# groups at -O0, which compiles in less than half the time of the split one.
SPLIT_ROWS = 3
SPLIT_VFLAGS = "-fno-inline -fno-localize -fno-dfg -fno-gate --output-groups 0"
SPLIT_OPT = "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
GROUP_VFLAGS = "--output-groups 4"
GROUP_OPT = "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
TB_FLAGS = ("--cc --exe --main --timing --assert -j 1 -Wno-fatal "
            "--x-initial unique --x-assign unique -Irtl/uc -Idv/uc/tb --top-module tb_top")
SMALL_DEFINES = "+define+KX_UC_TB_SETS=2"

# The schema build of a size is made once and runs every row of that size,
# so it takes the inlined build in four groups with its fast path at -O1.
SCHEMA_VFLAGS = "--output-groups 4"
SCHEMA_OPT = "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
SCHEMA_TRIES = 4


def flavour(test):
    return "small" if "small" in test.split() else "full"


def fail(message):
    raise SystemExit("FAIL %s %s" % (NAME, message))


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
            fail("row %s: control must be yes or no and line and current numbers" % row["id"])
        if not re.fullmatch(TEST_FORMAT, row["test"]):
            fail("row %s: unparsed test %r" % (row["id"], row["test"]))
        if row["file"] not in owner:
            fail("row %s: %s belongs to no unit" % (row["id"], row["file"]))
        if row["old"] == row["new"]:
            fail("row %s: old and new text are the same" % row["id"])
        row["unit"] = owner[row["file"]]
        row["at"] = locate(root, row)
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
    os.makedirs(dest)
    for part in ("rtl", "dv"):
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
# One copy of each size holds every row of that size. A row's fault is
# widened to a whole expression and replaced by a choice between its new and
# its old form on the run-time select kx_mut_sel of its module, which the
# plusarg +kx_mut=N sets. The new form is written on the row's own line, so
# every line keeps its number and a build error names the row that caused it.
SELECT = "kx_mut_sel"
SELECT_DECL = (" integer %s; initial if (!$value$plusargs(\"kx_mut=%%d\", %s)) %s = 0;" %
               (SELECT, SELECT, SELECT))
TOKEN = re.compile(r"""
    (?P<space>\s+) | (?P<comment>//[^\n]*|/\*.*?\*/) | (?P<string>"(?:\\.|[^"\\])*") |
    (?P<number>\d*\s*'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ_?]+|\d[\d_]*(?:\.\d+)?) |
    (?P<name>[A-Za-z_$`][\w$]*) |
    (?P<op><<<|>>>|===|!==|==|!=|<=|>=|&&|\|\||<<|>>|\+:|-:|~&|~\||~\^|\^~|\*\*|.)
    """, re.S | re.X)
OPEN = {"(": ")", "[": "]", "{": "}"}
CLOSE = {")": "(", "]": "[", "}": "{"}
LEFT_STOP = {"(", "[", "{", ",", "=", "?", ":", ";", "+:", "-:", "begin", "end", "else"}
RIGHT_STOP = {")", "]", "}", ",", ";", "?", ":", "+:", "-:"}
STATEMENT_START = {";", "begin", "end", "else", ":", ")"}


def tokens_of(text):
    found = []
    for match in TOKEN.finditer(text):
        if match.lastgroup not in ("space", "comment"):
            found.append((match.group(0), match.start(), match.end()))
    return found


def partner(words, index):
    step, table = (1, OPEN) if words[index] in OPEN else (-1, CLOSE)
    depth = 0
    while 0 <= index < len(words):
        if words[index] in table:
            depth += 1
        elif words[index] in OPEN or words[index] in CLOSE:
            depth -= 1
            if depth == 0:
                return index
        index += step
    return None


def assigning(words, index):
    # A <= is an assignment when an lvalue alone stands between it and the
    # start of its statement, and a comparison otherwise.
    index -= 1
    seen = False
    while index >= 0:
        word = words[index]
        if word in ("]", "}"):
            index = partner(words, index)
            if index is None:
                return False
        elif not (re.fullmatch(r"[A-Za-z_][\w$]*", word) or word == "."):
            return seen and word in STATEMENT_START
        seen = True
        index -= 1
    return False


def balanced(words):
    depth = []
    for word in words:
        if word in OPEN:
            depth.append(word)
        elif word in CLOSE:
            if not depth or depth.pop() != CLOSE[word]:
                return False
    return not depth


def widen(old, new, left, old_right):
    shift = len(new) - len(old)
    for _ in range(200):
        while left > 0 and not (old[left - 1] in LEFT_STOP or
                                (old[left - 1] == "<=" and assigning(old, left - 1))):
            if old[left - 1] in CLOSE:
                left = partner(old, left - 1)
                if left is None:
                    return None
            else:
                left -= 1
        while old_right < len(old) and old[old_right] not in RIGHT_STOP:
            if old[old_right] in OPEN:
                end = partner(old, old_right)
                if end is None:
                    return None
                old_right = end + 1
            else:
                old_right += 1
        old_span, new_span = old[left:old_right], new[left:old_right + shift]
        if balanced(old_span) and balanced(new_span) and old_span and new_span:
            if any(word in (";", "=") for word in old_span + new_span):
                return None
            return left, old_right
        opened = sum(1 for word in old_span + new_span if word in OPEN)
        closed = sum(1 for word in old_span + new_span if word in CLOSE)
        if closed > opened or not old_span or not new_span:
            if left == 0:
                return None
            left -= 1
        else:
            if old_right >= len(old):
                return None
            old_right += 1
    return None


def assigns(words, index):
    # The assigns of a named generate block from its begin, as (start, end)
    # token spans of each right-hand side, and the index after its end
    if words[index:index + 2] != ["begin", ":"]:
        return None, None
    index += 3
    found = []
    while index < len(words) and words[index] == "assign":
        equal = index + 1
        while equal < len(words) and words[equal] != "=":
            equal += 1
        stop = equal + 1
        while stop < len(words) and words[stop] != ";":
            stop += 1
        if stop >= len(words) or not balanced(words[equal + 1:stop]):
            return None, None
        found.append((words[index + 1:equal], equal + 1, stop))
        index = stop + 1
    if index >= len(words) or words[index] != "end" or not found:
        return None, None
    return found, index + 1


def generate_edits(text, tokens, row, old, new, left, right):
    # A generate condition cannot see the select, so an if and else of
    # assigns alone is held instead by giving each right-hand side the
    # branch that the new condition picks, in both branches.
    shift = len(new) - len(old)
    if left < 2 or old[left - 2:left] != ["if", "("] or right >= len(old) or old[right] != ")":
        return None
    first, after = assigns(old, right + 1)
    if not first or old[after:after + 1] != ["else"]:
        return None
    second, _ = assigns(old, after + 1)
    if not second or [lhs for lhs, _, _ in first] != [lhs for lhs, _, _ in second]:
        return None
    condition = " ".join(new[left:right + shift])
    edits = []
    for branch in (first, second):
        for (_, start, stop), (_, head, head_stop), (_, tail, tail_stop) in zip(branch, first, second):
            chosen = "((%s) ? (%s) : (%s))" % (condition, " ".join(old[head:head_stop]), " ".join(old[tail:tail_stop]))
            begin, end = tokens[start][1], tokens[stop - 1][2]
            edits.append((begin, end, "((%s == %s) ? %s : (%s))" % (SELECT, row["id"], chosen, text[begin:end])))
    return edits


def schema_edit(text, row):
    # The span of one row, as (start, end, replacement) on the original text
    lines = text.split("\n")
    offset = sum(len(line) + 1 for line in lines[:row["at"] - 1]) + lines[row["at"] - 1].index(row["old"])
    mutated = text[:offset] + row["new"] + text[offset + len(row["old"]):]
    old_tokens, new_tokens = tokens_of(text), tokens_of(mutated)
    old, new = [word for word, _, _ in old_tokens], [word for word, _, _ in new_tokens]
    prefix = 0
    while prefix < min(len(old), len(new)) and old[prefix] == new[prefix]:
        prefix += 1
    suffix = 0
    while suffix < min(len(old), len(new)) - prefix and old[-1 - suffix] == new[-1 - suffix]:
        suffix += 1
    if prefix == len(old) == len(new):
        return None, "old and new text are the same tokens"
    span = widen(old, new, prefix, len(old) - suffix)
    if span is None:
        return None, "fault is not inside a whole expression"
    left, right = span
    shift = len(new) - len(old)
    start, end = old_tokens[left][1], old_tokens[right - 1][2]
    new_text = " ".join(new[left:right + shift])
    resolved = text[:start] + new_text + text[end:]
    if [word for word, _, _ in tokens_of(resolved)] != new:
        return None, "schema form does not give the copy's text"
    if row.get("generate"):
        edits = generate_edits(text, old_tokens, row, old, new, left, right)
        if not edits:
            return None, "generate condition without an if and else of assigns alone"
        start, end = edits[0][0], edits[-1][1]
    else:
        edits = [(start, end, "((%s == %s) ? (%s) : (%s))" % (SELECT, row["id"], new_text, text[start:end]))]
    module = None
    for word, position, _ in old_tokens:
        if position >= start:
            break
        if word == "module":
            module = position
    if module is None:
        return None, "no module holds the line"
    row["span"] = (text.count("\n", 0, start) + 1, text.count("\n", 0, end) + 1)
    return (start, end, edits, module), None


def schema_file(text, rows):
    # The rows of one file are applied one after another, a generate
    # condition last, each to the text that holds the rows before it, so a
    # span that holds another row's choice keeps it. A select follows each
    # module header that holds a row.
    held, problems = [], {}
    for row in sorted(rows, key=lambda item: (bool(item.get("generate")), item["at"])):
        if text.split("\n")[row["at"] - 1].count(row["old"]) != 1:
            problems[row["id"]] = "old text not found once on its line of the schema"
            continue
        edit, problem = schema_edit(text, row)
        if problem:
            problems[row["id"]] = problem
            continue
        for start, end, replacement in sorted(edit[2], reverse=True):
            text = text[:start] + replacement + text[end:]
        held.append(row)
    words = tokens_of(text)
    headers = set()
    for row in held:
        line_start = sum(len(line) + 1 for line in text.split("\n")[:row["at"] - 1])
        module = max(number for number, token in enumerate(words) if token[0] == "module" and token[1] < line_start)
        headers.add(module)
    for module in sorted(headers, reverse=True):
        depth = 0
        for word, _, stop in words[module:]:
            depth += word in OPEN
            depth -= word in CLOSE
            if word == ";" and depth == 0:
                text = text[:stop] + SELECT_DECL + text[stop:]
                break
    return text, held, problems


def schema_copy(root, dest, rows):
    copy_tree(root, dest)
    held, refused = [], {}
    for name in sorted(set(row["file"] for row in rows)):
        path = os.path.join(dest, name)
        with open(path) as handle:
            text = handle.read()
        text, done, problems = schema_file(text, [row for row in rows if row["file"] == name])
        with open(path, "w") as handle:
            handle.write(text)
        held.extend(done)
        refused.update(problems)
    return held, refused


def blame(dest, size, held):
    # Rows whose span holds the line of a Verilator error
    log = os.path.join(dest, "build", "uc_tb", size, "build.log")
    if not os.path.exists(log):
        return {}
    with open(log, errors="replace") as handle:
        text = handle.read()
    blamed = {}
    for name, line, message in re.findall(r"^%Error: (\S+?):(\d+):(?:\d+:)? (.*)$", text, re.M):
        name = os.path.relpath(os.path.join(dest, name), dest) if not os.path.isabs(name) \
            else os.path.relpath(name, dest)
        for row in held:
            if row["file"] == name and row["span"][0] <= int(line) <= row["span"][1]:
                blamed.setdefault(row["id"], message[:100])
    return blamed


# A row whose span holds a build error is left out and the copy is made and
# built again without it, so one row cannot take the schema of the others
# with it. An error on no row's span ends the schema of that size.
def schema_build(root, dest, size, rows, env, timeout):
    refused = {}
    seconds = 0.0
    problem = "no row in the schema"
    for _ in range(SCHEMA_TRIES):
        held, problems = schema_copy(root, dest, [row for row in rows if row["id"] not in refused])
        refused.update(problems)
        if not held:
            return None, [], refused, seconds, "no row in the schema"
        binary, spent, problem = build(dest, size, env, timeout, False, schema=True)
        seconds += spent
        if binary:
            return binary, held, refused, seconds, None
        blamed = {} if "time-out" in problem else blame(dest, size, held)
        if not blamed:
            return None, held, refused, seconds, problem
        for key, message in blamed.items():
            row = next(row for row in rows if row["id"] == key)
            if "Expecting expression to be constant" in message and not row.get("generate"):
                row["generate"] = True
            else:
                refused[key] = "schema build error: %s" % message
    return None, [], refused, seconds, "%s after %d tries" % (problem, SCHEMA_TRIES)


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
def build(dest, size, env, timeout, split, schema=False):
    log = os.path.join(dest, "build_%s.log" % size)
    folder = os.path.join(dest, "build", "uc_tb", size)
    extra, opt = (SPLIT_VFLAGS, SPLIT_OPT) if split else (GROUP_VFLAGS, GROUP_OPT)
    if schema:
        extra, opt = SCHEMA_VFLAGS, SCHEMA_OPT
    flags = TB_FLAGS + " " + extra + (" " + SMALL_DEFINES if size == "small" else "")
    wrapper = "VERILATOR=\"python3 %s --verilate\"" % os.path.abspath(__file__) if split else ""
    command = ("make --no-print-directory -f %s UC_TB_BUILD=%s UC_TB_JOBS=1 UC_TB_VFLAGS=\"%s\" "
               "UC_TB_OPT=\"%s\" %s uc-tb-build" % (TB_MK, folder, flags, opt, wrapper))
    code, seconds = run(command, dest, log, timeout, env, "build")
    if code is None:
        return None, seconds, "build time-out after %d s" % timeout
    binary = os.path.join(folder, "obj", "kx_uc_tb")
    if code != 0 or not os.path.exists(binary):
        return None, seconds, "build error, see %s" % log
    return binary, seconds, None


# A kill is a FAIL line of the testbench, its cycle watchdog included, or a
# simulator error such as a failed assertion. A crash without either and a
# wall-clock time-out are no kill.
def run_test(dest, binary, test, env, timeout, select=None):
    words = test.split()
    name, seed = words[1], words[2]
    tag = "" if select is None else "_kx_mut%d" % select
    log = os.path.join(dest, "test_%s_%s_%s%s.log" % (name, seed, flavour(test), tag))
    plusarg = "" if select is None else " +kx_mut=%d" % select
    code, seconds = run("%s +test=%s +seed=%s +verilator+seed+%s +verilator+rand+reset+2 "
                        "+verilator+error+limit+100%s" % (binary, name, seed, seed, plusarg),
                        dest, log, timeout, env, "run")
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
            raise SystemExit("FAIL %s no VM_CLASSES_%s list in %s" % (NAME, kind, path))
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
def cache_env(work):
    env = dict(os.environ)
    if not shutil.which("ccache"):
        return env, "no ccache"
    env["OBJCACHE"] = "ccache"
    env["CCACHE_DIR"] = os.path.join(work, "ccache")
    env["CCACHE_BASEDIR"] = work
    env["CCACHE_NOHASHDIR"] = "1"
    env["CCACHE_SLOPPINESS"] = "pch_defines,time_macros,include_file_mtime,include_file_ctime"
    return env, "ccache"


def cpu_seconds():
    times = os.times()
    return times.user + times.system + times.children_user + times.children_system


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--check", action="store_true", help="check the table against the tree and stop")
    parser.add_argument("--work")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--build-timeout", type=int, default=900)
    parser.add_argument("--run-timeout", type=int, default=300)
    parser.add_argument("--only", default="", help="comma-separated row ids, for development runs")
    parser.add_argument("--out")
    args = parser.parse_args()

    start = time.time()
    root = os.getcwd()
    rows = read_table(args.table, root)
    table_rows = len(rows)
    if args.check:
        control = sum(1 for row in rows if row["control"] == "yes")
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
    env, cache = cache_env(work)
    lines = []
    lock = threading.Lock()
    slots = Slots()

    def report(text):
        with lock:
            lines.append(text)
            print(text, flush=True)

    # Each size is built once as a schema of its rows. Its runs with
    # +kx_mut=0 are the reference runs, and a mutant counts as killed only by
    # a test that passes there. A row that the schema cannot hold, or whose
    # schema run is no kill, is applied to a copy of its own and built as
    # before. A size whose schema does not build, or fails a reference run,
    # goes back to the unchanged tree for its reference runs and to copies
    # for every row.
    sizes = sorted(set(flavour(row["test"]) for row in rows))
    members = dict((size, [row for row in rows if flavour(row["test"]) == size]) for size in sizes)
    tests = sorted(set(row["test"] for row in rows))
    by_id = dict((row["id"], row) for row in rows)
    base = os.path.join(work, "base")
    baseline, reference = {}, {}
    schema_outcome, copy_outcome = {}, {}
    base_sizes, copied, schema_dirs = set(), set(), {}

    def base_size(size, split):
        binary, seconds, problem = build(base, size, env, args.build_timeout, split)
        report("BASE     build %-6s %4.0f s  %s" % (size, seconds, problem or "built"))
        for test in tests:
            if flavour(test) != size:
                continue
            if binary:
                result, seconds, why = run_test(base, binary, test, env, args.run_timeout)
            else:
                result, seconds, why = "build", 0.0, "no baseline build"
            baseline[test] = result
            report("BASE     %-30s %-7s run %4.0f s  %s" % (test, result, seconds, why))

    def schema_size(size):
        dest = os.path.join(work, "schema_%s" % size)
        binary, held, refused, seconds, problem = schema_build(root, dest, size, members[size], env,
                                                               args.build_timeout)
        report("SCHEMA   build %-6s %4.0f s  %s, %d of %d rows held" %
               (size, seconds, problem or "built", len(held) if binary else 0, len(members[size])))
        for key in sorted(refused, key=int):
            report("SCHEMA   m%-3s on a copy of its own: %s" % (key, refused[key]))
        return dest, binary, [row["id"] for row in held] if binary else []

    def schema_reference(dest, binary, test):
        result, seconds, why = run_test(dest, binary, test, env, args.run_timeout, 0)
        report("SCHEMA   %-30s %-7s run %4.0f s  %s" % (test, result, seconds, why))
        return result

    def schema_row(dest, binary, row):
        result, seconds, why = run_test(dest, binary, row["test"], env, args.run_timeout, int(row["id"]))
        return result, seconds, why

    def mutant(row, split):
        dest = os.path.join(work, "m%s" % row["id"])
        copy_tree(root, dest)
        apply_fault(dest, row)
        binary, build_time, problem = build(dest, flavour(row["test"]), env, args.build_timeout, split)
        if problem:
            return "build", build_time, 0.0, problem
        result, run_time, why = run_test(dest, binary, row["test"], env, args.run_timeout)
        if not os.environ.get("MUT_KEEP"):
            shutil.rmtree(os.path.join(dest, "build"), ignore_errors=True)
        return result, build_time, run_time, why

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        pending = {}

        def submit(kind, key, step, *step_args):
            pending[pool.submit(slots.call, step, *step_args)] = (kind, key)

        def to_copy(row):
            if row["id"] not in copied:
                copied.add(row["id"])
                size = flavour(row["test"])
                submit("copy", row["id"], mutant, row, size in base_sizes and len(members[size]) >= SPLIT_ROWS)

        def to_base(size):
            if size not in base_sizes:
                if not base_sizes:
                    copy_tree(root, base)
                base_sizes.add(size)
                submit("base", size, base_size, size, len(members[size]) >= SPLIT_ROWS)
                for row in members[size]:
                    to_copy(row)

        for size in sizes:
            submit("schema", size, schema_size, size)
        while pending:
            done, _ = concurrent.futures.wait(pending, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                kind, key = pending.pop(future)
                value = future.result()
                if kind == "schema":
                    dest, binary, held = value
                    schema_dirs[key] = dest
                    if not binary:
                        to_base(key)
                        continue
                    for test in tests:
                        if flavour(test) == key:
                            submit("reference", test, schema_reference, dest, binary, test)
                    for row in members[key]:
                        if row["id"] in held:
                            submit("schema_row", row["id"], schema_row, dest, binary, row)
                        else:
                            to_copy(row)
                elif kind == "reference":
                    reference[key] = value
                    if value != "pass":
                        report("SCHEMA   reference run of %s is no pass, %s rows go to copies" %
                               (key, flavour(key)))
                        to_base(flavour(key))
                elif kind == "schema_row":
                    schema_outcome[key] = value
                    if value[0] != "fail":
                        to_copy(by_id[key])
                elif kind == "copy":
                    copy_outcome[key] = value

    if not os.environ.get("MUT_KEEP"):
        for dest in schema_dirs.values():
            shutil.rmtree(os.path.join(dest, "build"), ignore_errors=True)

    counts = {"KILLED": 0, "WAIVED": 0, "SURVIVED": 0, "INVALID": 0}
    on_schema = 0
    for row in sorted(rows, key=lambda item: int(item["id"])):
        size = flavour(row["test"])
        if row["id"] in copy_outcome:
            result, build_time, run_time, why = copy_outcome[row["id"]]
            path = "copy    build %4.0f s run %4.0f s" % (build_time, run_time)
        else:
            result, run_time, why = schema_outcome[row["id"]]
            path = "schema  run %4.0f s" % run_time
            on_schema += 1
        passed = (baseline if size in base_sizes else reference).get(row["test"])
        if passed != "pass":
            verdict = "INVALID"
            why = "named test does not pass on the product"
        elif result == "fail":
            verdict = "KILLED"
        elif row["waiver"].strip():
            verdict = "WAIVED"
            why = "%s (%s)" % (row["waiver"], why)
        else:
            verdict = "SURVIVED"
        counts[verdict] += 1
        report("%-8s m%-3s %-13s %s:%d %-28s %s  %s" %
               (verdict, row["id"], row["unit"], row["file"], row["at"], row["test"], path, why))

    control = sum(1 for row in rows if row["control"] == "yes")
    units = sorted(set(row["unit"] for row in rows))
    elapsed = time.time() - start
    summary = ("%s: %d rows in %d of %d units, %d in control logic, %d killed, %d waived, "
               "%d not killed, %d on the schema and %d on copies, "
               "%.0f s wall and %.0f s CPU (%.0f s builds, %.0f s runs) at %d jobs with %s" %
               (NAME, len(rows), len(units), len(UNITS), control, counts["KILLED"], counts["WAIVED"],
                counts["SURVIVED"] + counts["INVALID"], on_schema, len(rows) - on_schema,
                elapsed, cpu_seconds(), CPU["build"], CPU["run"], args.jobs, cache))
    verdicts = []
    if args.only:
        verdicts.append("FAIL %s development run of rows %s only" % (NAME, args.only))
    if table_rows != REQUIRED_ROWS:
        verdicts.append("FAIL %s table has %d rows, %d are required" % (NAME, table_rows, REQUIRED_ROWS))
    if 2 * control != len(rows) and not args.only:
        verdicts.append("FAIL %s %d of %d rows in control logic, half are required" % (NAME, control, len(rows)))
    if counts["WAIVED"] > MAX_WAIVED:
        verdicts.append("FAIL %s %d waived, at most %d allowed" % (NAME, counts["WAIVED"], MAX_WAIVED))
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
    if sys.argv[1:2] == ["--verilate"]:
        sys.exit(verilate(sys.argv[2:]))
    try:
        main()
    except SystemExit:
        raise
    except Exception as error:
        print("FAIL %s runner error: %r" % (NAME, error))
        sys.exit(1)
