#!/usr/bin/env python3
# ============================================================================
# kx_uc_mutants.py : Apply each Kalix-UC table fault to a copy and run it
# ============================================================================

import argparse
import concurrent.futures
import csv
import os
import re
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
        self.fifo = os.open(match.group(1), os.O_RDWR) if match else None
        self.own = threading.Semaphore(1)

    def take(self):
        if self.fifo is None or self.own.acquire(blocking=False):
            return None
        return os.read(self.fifo, 1)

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
def build(dest, size, env, timeout, split):
    log = os.path.join(dest, "build_%s.log" % size)
    folder = os.path.join(dest, "build", "uc_tb", size)
    extra, opt = (SPLIT_VFLAGS, SPLIT_OPT) if split else (GROUP_VFLAGS, GROUP_OPT)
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
def run_test(dest, binary, test, env, timeout):
    words = test.split()
    name, seed = words[1], words[2]
    log = os.path.join(dest, "test_%s_%s_%s.log" % (name, seed, flavour(test)))
    code, seconds = run("%s +test=%s +seed=%s +verilator+seed+%s +verilator+rand+reset+2 "
                        "+verilator+error+limit+100" % (binary, name, seed, seed),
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

    # Baseline on the unchanged tree, one build per size, in the same pool as
    # the mutants. A mutant counts as killed only by a test that passes here.
    sizes = sorted(set(flavour(row["test"]) for row in rows))
    counts_of = dict((size, sum(1 for row in rows if flavour(row["test"]) == size)) for size in sizes)
    split = dict((size, counts_of[size] >= SPLIT_ROWS) for size in sizes)
    tests = sorted(set(row["test"] for row in rows))
    base = os.path.join(work, "base")
    copy_tree(root, base)
    baseline = {}

    def base_size(size):
        binary, seconds, problem = build(base, size, env, args.build_timeout, split[size])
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

    def mutant(row):
        dest = os.path.join(work, "m%s" % row["id"])
        copy_tree(root, dest)
        apply_fault(dest, row)
        binary, build_time, problem = build(dest, flavour(row["test"]), env, args.build_timeout,
                                                    split[flavour(row["test"])])
        if problem:
            return row, "build", build_time, 0.0, problem
        result, run_time, why = run_test(dest, binary, row["test"], env, args.run_timeout)
        if not os.environ.get("MUT_KEEP"):
            shutil.rmtree(os.path.join(dest, "build"), ignore_errors=True)
        return row, result, build_time, run_time, why

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        bases = [pool.submit(slots.call, base_size, size) for size in sizes]
        futures = [pool.submit(slots.call, mutant, row) for row in rows]
        outcomes = [future.result() for future in concurrent.futures.as_completed(futures)]
        for future in bases:
            future.result()

    counts = {"KILLED": 0, "WAIVED": 0, "SURVIVED": 0, "INVALID": 0}
    for row, result, build_time, run_time, why in sorted(outcomes, key=lambda item: int(item[0]["id"])):
        if baseline.get(row["test"]) != "pass":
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
        report("%-8s m%-3s %-13s %s:%d %-28s build %4.0f s run %4.0f s  %s" %
               (verdict, row["id"], row["unit"], row["file"], row["at"], row["test"],
                build_time, run_time, why))

    control = sum(1 for row in rows if row["control"] == "yes")
    units = sorted(set(row["unit"] for row in rows))
    elapsed = time.time() - start
    summary = ("%s: %d rows in %d of %d units, %d in control logic, %d killed, %d waived, "
               "%d not killed, %.0f s wall and %.0f s CPU (%.0f s builds, %.0f s runs) at %d jobs with %s" %
               (NAME, len(rows), len(units), len(UNITS), control, counts["KILLED"], counts["WAIVED"],
                counts["SURVIVED"] + counts["INVALID"], elapsed, cpu_seconds(), CPU["build"], CPU["run"], args.jobs, cache))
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
