#!/usr/bin/env python3
# ============================================================================
# kx_mutants.py : Apply each table fault to a copy and run its test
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
def build(dest, kind, env, timeout, model, split):
    log = os.path.join(dest, "build_%s.log" % kind)
    extra, opt = (SPLIT_VFLAGS, SPLIT_OPT) if split else (GROUP_VFLAGS, GROUP_OPT)
    wrapper = "VERILATOR=\"python3 %s --verilate\"" % os.path.abspath(__file__) if split else ""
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
            UNIT_FLAGS + " " + GROUP_VFLAGS, size, GROUP_OPT, "build/unit_spec/%s/Vtb_kx_spec" % size)
        binary = "build/unit_spec/%s/Vtb_kx_spec" % size
    code, seconds = run(command, dest, log, timeout, env, "build")
    if code is None:
        return None, seconds, "build time-out after %d s" % timeout
    if code != 0:
        return None, seconds, "build error, see %s" % log
    return binary, seconds, None


def run_test(dest, binary, test, env, timeout):
    words = test.split()
    name, seed = words[1], words[2]
    plus = "+mode_changes" if "mc" in words[3:] else ""
    log = os.path.join(dest, "test_%s_%s.log" % (name, seed))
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

    # Baseline on the unchanged tree, one build per flavour. A mutant counts as
    # killed only by a test that passes here.
    kinds = sorted(set(flavour(row["test"]) for row in rows))
    sizes = dict((kind, sum(1 for row in rows if flavour(row["test"]) == kind)) for kind in kinds)
    split = dict((kind, sizes[kind] >= SPLIT_ROWS) for kind in kinds)
    base = os.path.join(work, "base")
    copy_tree(root, base)
    binaries = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        built = dict((kind, pool.submit(slots.call, build, base, kind, env, args.build_timeout, None,
                                        split[kind])) for kind in kinds)
        for kind in kinds:
            binary, seconds, problem = built[kind].result()
            binaries[kind] = binary
            report("BASE     build %-9s %4.0f s  %s" % (kind, seconds, problem or "built"))
    models = dict((kind, os.path.join(base, "build", kind, "model")) for kind in kinds if kind.startswith("tb"))

    tests = sorted(set(row["test"] for row in rows))
    baseline = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        runs = {}
        for test in tests:
            if binaries[flavour(test)]:
                runs[test] = pool.submit(slots.call, run_test, base, binaries[flavour(test)], test, env,
                                          args.run_timeout)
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
        binary, build_time, problem = build(dest, kind, env, args.build_timeout, models.get(kind),
                                                    split[kind])
        if problem:
            return row, "build", build_time, 0.0, problem
        result, run_time, why = run_test(dest, binary, row["test"], env, args.run_timeout)
        if result == "pass" and row["proof"]:
            proved, why = run_proof(base, dest, row["proof"], env, args.run_timeout)
            result = "proved" if proved else "pass"
        if result != "pass" or not os.environ.get("MUT_KEEP"):
            shutil.rmtree(os.path.join(dest, "build"), ignore_errors=True)
        return row, result, build_time, run_time, why

    counts = {"KILLED": 0, "EQUIVALENT": 0, "WAIVED": 0, "SURVIVED": 0, "INVALID": 0}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(slots.call, mutant, row) for row in rows]
        for future in concurrent.futures.as_completed(futures):
            row, result, build_time, run_time, why = future.result()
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
            report("%-10s m%-3s %-8s %s:%s %-24s build %4.0f s run %4.0f s  %s" %
                   (verdict, row["id"], row["unit"], row["file"], row["line"], row["test"],
                    build_time, run_time, why))

    control = sum(1 for row in rows if row["control"] == "yes")
    units = sorted(set(row["unit"] for row in rows))
    elapsed = time.time() - start
    summary = ("mutants: %d rows in %d units, %d in control logic, %d killed, %d proved equivalent, "
               "%d waived, %d not killed, %.0f s wall and %.0f s CPU (%.0f s builds, %.0f s runs) at %d jobs with %s" %
               (len(rows), len(units), control, counts["KILLED"], counts["EQUIVALENT"], counts["WAIVED"],
                counts["SURVIVED"] + counts["INVALID"], elapsed, cpu_seconds(), CPU["build"], CPU["run"], args.jobs, cache))
    verdicts = []
    if len(rows) != REQUIRED_ROWS:
        verdicts.append("FAIL mutants table has %d rows, %d are required" % (len(rows), REQUIRED_ROWS))
    if 2 * control != len(rows):
        verdicts.append("FAIL mutants %d of %d rows in control logic, half are required" % (control, len(rows)))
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
