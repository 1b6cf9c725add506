#!/usr/bin/env python3
# Mutant runner

import argparse
import concurrent.futures
import difflib
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

# Keep bytecode out of the source tree
sys.dont_write_bytecode = True

import mutant_table

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[1]
COPIED = ("Makefile", "tools", "rtl", "dv", "sw")
REQUIRED = ("Makefile", "rtl", "dv")
MAX_JOBS = 2

# A mutant may take this many times its baseline run, and never less than
# the floor, before it is stopped as timed out
LIMIT_FACTOR = 4
LIMIT_FLOOR = 120
BASELINE_LIMIT = 3600

RESULT_COLUMNS = ["id", "unit", "file", "kind", "operator", "test", "verdict", "seconds", "detail"]
VERDICTS = ("killed", "survived", "timeout", "no-build", "gone", "waived", "equivalent", "error")

print_lock = threading.Lock()


def say(message):
    with print_lock:
        print(f"mutants: {message}", flush=True)


def fail(message):
    print(f"mutants: {message}", file=sys.stderr, flush=True)
    sys.exit(2)


def clean_environment():
    # Keep the parent make's jobserver and options out of the copies
    environment = dict(os.environ)
    for name in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES"):
        environment.pop(name, None)
    return environment


def copy_tree(root, tree):
    if tree.exists():
        shutil.rmtree(tree)
    tree.mkdir(parents=True)
    for name in COPIED:
        source = root / name
        if not source.exists():
            if name in REQUIRED:
                raise RuntimeError(f"{source} is missing")
            continue
        if source.is_dir():
            shutil.copytree(source, tree / name, ignore=skip_in_copy(root))
        else:
            shutil.copy2(source, tree / name)


def skip_in_copy(root):
    mutants = (root / "dv" / "mutants").resolve()

    def ignore(folder, names):
        skipped = {"__pycache__"}
        if pathlib.Path(folder).resolve() == mutants.parent:
            skipped.add(mutants.name)
        return [name for name in names if name in skipped]

    return ignore


def apply(tree, row, diff_path):
    """Change the row's line in the copy; return None or the reason it can't."""
    path = tree / row["file"]
    if not path.is_file():
        return "gone", f"{row['file']} is missing"
    lines = path.read_text().splitlines(keepends=True)
    matches = [index for index, line in enumerate(lines) if line.strip() == row["old"]]
    if not matches:
        return "gone", "line not found"
    if len(matches) > 1:
        return "no-build", f"line found {len(matches)} times"

    index = matches[0]
    line = lines[index]
    indent = line[: len(line) - len(line.lstrip())]
    ending = line[len(line.rstrip("\r\n")) :]
    changed = list(lines)
    changed[index] = indent + row["new"] + ending
    path.write_text("".join(changed))

    diff = difflib.unified_diff(lines, changed, f"a/{row['file']}", f"b/{row['file']}")
    diff_path.write_text("".join(diff))
    return None


def module_of(path):
    match = re.search(r"^\s*module\s+(\w+)", path.read_text(), re.M)
    return match.group(1) if match else None


def rtl_sources(tree):
    sources = sorted((tree / "rtl").glob("*.sv"))
    packages = [path for path in sources if path.stem.endswith("_pkg")]
    packages.sort(key=lambda path: path.name != "ehn_pkg.sv")
    return [path.relative_to(tree).as_posix() for path in packages] + [
        path.relative_to(tree).as_posix() for path in sources if path not in packages
    ]


def build_check(tree, module, log_path):
    # Elaborate the changed module alone with the lint front end
    command = [os.environ.get("SLANG", "slang"), "--quiet", *rtl_sources(tree), "--top", module]
    with open(log_path, "w") as log:
        log.write(" ".join(command) + "\n")
        log.flush()
        result = subprocess.run(command, cwd=tree, stdout=log, stderr=subprocess.STDOUT)
    return result.returncode == 0


def run_target(tree, target, limit, log_path):
    """Run one make target in the copy; return (exit code or None, seconds)."""
    start = time.monotonic()
    with open(log_path, "w") as log:
        process = subprocess.Popen(
            ["make", "--no-print-directory", target],
            cwd=tree,
            env=clean_environment(),
            stdin=subprocess.DEVNULL,
            stdout=log,
            stderr=subprocess.STDOUT,
            start_new_session=True,
        )
        try:
            code = process.wait(timeout=limit)
        except subprocess.TimeoutExpired:
            stop(process)
            code = None
    return code, time.monotonic() - start


def stop(process):
    # End the make run and every job it started, which share its session
    for signal_number, grace in ((signal.SIGTERM, 10), (signal.SIGKILL, 10)):
        try:
            os.killpg(process.pid, signal_number)
        except ProcessLookupError:
            return
        try:
            process.wait(timeout=grace)
            return
        except subprocess.TimeoutExpired:
            continue


def last_words(log_path):
    # Prefer the first line that reports a failure, else the last line
    lines = [line.strip() for line in log_path.read_text(errors="replace").splitlines()]
    lines = [line for line in lines if line and not line.startswith("make:")]
    for pattern in (r"\b(ERROR|FATAL|FAIL|FAILED)\b", r"(?i)\b(error|fail|failed|watchdog)\b"):
        for line in lines:
            if re.search(pattern, line):
                return line[:160]
    return lines[-1][:160] if lines else ""


class Runner:
    def __init__(self, root, out, limit, keep):
        self.root = root
        self.out = out
        self.limit = limit
        self.keep = keep
        self.limits = {}

    def baseline(self, rows):
        """Run each test and build check on an unchanged copy; return failures."""
        folder = self.out / "baseline"
        tree = folder / "tree"
        say(f"baseline: copying the repository to {tree}")
        copy_tree(self.root, tree)
        failures = []

        # Check that each module to be changed elaborates as it is
        present = [row for row in rows if (self.root / row["file"]).is_file()]
        modules = sorted({module_of(self.root / row["file"]) or "" for row in present})
        for module in modules:
            if not module:
                failures.append("a row names a file with no module")
                continue
            if not build_check(tree, module, folder / f"build-{module}.log"):
                failures.append(f"{module} does not elaborate unchanged, see {folder}/build-{module}.log")
            else:
                say(f"baseline: {module} elaborates")

        # Check that each test passes unchanged, and time it
        for target in sorted({row["test"] for row in rows}):
            log_path = folder / f"{target}.log"
            say(f"baseline: running {target}")
            code, seconds = run_target(tree, target, BASELINE_LIMIT, log_path)
            if code != 0:
                failures.append(f"{target} fails unchanged, see {log_path}")
                continue
            self.limits[target] = self.limit or max(LIMIT_FLOOR, LIMIT_FACTOR * seconds)
            say(f"baseline: {target} passed in {seconds:.1f} s, limit {self.limits[target]:.0f} s")
        return failures

    def run(self, row):
        folder = self.out / row["id"]
        tree = folder / "tree"
        if folder.exists():
            shutil.rmtree(folder)
        folder.mkdir(parents=True)
        copy_tree(self.root, tree)

        # Apply the fault
        refused = apply(tree, row, folder / "mutant.diff")
        if refused:
            return refused[0], 0.0, refused[1]

        # Build check, so a compile error is never taken for a kill
        module = module_of(tree / row["file"])
        if not module or not build_check(tree, module, folder / "build.log"):
            return "no-build", 0.0, last_words(folder / "build.log")

        # Run the row's test
        limit = self.limits[row["test"]]
        code, seconds = run_target(tree, row["test"], limit, folder / "test.log")
        if code is None:
            verdict, detail = "timeout", f"stopped after {limit:.0f} s"
        elif code == 0:
            verdict, detail = "survived", ""
        else:
            verdict, detail = "killed", last_words(folder / "test.log")
        if verdict == "killed" and not self.keep:
            shutil.rmtree(tree)
        return verdict, seconds, detail


def select(rows, units, ids):
    if ids:
        known = {row["id"] for row in rows}
        missing = sorted(set(ids) - known)
        if missing:
            fail(f"no rows with ids {' '.join(missing)}")
        rows = [row for row in rows if row["id"] in ids]
    if units:
        present = {row["unit"] for row in rows}
        missing = sorted(set(units) - present)
        if missing:
            fail(f"the table has no rows for units {' '.join(missing)}")
        rows = [row for row in rows if row["unit"] in units]
    return rows


def write_results(out, results):
    lines = ["\t".join(RESULT_COLUMNS)]
    for result in results:
        lines.append("\t".join(str(result[column]) for column in RESULT_COLUMNS))
    (out / "results.tsv").write_text("\n".join(lines) + "\n")


def summarize(out, results):
    counts = {verdict: 0 for verdict in VERDICTS}
    for result in results:
        counts[result["verdict"]] += 1
    ran = counts["killed"] + counts["survived"] + counts["timeout"]
    lines = [
        f"{ran} run: {counts['killed']} killed, {counts['survived']} survived,"
        f" {counts['timeout']} timed out",
        f"{counts['no-build']} no-build, {counts['gone']} gone, {counts['waived']} waived,"
        f" {counts['equivalent']} equivalent, {counts['error']} not run for a baseline error",
    ]
    for result in results:
        if result["verdict"] in ("survived", "timeout", "no-build", "gone", "error"):
            lines.append(
                f"{result['verdict']}: {result['id']} {result['file']} ({result['test']}) {result['detail']}".rstrip()
            )
    (out / "summary.txt").write_text("\n".join(lines) + "\n")
    for line in lines:
        say(line)
    return counts


def mark(table, rows, results):
    # Record rows that leave the table; every other status is set by hand
    verdicts = {result["id"]: result["verdict"] for result in results}
    changed = 0
    for row in rows:
        verdict = verdicts.get(row["id"])
        if row["status"] == "open" and verdict in ("gone", "no-build"):
            row["status"] = verdict
            changed += 1
            say(f"{row['id']}: marked {verdict} in {table}")
    if changed:
        mutant_table.write(table, rows)


def main():
    parser = argparse.ArgumentParser(description="Run mutants from the mutant table on copies.")
    parser.add_argument("--table", default=str(HERE / "table.tsv"), help="mutant table")
    parser.add_argument("--root", default=str(ROOT), help="repository root")
    parser.add_argument("--out", default=str(ROOT / "build" / "mutants"), help="build folder")
    parser.add_argument("--units", default="", help="run only the rows of these units")
    parser.add_argument("--ids", default="", help="run only these rows")
    parser.add_argument("--jobs", type=int, default=1, help=f"mutants run at once, at most {MAX_JOBS}")
    parser.add_argument("--timeout", type=float, default=0, help="wall-clock limit of one run in seconds")
    parser.add_argument("--keep", action="store_true", help="keep the copies of killed mutants")
    parser.add_argument("--mark", action="store_true", help="mark gone and no-build rows in the table")
    args = parser.parse_args()

    root = pathlib.Path(args.root).resolve()
    out = pathlib.Path(args.out).resolve()
    table = pathlib.Path(args.table)
    jobs = max(1, min(args.jobs, MAX_JOBS))
    if jobs != args.jobs:
        say(f"running {jobs} at once, not {args.jobs}")
    units = args.units.replace(",", " ").split()
    ids = args.ids.replace(",", " ").split()

    try:
        rows = mutant_table.read(table)
    except mutant_table.TableError as error:
        fail(str(error))
    chosen = select(rows, units, ids)
    if not chosen:
        fail("no rows selected")
    out.mkdir(parents=True, exist_ok=True)
    say(f"{len(chosen)} rows from {table}" + (f", units {' '.join(units)}" if units else ""))

    # Rows that are not run
    results = []
    runnable = []
    for row in chosen:
        if row["status"] in mutant_table.RUNNABLE:
            runnable.append(row)
            continue
        results.append(result_of(row, row["status"], 0.0, row["note"]))
        say(f"{row['id']}: {row['status']}, not run")

    # Baseline on an unchanged copy
    runner = Runner(root, out, args.timeout, args.keep)
    failures = runner.baseline(runnable) if runnable else []
    for failure in failures:
        say(f"baseline: {failure}")
    blocked = {row["id"] for row in runnable if row["test"] not in runner.limits}
    if failures:
        blocked = {row["id"] for row in runnable}
    for row in runnable:
        if row["id"] in blocked:
            results.append(result_of(row, "error", 0.0, "baseline failed"))

    # Run the mutants
    todo = [row for row in runnable if row["id"] not in blocked]
    done = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {pool.submit(runner.run, row): row for row in todo}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            try:
                verdict, seconds, detail = future.result()
            except Exception as error:
                verdict, seconds, detail = "error", 0.0, str(error)
            done += 1
            results.append(result_of(row, verdict, seconds, detail))
            say(
                f"[{done}/{len(todo)}] {row['id']} {row['unit']} {row['file']} {row['operator']}"
                f" on {row['test']}: {verdict} ({seconds:.1f} s)"
            )

    # Report
    order = {row["id"]: index for index, row in enumerate(chosen)}
    results.sort(key=lambda result: order[result["id"]])
    write_results(out, results)
    counts = summarize(out, results)
    say(f"results in {out / 'results.tsv'}")
    if args.mark:
        mark(table, rows, results)

    if counts["error"]:
        sys.exit(2)
    if counts["survived"] or counts["timeout"]:
        say("a mutant survived: add a test that kills it, prove it equivalent, or waive it")
        sys.exit(1)


def result_of(row, verdict, seconds, detail):
    return {
        "id": row["id"],
        "unit": row["unit"],
        "file": row["file"],
        "kind": row["kind"],
        "operator": row["operator"],
        "test": row["test"],
        "verdict": verdict,
        "seconds": f"{seconds:.1f}",
        "detail": detail.replace("\t", " "),
    }


if __name__ == "__main__":
    main()
