#!/usr/bin/env python3
"""Run the mutants of table.csv, each in its own copy of the tracked tree.

A mutant is killed when its test fails. A mutant that does not build, runs
past the time limit, whose line is gone, or whose test fails on the unmutated
tree could not run, and fails the run like a survivor that is not waived.
"""

import argparse
import concurrent.futures
import csv
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import time

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parent.parent
TABLE = HERE / "table.csv"
BUILD = ROOT / "build" / "mutants"
RESULTS = BUILD / "results.txt"
MAX_WAIVERS = 2
MIN_TIMEOUT_S = 120
TIMEOUT_FACTOR = 10
PROOF_TIMEOUT_S = 3600
PROOF_JOBS = 4
PASSING = ("PASS", "XPASS")
FAILING = ("FAIL", "XFAIL")


def tracked_files():
    result = subprocess.run(["git", "ls-files", "-z"], cwd=ROOT, capture_output=True, check=True)
    return [name for name in result.stdout.decode().split("\0") if name]


def copy_tree(files, dest):
    if dest.exists():
        shutil.rmtree(dest)
    for name in files:
        source = ROOT / name
        if not source.is_file():
            continue
        target = dest / name
        target.parent.mkdir(parents=True, exist_ok=True)
        shutil.copy2(source, target)


def test_build(test):
    """File list and top module that the test compiles."""
    kind, name = test.split(".", 1)
    if kind == "unit":
        return pathlib.Path("dv/unit") / name / "sim.f", f"tb_{name}"
    if kind == "top":
        return pathlib.Path("dv/tb/sim.f"), "tb_top"
    if kind == "dsa":
        return pathlib.Path("dv/tb_dsa/sim.f"), "tb_dsa_top"
    raise ValueError(f"unknown test {test}")


def listed(tree, filelist, path):
    """Whether the test's file list, or a list it includes, names path."""
    pending = [tree / filelist]
    seen = set()
    while pending:
        current = pending.pop()
        if current in seen or not current.exists():
            continue
        seen.add(current)
        for line in current.read_text().splitlines():
            entry = line.split("//", 1)[0].strip()
            if entry.startswith("-f ") or entry.startswith("-F "):
                pending.append(tree / entry[3:].strip())
            elif entry == path:
                return True
    return False


def run_group(command, cwd, timeout):
    """Run a command in its own process group: (return code or None on time-out, output)."""
    process = subprocess.Popen(command, cwd=cwd, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, start_new_session=True)
    try:
        output, _ = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        output, _ = process.communicate()
        return None, output
    return process.returncode, output


def run_test(tree, test, timeout):
    """Run one test in tree: (verdict, seconds, output)."""
    command = [sys.executable, "dv/run_tests.py", "--jobs", "1", "--only",
               "^" + re.escape(test) + "$"]
    started = time.time()
    returncode, output = run_group(command, tree, timeout)
    seconds = time.time() - started
    if returncode is None:
        return "time-out", seconds, output
    match = re.search(r"^(PASS|FAIL|XFAIL|XPASS)\s+" + re.escape(test) + r"\s", output,
                      re.MULTILINE)
    if not match:
        return "error", seconds, output
    return match.group(1), seconds, output


def build_check(tree, test):
    filelist, top = test_build(test)
    result = subprocess.run(["slang", "-f", str(filelist), "--top", top, "-q"], cwd=tree,
                            capture_output=True, text=True)
    return result.returncode == 0, result.stdout + result.stderr


def locate(lines, row):
    """Line index holding the row's old text, and a note when it moved."""
    number = int(row["line"])
    old = row["old"]
    if 0 < number <= len(lines) and lines[number - 1].strip() == old:
        return number - 1, ""
    matches = [i for i, text in enumerate(lines) if text.strip() == old]
    if len(matches) == 1:
        return matches[0], f"moved to line {matches[0] + 1}"
    return None, "line gone" if not matches else f"old text on {len(matches)} lines"


def prove_equivalent(row, tree, baseline):
    """Run the row's eqy proof, original (gold) against mutant (gate): (proved, note)."""
    config = ROOT / row["equivalence"]
    if not config.is_file():
        return False, f"missing proof {row['equivalence']}"
    work = tree / "equivalence"
    if work.exists():
        shutil.rmtree(work)
    work.mkdir()
    (work / "gold").symlink_to(baseline.resolve())
    (work / "gate").symlink_to(tree.resolve())
    started = time.time()
    command = ["eqy", "-j", str(PROOF_JOBS), "-f", str(config), "-d", "proof"]
    returncode, output = run_group(command, work, PROOF_TIMEOUT_S)
    (work / "eqy.log").write_text(output)
    seconds = time.time() - started
    if returncode is None:
        return False, f"proof over {PROOF_TIMEOUT_S} s, see equivalence/eqy.log"
    if returncode != 0:
        return False, f"proof failed (rc {returncode}), see equivalence/eqy.log"
    return True, f"proved by eqy in {seconds:.0f} s"


def run_mutant(row, files, baseline, limits):
    ident = row["id"]
    tree = BUILD / ident
    test = row["test"]
    started = time.time()
    if test not in limits:
        return "no baseline", 0.0, f"{test} fails on the unmutated tree"
    copy_tree(files, tree)
    path = tree / row["file"]
    if not path.exists():
        return "stale", 0.0, "file gone"
    lines = path.read_text().splitlines(keepends=True)
    index, note = locate(lines, row)
    if index is None:
        return "stale", 0.0, note
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    path.write_text("".join(lines))

    filelist, _ = test_build(test)
    if not listed(tree, filelist, row["file"]):
        return "no build", 0.0, f"{row['file']} not in {filelist}"
    built, log = build_check(tree, test)
    (tree / "build_check.log").write_text(log)
    if not built:
        return "no build", time.time() - started, "see build_check.log"

    verdict, seconds, output = run_test(tree, test, limits[test])
    (tree / "test.log").write_text(output)
    seconds = time.time() - started
    if verdict in FAILING:
        return "killed", seconds, note
    if verdict == "time-out":
        return "time-out", seconds, f"over {limits[test]:.0f} s"
    if verdict not in PASSING:
        return "error", seconds, "no verdict from the test runner"
    if row["equivalence"]:
        proved, proof_note = prove_equivalent(row, tree, baseline)
        return ("equivalent" if proved else "survived"), time.time() - started, proof_note
    if row["waiver"]:
        return "waived", seconds, "reason in table.csv"
    return "survived", seconds, note


def baseline_limits(tests, baseline, jobs):
    """Run each test on the unmutated copy; the time limit of the passing ones."""
    limits = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {pool.submit(run_test, baseline, test, None): test for test in tests}
        for future in concurrent.futures.as_completed(futures):
            test = futures[future]
            verdict, seconds, output = future.result()
            (baseline / f"{test}.log").write_text(output)
            print(f"baseline {test}: {verdict} ({seconds:.0f} s)", flush=True)
            if verdict == "PASS":
                limits[test] = max(MIN_TIMEOUT_S, TIMEOUT_FACTOR * seconds)
    return limits


def read_table(path):
    with path.open() as handle:
        return list(csv.DictReader(handle))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", default="", help="units whose rows run, separated by spaces")
    parser.add_argument("--ids", default="", help="rows to run, separated by spaces")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    options = parser.parse_args()

    rows = read_table(TABLE)
    # each block has its own 30 rows and its own two waivers at most
    waivers = {}
    for row in rows:
        if row["waiver"]:
            block = "ML-DSA" if row["unit"].startswith("dsa_") else "ML-KEM"
            waivers.setdefault(block, []).append(row["id"])
    over = {block: ids for block, ids in waivers.items() if len(ids) > MAX_WAIVERS}
    units = set(options.units.split())
    ids = set(options.ids.split())
    known_units = {r["unit"] for r in rows}
    if units - known_units:
        print(f"no rows for units: {' '.join(sorted(units - known_units))}")
        return 1
    selected = [r for r in rows if (not units or r["unit"] in units)
                and (not ids or r["id"] in ids)]
    if not selected:
        print("no mutant selected")
        return 1

    started = time.time()
    BUILD.mkdir(parents=True, exist_ok=True)
    files = tracked_files()
    baseline = BUILD / "baseline"
    copy_tree(files, baseline)
    limits = baseline_limits(sorted({r["test"] for r in selected}), baseline, options.jobs)

    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        futures = {pool.submit(run_mutant, r, files, baseline, limits): r for r in selected}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            try:
                results[row["id"]] = future.result()
            except Exception as error:  # a crash of the runner is a mutant that could not run
                results[row["id"]] = ("error", 0.0, str(error))
            verdict, seconds, _ = results[row["id"]]
            print(f"{row['id']} {verdict} ({seconds:.0f} s)", flush=True)

    report = ["id   unit      class     verdict      s  where / note",
              "---- --------- --------- ---------- ---- ------------------------------"]
    for row in selected:
        verdict, seconds, note = results[row["id"]]
        where = f"{row['file']}:{row['line']} {row['test']}"
        report.append(f"{row['id']:4} {row['unit']:9} {row['class']:9} {verdict:10} "
                      f"{seconds:4.0f} {where}{'  ' + note if note else ''}")
    counts = {}
    for verdict, _, _ in results.values():
        counts[verdict] = counts.get(verdict, 0) + 1
    summary = ", ".join(f"{count} {verdict}" for verdict, count in sorted(counts.items()))
    report.append("")
    report.append(f"{len(selected)} mutants: {summary} in {time.time() - started:.0f} s")
    failures = [i for i, (v, _, _) in results.items() if v not in ("killed", "equivalent",
                                                                   "waived")]
    for block, ids in sorted(over.items()):
        report.append(f"{len(ids)} waivers in the {block} rows, at most {MAX_WAIVERS} allowed")
    if failures:
        report.append(f"not killed, proved or waived: {' '.join(sorted(failures))}")
    text = "\n".join(report) + "\n"
    RESULTS.write_text(text)
    print(text, end="")
    return 1 if failures or over else 0


if __name__ == "__main__":
    sys.exit(main())
