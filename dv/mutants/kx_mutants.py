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
import subprocess
import sys
import time

REQUIRED_ROWS = 30
MAX_WAIVED = 2
COLUMNS = ["id", "file", "line", "control", "test", "old", "new", "waiver"]

# Test-suite build flags with low C++ optimisation. Modules stay apart and
# every C++ file is compiled on its own, so ccache serves the files that a
# one-line fault leaves unchanged.
FAST_MAKE = "-fno-inline -MAKEFLAGS 'VM_PARALLEL_BUILDS=1 OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0'"
TB_FLAGS = ("--binary --timing --assert -j 1 -Wno-fatal --x-initial unique --x-assign unique "
            "-Irtl -Idv/tb --top-module tb_top " + FAST_MAKE)
UNIT_FLAGS = ("--binary --assert --x-initial unique --x-assign unique -Irtl --top-module tb_kx_spec "
              "-Wno-fatal -j 1 " + FAST_MAKE)


def read_table(name):
    rows = []
    with open(name, newline="") as handle:
        lines = [text for text in handle if text.strip() and not text.lstrip().startswith("#")]
    reader = csv.DictReader(lines, skipinitialspace=True)
    if reader.fieldnames != COLUMNS:
        raise SystemExit("FAIL mutants table header is %s, expected %s" % (reader.fieldnames, COLUMNS))
    for row in reader:
        if None in row or any(row[key] is None for key in COLUMNS):
            raise SystemExit("FAIL mutants unparsed row %s" % row)
        if row["control"] not in ("yes", "no") or not row["line"].isdigit():
            raise SystemExit("FAIL mutants row %s: control must be yes or no and line a number" % row["id"])
        if not re.fullmatch(r"(tb \w+ \d+( mc)?|unit \w+ \d+ (full|small))", row["test"]):
            raise SystemExit("FAIL mutants row %s: unparsed test %r" % (row["id"], row["test"]))
        rows.append(row)
    return rows


def copy_tree(root, dest):
    if os.path.exists(dest):
        shutil.rmtree(dest)
    os.makedirs(dest)
    for part in ("rtl", "dv"):
        shutil.copytree(os.path.join(root, part), os.path.join(dest, part),
                        ignore=shutil.ignore_patterns("build"))


def apply_fault(dest, row):
    path = os.path.join(dest, row["file"])
    with open(path) as handle:
        text = handle.read().split("\n")
    number = int(row["line"])
    if number > len(text) or text[number - 1].count(row["old"]) != 1:
        return "old text not found once on %s:%s" % (row["file"], number)
    text[number - 1] = text[number - 1].replace(row["old"], row["new"])
    with open(path, "w") as handle:
        handle.write("\n".join(text))
    return None


def run(command, cwd, log, timeout, env=None):
    start = time.time()
    with open(log, "w") as handle:
        try:
            code = subprocess.call(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                   shell=True, timeout=timeout, env=env)
        except subprocess.TimeoutExpired:
            code = None
    return code, time.time() - start


def build_and_run(dest, test, env, build_timeout, run_timeout):
    kind, name, seed = test.split()[:3]
    extra = test.split()[3] if len(test.split()) > 3 else ""
    if kind == "tb":
        code, build_time = run("make -f dv/tb/tb.mk TB_JOBS=1 TB_VFLAGS=\"%s\" tb-build" % TB_FLAGS,
                               dest, os.path.join(dest, "build.log"), build_timeout, env)
        binary = "build/tb/obj/kx_tb"
    else:
        size = extra
        extra = ""
        code, build_time = run("make -f dv/unit/kx_spec/unit.mk SPEC_VFLAGS=\"%s\" build/unit_spec/%s/Vtb_kx_spec"
                               % (UNIT_FLAGS, size), dest, os.path.join(dest, "build.log"), build_timeout, env)
        binary = "build/unit_spec/%s/Vtb_kx_spec" % size
    if code != 0:
        return "build", build_time, 0.0, "build %s" % ("time-out" if code is None else "error")
    plus = "+mode_changes" if extra == "mc" else ""
    log = os.path.join(dest, "test.log")
    code, run_time = run("%s +test=%s +seed=%s %s +verilator+seed+%s +verilator+rand+reset+2 "
                         "+verilator+error+limit+100" % (binary, name, seed, plus, seed),
                         dest, log, run_timeout, env)
    with open(log, errors="replace") as handle:
        text = handle.read()
    if code is None:
        return "timeout", build_time, run_time, "wall-clock time-out"
    own_fail = re.search(r"^FAIL .*", text, re.M)
    assertion = re.search(r"%Error: .*Assertion failed.*", text)
    passed = re.search(r"^PASS ", text, re.M)
    if assertion:
        return "fail", build_time, run_time, "assertion: " + assertion.group(0)[:120]
    if own_fail:
        return "fail", build_time, run_time, own_fail.group(0)[:120]
    if passed and code == 0:
        return "pass", build_time, run_time, "test passed"
    return "other", build_time, run_time, "exit code %s without a verdict" % code


def mutant(root, work, row, env, build_timeout, run_timeout):
    dest = os.path.join(work, "m%s" % row["id"])
    copy_tree(root, dest)
    problem = apply_fault(dest, row)
    if problem:
        return row, "error", 0.0, 0.0, problem
    result, build_time, run_time, why = build_and_run(dest, row["test"], env, build_timeout, run_timeout)
    return row, result, build_time, run_time, why


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--build-timeout", type=int, default=900)
    parser.add_argument("--run-timeout", type=int, default=600)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    root = os.getcwd()
    rows = read_table(args.table)
    os.makedirs(args.work, exist_ok=True)
    env = dict(os.environ)
    if shutil.which("ccache"):
        env["OBJCACHE"] = "ccache"
        env["CCACHE_DIR"] = os.path.abspath(os.path.join(args.work, "ccache"))
        env["CCACHE_BASEDIR"] = os.path.abspath(args.work)
        env["CCACHE_NOHASHDIR"] = "1"
    else:
        print("mutants: ccache not found, every copy is compiled in full")

    lines = []
    start = time.time()

    # The product's own tests must pass before a failure can count as a kill
    tests = sorted(set(row["test"] for row in rows))
    base = os.path.join(args.work, "base")
    copy_tree(root, base)
    baseline = {}
    for test in tests:
        result, build_time, run_time, why = build_and_run(base, test, env, args.build_timeout, args.run_timeout)
        baseline[test] = result
        lines.append("BASE %-32s %s build %.0f s run %.0f s" % (test, result, build_time, run_time))
        print(lines[-1], flush=True)

    killed = survived = waived = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(mutant, root, args.work, row, env, args.build_timeout, args.run_timeout)
                   for row in rows]
        for future in concurrent.futures.as_completed(futures):
            row, result, build_time, run_time, why = future.result()
            if baseline.get(row["test"]) != "pass":
                verdict = "INVALID"
                why = "named test does not pass on the product"
            elif result == "fail":
                verdict = "KILLED"
            elif row["waiver"]:
                verdict = "WAIVED"
                why = row["waiver"]
            else:
                verdict = "SURVIVED"
            killed += verdict == "KILLED"
            waived += verdict == "WAIVED"
            survived += verdict in ("SURVIVED", "INVALID")
            lines.append("%-8s m%-3s %s:%s %-28s build %4.0f s run %4.0f s  %s" %
                         (verdict, row["id"], row["file"], row["line"], row["test"], build_time, run_time, why))
            print(lines[-1], flush=True)

    control = sum(1 for row in rows if row["control"] == "yes")
    summary = ("mutants: %d rows, %d in control logic, %d killed, %d waived, %d not killed, %.0f s in all" %
               (len(rows), control, killed, waived, survived, time.time() - start))
    lines.append(summary)
    verdicts = []
    if len(rows) < REQUIRED_ROWS:
        verdicts.append("FAIL mutants table has %d rows, %d drawn across the units are required" %
                        (len(rows), REQUIRED_ROWS))
    elif 2 * control < len(rows):
        verdicts.append("FAIL mutants %d of %d rows in control logic, half are required" % (control, len(rows)))
    if waived > MAX_WAIVED:
        verdicts.append("FAIL mutants %d waived, at most %d allowed" % (waived, MAX_WAIVED))
    if survived:
        verdicts.append("FAIL mutants %d not killed" % survived)
    if not verdicts:
        verdicts.append("PASS mutants %d of %d killed" % (killed, len(rows)))
    lines.extend(verdicts)
    with open(args.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print(summary)
    print("\n".join(verdicts))
    sys.exit(0 if verdicts[0].startswith("PASS") else 1)


if __name__ == "__main__":
    main()
