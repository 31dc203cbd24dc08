#!/usr/bin/env python3
"""Apply each mutant of the table to its own copy of the repository and run its test."""

import argparse
import concurrent.futures
import os
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

# The unit simulations take seconds and their C++ compile dominates, so we build the
# copies without compiler optimization, the top-level harness too. The test and its
# options are unchanged.
MAKE_OVERRIDES = ["OPT_FAST=-O0", "OPT_SLOW=-O0", "OPT_GLOBAL=-O0", "TB_CXX_OPT=-O0",
                  "TB_CXX_OPT_SLOW=-O0"]


def read_table(path):
    rows = []
    for line in Path(path).read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if fields[0] == "id":
            continue
        if len(fields) != 8:
            sys.exit(f"FAIL mutants: cannot parse table line: {line}")
        keys = ["id", "file", "line", "old", "new", "class", "operator", "test"]
        rows.append(dict(zip(keys, fields)))
    return rows


def copy_tree(source, destination):
    if destination.exists():
        shutil.rmtree(destination)
    listing = subprocess.run(["git", "-C", str(source), "ls-files", "-z"],
                             capture_output=True, text=True, check=True).stdout
    for name in filter(None, listing.split("\0")):
        origin = source / name
        if origin.is_file():
            target = destination / name
            target.parent.mkdir(parents=True, exist_ok=True)
            shutil.copy2(origin, target)


def apply_mutant(copy, row):
    """Replace the row's old line by its new line, and say where, or why not."""
    path = copy / row["file"]
    if not path.is_file():
        return None, f"{row['file']} is gone"
    lines = path.read_text().split("\n")
    matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if len(matches) != 1:
        return None, f"old text found {len(matches)} times in {row['file']}"
    index = matches[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    path.write_text("\n".join(lines))
    return index + 1, None


def build_finished(copy, log_text):
    """The build finished if make went on to start a program from the build folder."""
    for line in log_text.splitlines():
        tokens = line.split()
        if len(tokens) >= 3 and tokens[0].endswith("vvp") and (copy / tokens[2]).is_file():
            return True
        if tokens and tokens[0].startswith("build/"):
            program = copy / tokens[0]
            if program.is_file() and os.access(program, os.X_OK):
                return True
    return False


def run_test(copy, test, timeout):
    # make test runs us with TB_PREBUILT=1, which make exports, and the copy must build
    # its own harness
    environment = {key: value for key, value in os.environ.items()
                   if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES",
                                  "TB_PREBUILT")}
    # Every copy sits at the same depth in the work folder, so paths relative to it are
    # the same in all of them and the compiler cache serves one copy from another.
    environment["CCACHE_BASEDIR"] = str(copy.parent)
    command = ["make", "--no-print-directory", "BUILD_DIR=build", *MAKE_OVERRIDES, f"test-{test}"]
    log_path = copy / "mutant.log"
    with open(log_path, "w") as log:
        process = subprocess.Popen(command, cwd=copy, stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, env=environment,
                                   start_new_session=True)
        try:
            status = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            status = None
    return status, log_path.read_text(errors="replace")


def verdict(copy, status, log_text):
    if status is None:
        return "not-run", "wall-clock time-out"
    lines = log_text.splitlines()
    passed = status == 0 and any(line.startswith("PASS") for line in lines) and \
        not any(line.startswith("FAIL") for line in lines)
    if passed:
        return "survived", "test passed"
    if not build_finished(copy, log_text):
        return "not-run", "build error"
    return "killed", f"test failed, exit status {status}"


def run_one(repository, work, row, timeout):
    start = time.monotonic()
    name = row["id"] if row["id"] != "baseline" else f"baseline-{row['test']}"
    copy = work / name
    copy_tree(repository, copy)
    where = None
    if row["id"] != "baseline":
        where, problem = apply_mutant(copy, row)
        if problem:
            return row, "not-run", problem, where, 0
    status, log_text = run_test(copy, row["test"], timeout)
    outcome, reason = verdict(copy, status, log_text)
    (work / f"{name}.log").write_text(log_text)
    shutil.rmtree(copy / "build", ignore_errors=True)
    return row, outcome, reason, where, round(time.monotonic() - start)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="*", help="mutant ids to run, all rows if none")
    parser.add_argument("--table", default="dv/mutants.tsv")
    parser.add_argument("--work", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=600, help="wall-clock seconds per run")
    args = parser.parse_args()

    repository = Path(subprocess.run(["git", "rev-parse", "--show-toplevel"], capture_output=True,
                                     text=True, check=True).stdout.strip())
    rows = read_table(repository / args.table)
    known = {row["id"] for row in rows}
    missing = [name for name in args.ids if name not in known]
    if missing:
        sys.exit(f"FAIL mutants: no row for {' '.join(missing)}")
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    work = (repository / args.work).resolve()
    work.mkdir(parents=True, exist_ok=True)

    # A kill means something only where the unmutated copy passes the same test
    tests = sorted({row["test"] for row in rows})
    jobs = [dict(id="baseline", test=test) for test in tests] + rows
    baseline = {}
    results = {}
    started = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = []
        for job in jobs:
            futures.append(pool.submit(run_one, repository, work, job, args.timeout))
        for future in concurrent.futures.as_completed(futures):
            row, outcome, reason, where, seconds = future.result()
            if row["id"] == "baseline":
                baseline[row["test"]] = outcome == "survived"
                state = "passes" if baseline[row["test"]] else f"does not pass ({reason})"
                print(f"baseline {row['test']} {state} ({seconds} s)", flush=True)
            else:
                results[row["id"]] = (row, outcome, reason, where, seconds)

    passed = failed = 0
    for row in rows:
        row, outcome, reason, where, seconds = results[row["id"]]
        if not baseline[row["test"]]:
            outcome, reason = "not-run", f"unmutated {row['test']} does not pass"
        moved = f", now line {where}" if where and str(where) != row["line"] else ""
        text = (f"{row['id']} {outcome} {row['class']} {row['file']}:{row['line']}{moved} "
                f"{row['test']}: {reason} ({seconds} s)")
        if outcome == "killed":
            print("PASS " + text)
            passed += 1
        else:
            print("FAIL " + text)
            failed += 1
    print(f"wall time {round(time.monotonic() - started)} s with {args.jobs} jobs")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
