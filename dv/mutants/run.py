#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of rtl/, build its testbench and run it."""
import argparse
import filecmp
import multiprocessing
import os
import re
import resource
import shutil
import subprocess
import sys
import time
from pathlib import Path

VERILATE = ["verilator", "--cc", "--exe", "--main", "--timing", "--assert", "-Wno-fatal",
            "-Wno-lint", "-Wno-style", "--x-assign", "unique", "--x-initial", "unique",
            "+libext+.sv"]
# Generated code at -O1 and the initial code unoptimized. The rename testbench
# is compiled at -O0, because gcc takes many minutes over its long test task.
MAKE_OPT = ["OPT_FAST=-O1", "OPT_SLOW=-O0"]
SEEDS = ["1", "2", "3"]


def make_value(args, name):
    """A variable of a makefile, split into words."""
    command = ["make", "-s", "--no-print-directory"] + args + [
        "--eval", f"print-value: ; @echo $({name})", "print-value"]
    words = subprocess.run(command, capture_output=True, text=True, check=True).stdout.split()
    if not words:
        sys.exit(f"mutants: {name} is empty")
    return words


# The full-size build of each unit testbench and the runs of its make target,
# on seeds 1 to 3. Submodules are found in the rtl copy by module name. The
# scheduler tests and LSQ configurations are read from the unit makefiles, so
# the two cannot drift.
LSQ_CONFIGS = make_value(["-C", "dv/unit/lsq"], "CONFIGS")
SCHED_TESTS = make_value(["-f", "dv/unit/unit.mk"], "UNIT_SCHED_TESTS")
TESTS = {
    "tb_rename": {
        "source": "dv/unit/rename/tb_rename.sv", "pass": r"^PASS$", "make": ["OPT_FAST=-O0"],
        "runs": [[f"+SEED={seed}"] for seed in SEEDS]},
    "tb_rob": {
        "source": "dv/unit/rob/tb_rob.sv", "pass": r"^PASS",
        "runs": [[f"+SEED={seed}"] for seed in SEEDS]},
    "tb_sched": {
        "source": "dv/unit/sched/tb_sched.sv", "pass": r"^PASS",
        "runs": [[f"+TEST={test}", f"+SEED={seed}"] for seed in SEEDS
                 for test in SCHED_TESTS]},
    "nh_lsq_tb": {
        "source": "dv/unit/lsq/nh_lsq_tb.sv", "pass": r"^PASS nh_lsq_tb",
        "runs": [[f"+SEED={seed}", f"+THREADS={threads}", f"+DWORDS={dwords}",
                  f"+INVAL={inval}", f"+MODE={mode}", f"+verilator+seed+{seed}",
                  "+verilator+rand+reset+2"]
                 for seed in SEEDS
                 for threads, dwords, inval, mode in (c.split(":") for c in LSQ_CONFIGS)]},
    "tb_sb": {
        "source": "dv/unit/sb/tb_sb.sv", "pass": r"^PASS",
        "runs": [[f"+seed={seed}"] for seed in SEEDS]},
    "tb_reconfig": {
        "source": "dv/unit/sb/tb_reconfig.sv", "pass": r"^PASS", "runs": [[]]},
    "tb_mdp": {
        "source": "dv/unit/mdp/tb_mdp.sv", "pass": r"^PASS$",
        "runs": [[f"+SEED={seed}"] for seed in SEEDS]},
}


TOP_SOURCES = ["dv/tb/nh_tb_pkg.sv", "dv/tb/nh_tb_gen_pkg.sv", "dv/tb/nh_ref_pkg.sv",
               "dv/tb/nh_tso_checker.sv", "dv/tb/nh_tb_fe.sv", "dv/tb/nh_tb_exec.sv",
               "dv/tb/nh_tb_cache.sv", "dv/tb/nh_tb_top.sv"]


def recipe_of(test):
    """A unit testbench, or a top-level test named as top:<name>:<seed>."""
    if test in TESTS:
        return TESTS[test]
    parts = test.split(":")
    if len(parts) == 3 and parts[0] == "top":
        name, seed = parts[1], parts[2]
        return {"top": "nh_tb_top", "sources": TOP_SOURCES, "flags": [],
                "pass": rf"^PASS {name}$",
                "runs": [[f"+TEST={name}", f"+SEED={seed}", f"+verilator+seed+{seed}",
                          "+verilator+rand+reset+2"]]}
    return None


def read_table(path):
    rows = []
    for raw in Path(path).read_text().splitlines():
        if not raw or raw.startswith("#"):
            continue
        fields = raw.split("\t")
        if len(fields) != 8:
            sys.exit(f"mutants: unparsed table row: {raw[:60]}")
        keys = ["id", "file", "line", "class", "operator", "test", "old", "new"]
        rows.append(dict(zip(keys, fields)))
    return rows


def read_waivers(path):
    waivers = {}
    if path and Path(path).exists():
        for raw in Path(path).read_text().splitlines():
            if raw and not raw.startswith("#"):
                ident, kind, reason = raw.split("\t")
                waivers[ident] = (kind, reason)
    return waivers


def build(root, work, rtl, test, reuse=None):
    """Verilate the testbench against an rtl folder; True when it builds.

    With reuse, the unmutated object folder is copied first, and every file
    that Verilator writes again unchanged gets its old time back, so make
    compiles only what the mutant changed.
    """
    recipe = recipe_of(test)
    obj = work / "obj"
    if reuse:
        shutil.copytree(reuse, obj, dirs_exist_ok=True)
    obj.mkdir(parents=True, exist_ok=True)
    log = open(work / "build.log", "w")
    # Relative paths keep the generated makefiles equal to the unmutated ones
    top = recipe.get("top", test)
    sources = [str(root / source) for source in recipe.get("sources", [recipe.get("source")])]
    command = VERILATE + recipe.get("flags", []) + [
        f"-I{root}/dv/tb", "--top-module", top, "-y", rtl.name, "-Mdir", obj.name, "-o", "tb",
        f"{rtl.name}/nh_pkg.sv"] + sources
    if subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, cwd=work).returncode:
        return False
    if reuse:
        for path in obj.iterdir():
            old = reuse / path.name
            if path.suffix in (".cpp", ".h", ".mk") and old.exists() and \
                    filecmp.cmp(path, old, shallow=False):
                stamp = old.stat()
                os.utime(path, ns=(stamp.st_atime_ns, stamp.st_mtime_ns))
    make = ["make", "-C", str(obj), "-f", f"V{top}.mk"] + MAKE_OPT + recipe.get("make", [])
    return subprocess.run(make, stdout=log, stderr=subprocess.STDOUT).returncode == 0


def run(work, test, limit):
    """First failing run, 'timeout', or None when every run passes."""
    recipe = recipe_of(test)
    for index, args in enumerate(recipe["runs"]):
        log = work / f"run{index}.log"
        try:
            with open(log, "w") as out:
                result = subprocess.run([str(work / "obj" / "tb")] + args, stdout=out,
                                        stderr=subprocess.STDOUT, cwd=work, timeout=limit)
        except subprocess.TimeoutExpired:
            return "timeout " + " ".join(args)
        text = log.read_text(errors="replace")
        if result.returncode or not re.search(recipe["pass"], text, re.M):
            return " ".join(args) or "run"
    return None


def locate(root, row):
    """Line of the old text: the table's line, or else its one exact match in the file.

    Returns the line number and None, or None and the reason the row cannot be placed.
    """
    path = root / row["file"]
    if not path.exists():
        return None, f"{row['file']} is gone"
    lines = path.read_text().splitlines()
    number = int(row["line"])
    if number <= len(lines) and lines[number - 1] == row["old"]:
        return number, None
    matches = [index + 1 for index, text in enumerate(lines) if text == row["old"]]
    if not matches:
        return None, f"old text is gone from {row['file']}"
    if len(matches) > 1:
        return None, f"old text matches {len(matches)} lines of {row['file']} " + \
            "(" + ", ".join(str(match) for match in matches) + ")"
    return matches[0], None


def mutate(job):
    root, base, row, number, limit = job
    start = time.time()
    before = resource.getrusage(resource.RUSAGE_CHILDREN)
    work = base / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    rtl = work / "rtl"
    shutil.copytree(root / "rtl", rtl)

    path = rtl / Path(row["file"]).name
    lines = path.read_text().splitlines(keepends=True)
    if lines[number - 1].rstrip("\n") != row["old"]:
        raise RuntimeError(f"{row['id']}: old text changed in {row['file']} during the run")
    lines[number - 1] = row["new"] + "\n"
    path.write_text("".join(lines))
    if not build(root, work, rtl, row["test"], base / "base" / row["test"].replace(":", "_") / "obj"):
        verdict, detail = "BUILD-ERROR", str(work / "build.log")
    else:
        failed = run(work, row["test"], limit)
        if failed is None:
            verdict, detail = "SURVIVED", ""
        elif failed.startswith("timeout"):
            verdict, detail = "TIMEOUT", failed[8:]
        else:
            verdict, detail = "KILLED", failed
    if number != int(row["line"]):
        detail += f" (line {row['line']} moved to {number})"
    after = resource.getrusage(resource.RUSAGE_CHILDREN)
    cpu = (after.ru_utime - before.ru_utime) + (after.ru_stime - before.ru_stime)
    shutil.rmtree(work / "obj", ignore_errors=True)
    shutil.rmtree(rtl, ignore_errors=True)
    return row, verdict, detail.strip(), cpu, time.time() - start


def baseline(job):
    """Unmutated build and runs of one testbench, which must pass."""
    root, base, test, limit = job
    before = resource.getrusage(resource.RUSAGE_CHILDREN)
    work = base / "base" / test.replace(":", "_")
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(root / "rtl", work / "rtl")
    ok = build(root, work, work / "rtl", test)
    failed = run(work, test, limit) if ok else "build"
    after = resource.getrusage(resource.RUSAGE_CHILDREN)
    cpu = (after.ru_utime - before.ru_utime) + (after.ru_stime - before.ru_stime)
    return test, failed, cpu


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--waivers")
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--limit", type=int, default=600, help="wall-clock seconds per run")
    parser.add_argument("--ids", help="comma-separated ids to run")
    args = parser.parse_args()
    root = Path(".").resolve()
    base = Path(args.build).resolve()
    base.mkdir(parents=True, exist_ok=True)

    rows = read_table(args.table)
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids.split(",")]
    waivers = read_waivers(args.waivers)
    if sum(kind == "waived" for kind, _ in waivers.values()) > 2:
        sys.exit("mutants: more than two waivers")
    unknown = sorted(test for test in {row["test"] for row in rows} if recipe_of(test) is None)
    if unknown:
        sys.exit("mutants: no recipe for " + " ".join(unknown))

    # Place every row before anything is built. A row whose old text is gone
    # or no longer unique stops the run, and the table is fixed by hand.
    lines = {}
    lost = []
    for row in rows:
        number, reason = locate(root, row)
        if number is None:
            lost.append(f"{row['id']} {row['file']}:{row['line']}: {reason}")
        else:
            lines[row["id"]] = number
            if number != int(row["line"]):
                print(f"MOVED {row['id']} {row['file']}:{row['line']} is now line {number}",
                      flush=True)
    if lost:
        for text in lost:
            print(f"LOST  {text}", flush=True)
        sys.exit(f"mutants: {len(lost)} rows cannot be placed, so no mutant is run")

    status = 0
    total_cpu = 0.0
    start = time.time()
    with multiprocessing.Pool(args.jobs) as pool:
        tests = sorted({row["test"] for row in rows})
        for test, failed, cpu in pool.imap_unordered(
                baseline, [(root, base, test, args.limit) for test in tests]):
            total_cpu += cpu
            print(f"BASE  {test:12} {'PASS' if failed is None else 'FAIL ' + failed} "
                  f"cpu {cpu:.0f} s", flush=True)
            if failed is not None:
                status = 1
        if status:
            sys.exit("mutants: an unmutated testbench fails, so no mutant can be judged")

        results = []
        jobs = [(root, base, row, lines[row["id"]], args.limit) for row in rows]
        for row, verdict, detail, cpu, wall in pool.imap_unordered(mutate, jobs):
            total_cpu += cpu
            results.append((row["id"], verdict, detail))
            note = ""
            if verdict == "SURVIVED" and row["id"] in waivers:
                note = " [{}: {}]".format(*waivers[row["id"]])
            elif verdict != "KILLED":
                status = 1
            print(f"{verdict:11} {row['id']} {row['file']}:{row['line']} {row['operator']:16} "
                  f"{row['test']:11} {detail}{note} cpu {cpu:.0f} s wall {wall:.0f} s",
                  flush=True)

    with open(base / "results.txt", "w") as out:
        for ident, verdict, detail in sorted(results):
            out.write(f"{ident}\t{verdict}\t{detail}\n")
    killed = sum(verdict == "KILLED" for _, verdict, _ in results)
    print(f"mutants: {killed} of {len(results)} killed, cpu {total_cpu / 60:.1f} min, "
          f"wall {(time.time() - start) / 60:.1f} min")
    print("mutants: " + ("PASS" if status == 0 else "FAIL"))
    return status


if __name__ == "__main__":
    sys.exit(main())
