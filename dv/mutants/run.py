#!/usr/bin/env python3
# Mutant runner

import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys

sys.dont_write_bytecode = True
import mutant_table

ROOT = pathlib.Path(__file__).resolve().parents[2]
COPIED = ("Makefile", "tools", "rtl", "dv", "sw")
CYCLE_LIMIT = 2000000
WALL_LIMIT = 1800

# A kill needs the testbench's own failure report, or a failed assertion, in the log
TB_REPORT = re.compile(r"^\[[\w-]+\] FAIL:|^tb\w*: |^\[[\w-]+\] cycle \d+: ERROR:|%Error: \S+: Assertion failed",
                       re.M)


def say(message):
    print(f"mutants: {message}", flush=True)


def make(tree, target, log):
    environment = {k: v for k, v in os.environ.items() if not k.startswith("MAKE") and k != "MFLAGS"}
    environment["EHN_TB_CYCLE_LIMIT"] = str(CYCLE_LIMIT)

    # Run top-level tests in the simulator's harness, which needs no coverage and builds faster. Its
    # C++ files are the same in every copy, so the compiler cache serves them after the first build,
    # with paths taken relative to each copy.
    environment["TOP_HARNESS"] = "sim"
    if shutil.which("ccache"):
        environment["OBJCACHE"] = "ccache"
        environment.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
        environment["CCACHE_BASEDIR"] = str(tree.parent.parent)
    with open(log, "w") as out:
        process = subprocess.Popen(["make", "--no-print-directory", target], cwd=tree, stdout=out,
                                   stderr=subprocess.STDOUT, env=environment, start_new_session=True)
        try:
            return process.wait(timeout=WALL_LIMIT)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def copy(tree):
    shutil.rmtree(tree, ignore_errors=True)
    tree.mkdir(parents=True)
    for name in COPIED:
        if (ROOT / name).is_dir():
            shutil.copytree(ROOT / name, tree / name)
        else:
            shutil.copy2(ROOT / name, tree / name)


# Apply the row to its file in the copy
def apply(row, tree):
    path = tree / row["file"]
    text = mutant_table.mutate(row, path.read_text())
    if text in ("gone", "no-build"):
        return text
    path.write_text(text)
    return None


def run_test(tree, test, folder):
    if test.startswith("test-top-") and make(tree, "tb-top", folder / "build.log") != 0:
        return "no-build"
    code = make(tree, test, folder / "test.log")
    if code is None:
        return "timeout"
    if code == 0:
        return "survived"
    return "killed" if TB_REPORT.search((folder / "test.log").read_text(errors="replace")) else "error"


# Build the harness in an unchanged copy at the same depth as the mutant copies
def warm_cache(out):
    tree = out / "unchanged" / "tree"
    copy(tree)
    ok = make(tree, "tb-top", out / "unchanged" / "build.log") == 0
    say(f"unchanged copy: harness {'built' if ok else 'failed to build'}")
    if ok:
        shutil.rmtree(tree)
    return ok


def mutate(row, out):
    folder = out / row["id"]
    tree = folder / "tree"
    copy(tree)
    verdict = apply(row, tree)

    # Elaborate the changed design before running a unit test. The top-level harness build elaborates it
    # anyway, and its failure is a no-build too.
    if verdict is None and not row["test"].startswith("test-top-"):
        command = ["slang", "--quiet", "-f", "rtl/ehn_top.f", "--top", "ehn_top"]
        with open(folder / "elab.log", "w") as log:
            if subprocess.run(command, cwd=tree, stdout=log, stderr=subprocess.STDOUT).returncode != 0:
                verdict = "no-build"
    if verdict is None:
        verdict = run_test(tree, row["test"], folder)
    if verdict == "killed":
        shutil.rmtree(tree)
    say(f"{row['id']} {row['unit']} {row['test']}: {verdict}")
    return verdict


def main():
    parser = argparse.ArgumentParser(description="apply each mutant to a copy and run its test")
    parser.add_argument("--table", default=str(ROOT / "dv/mutants/table.tsv"))
    parser.add_argument("--units", default="", help="run only the rows of these units")
    parser.add_argument("--ids", default="", help="run only these rows, separated by commas")
    parser.add_argument("--out", default=str(ROOT / "build/mutants"))
    parser.add_argument("--jobs", type=int, default=2, choices=(1, 2))
    parser.add_argument("--record", action="store_true", help="write the verdicts into the status column")
    parser.add_argument("--no-baseline", action="store_true",
                        help="skip the run of each test on an unchanged copy, as make has passed them already")
    args = parser.parse_args()

    # Pick the rows
    header, rows = mutant_table.read(args.table)
    units = args.units.split()
    ids = [name for name in args.ids.split(",") if name]
    chosen = [row for row in rows if row["status"] in mutant_table.RUNNABLE
              and (not units or row["unit"] in units) and (not ids or row["id"] in ids)]
    if not chosen:
        say("no runnable row matches")
        return 2
    out = pathlib.Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)

    # Check that each test passes on an unchanged copy
    if args.no_baseline:
        say("baseline: each test passed in this tree before the run")
    else:
        baseline = out / "baseline"
        copy(baseline / "tree")
        for test in sorted({row["test"] for row in chosen}):
            verdict = run_test(baseline / "tree", test, baseline)
            say(f"baseline {test}: {'passes' if verdict == 'survived' else verdict}")
            if verdict != "survived":
                return 2

    # Run the mutants. An unchanged copy builds the top-level harness first, so that the compiler cache
    # holds every file that a mutant leaves untouched. The rows with unit tests run meanwhile.
    top_level = [row for row in chosen if row["test"].startswith("test-top-")]
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        warm = pool.submit(warm_cache, out) if top_level and args.no_baseline else None
        futures = {row["id"]: pool.submit(mutate, row, out) for row in chosen if row not in top_level}
        if warm and not warm.result():
            say("the unchanged copy did not build its harness")
            return 2
        futures.update({row["id"]: pool.submit(mutate, row, out) for row in top_level})
        verdicts = [futures[row["id"]].result() for row in chosen]
    lines = [f"{row['id']}\t{row['unit']}\t{row['test']}\t{verdict}" for row, verdict in zip(chosen, verdicts)]
    (out / "results.tsv").write_text("\n".join(lines) + "\n")
    say(f"{verdicts.count('killed')} of {len(chosen)} killed, results in {out / 'results.tsv'}")

    if args.record:
        for row, verdict in zip(chosen, verdicts):
            row["status"] = verdict if verdict in mutant_table.STATUSES else "survived"
        mutant_table.write(args.table, header, rows)
    return 0 if all(verdict == "killed" for verdict in verdicts) else 1


if __name__ == "__main__":
    sys.exit(main())
