#!/usr/bin/env python3
"""Run the unit and top-level testbenches and the model's own tests.

Each testbench is one test. A test passes when its simulation exits 0 and
prints a line containing PASS. Tests named in the known-issues list are run
too; their failure is reported but does not fail the run.
"""

import argparse
import concurrent.futures
import os
import pathlib
import re
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
BUILD = ROOT / "build" / "test"
KNOWN = ROOT / "doc" / "known_issues.rst"
SIM = ROOT / "tools" / "sim"
TIMEOUT_S = 1200
PERF_TIMEOUT_S = 4 * 3600


def known_failures():
    names = set()
    if KNOWN.exists():
        for line in KNOWN.read_text().splitlines():
            match = re.match(r"^- ``test:([\w.\-]+)``", line)
            if match:
                names.add(match.group(1))
    return names


def unit_tests():
    tests = []
    for filelist in sorted((ROOT / "dv" / "unit").glob("*/sim.f")):
        unit = filelist.parent.name
        tests.append({"name": f"unit.{unit}", "kind": "sim", "dir": filelist.parent,
                      "filelist": filelist, "top": f"tb_{unit}", "params": [], "args": []})
    return tests


def parse_test_line(listing, number, line):
    """NAME [param:PARAMETER=VALUE ...] [+PLUSARG ...]: a test, the build parameters of its
    testbench and its plusargs."""
    name, *words = line.split()
    params = []
    plusargs = []
    for word in words:
        if word.startswith("param:") and re.fullmatch(r"param:[A-Za-z_]\w*=\S+", word):
            params.append(word[len("param:"):])
        elif word.startswith("+"):
            plusargs.append(word)
        else:
            raise ValueError(f"{listing}:{number}: cannot read {word!r}")
    return name, params, plusargs


def top_tests(listing=ROOT / "dv" / "tests" / "top_tests.txt", prefix="top", bench=ROOT / "dv" / "tb",
              top="tb_top"):
    tests = []
    if not listing.exists():
        return tests
    for number, line in enumerate(listing.read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        name, params, plusargs = parse_test_line(listing, number, line)
        # the case generator's test is +test=, or the name when there is none
        case = next((p[len("+test="):] for p in plusargs if p.startswith("+test=")), name)
        if not any(p.startswith("+test=") for p in plusargs):
            plusargs = [f"+test={case}"] + plusargs
        tests.append({"name": f"{prefix}.{name}", "kind": "top", "dir": bench,
                      "filelist": bench / "sim.f", "top": top,
                      "case": case, "params": params, "args": plusargs})
    return tests


def dsa_tests():
    """The ML-DSA engine's top-level tests, each with its case generator in dv/tb_dsa."""
    return top_tests(ROOT / "dv" / "tests" / "dsa_top_tests.txt", "dsa", ROOT / "dv" / "tb_dsa", "tb_dsa_top")


def perf_tests():
    """The long runs of make perf, outside make test."""
    return top_tests(ROOT / "dv" / "tests" / "perf_tests.txt", "perf")


def run_sim(test, seed):
    work = BUILD / test["name"]
    work.mkdir(parents=True, exist_ok=True)
    log = work / "run.log"
    started = time.time()
    with log.open("w") as out:
        gen = test["dir"] / "gen.py"
        if test["kind"] == "sim" and gen.exists():
            result = subprocess.run([sys.executable, str(gen), str(work)], cwd=ROOT,
                                    stdout=out, stderr=subprocess.STDOUT, timeout=TIMEOUT_S)
            if result.returncode != 0:
                return False, time.time() - started, log
        if test["kind"] == "top":
            prep = test["dir"] / "cases.py"
            result = subprocess.run([sys.executable, str(prep), test["case"], str(work)]
                                    + test["params"], cwd=ROOT, stdout=out,
                                    stderr=subprocess.STDOUT, timeout=TIMEOUT_S)
            if result.returncode != 0:
                return False, time.time() - started, log
        command = [str(SIM), str(test["filelist"]), test["top"], str(seed)]
        command += [f"param:{param}" for param in test["params"]]
        command += [f"+casedir={work}"] + test["args"]
        try:
            result = subprocess.run(command, cwd=ROOT, stdout=subprocess.PIPE,
                                    stderr=subprocess.STDOUT, timeout=test.get("timeout", TIMEOUT_S),
                                    text=True)
        except subprocess.TimeoutExpired:
            out.write("time-out\n")
            return False, time.time() - started, log
        out.write(result.stdout)
    passed = result.returncode == 0 and re.search(r"\bPASS\b", result.stdout) is not None
    passed = passed and re.search(r"^\s*FAIL", result.stdout, re.MULTILINE) is None
    return passed, time.time() - started, log


def run_pytest():
    work = BUILD / "model"
    work.mkdir(parents=True, exist_ok=True)
    log = work / "pytest.log"
    started = time.time()
    with log.open("w") as out:
        result = subprocess.run([sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider",
                                 "dv/model"], cwd=ROOT, stdout=out, stderr=subprocess.STDOUT,
                                timeout=TIMEOUT_S)
    return result.returncode == 0, time.time() - started, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--only", default="", help="regular expression on test names")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--list", action="store_true")
    parser.add_argument("--perf", action="store_true", help="the long runs of make perf instead")
    parser.add_argument("--listing", type=pathlib.Path, help="top-level tests from this list only")
    options = parser.parse_args()

    try:
        if options.perf:
            tests = [dict(test, timeout=PERF_TIMEOUT_S) for test in perf_tests()]
        elif options.listing:
            tests = top_tests(options.listing.resolve())
        else:
            tests = [{"name": "model.pytest", "kind": "pytest"}] + unit_tests() + top_tests() + dsa_tests()
    except ValueError as error:
        print(f"test list: {error}")
        return 1
    if options.only:
        tests = [t for t in tests if re.search(options.only, t["name"])]
    if options.list:
        for test in tests:
            print(test["name"])
        return 0
    if not tests:
        print("no test selected")
        return 1

    known = known_failures()
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        futures = {}
        for test in tests:
            if test["kind"] == "pytest":
                futures[pool.submit(run_pytest)] = test
            else:
                futures[pool.submit(run_sim, test, options.seed)] = test
        for future in concurrent.futures.as_completed(futures):
            test = futures[future]
            try:
                passed, seconds, log = future.result()
            except Exception as error:  # a crash of the runner itself is a failure
                passed, seconds, log = False, 0.0, f"runner error: {error}"
            results[test["name"]] = passed
            if passed and test["name"] in known:
                verdict = "XPASS"
            elif passed:
                verdict = "PASS"
            elif test["name"] in known:
                verdict = "XFAIL"
            else:
                verdict = "FAIL"
            print(f"{verdict:5} {test['name']} ({seconds:.0f} s, {log})", flush=True)

    failed = [n for n, ok in results.items() if not ok and n not in known]
    unexpected = [n for n, ok in results.items() if ok and n in known]
    expected = [n for n, ok in results.items() if not ok and n in known]
    passed = [n for n, ok in results.items() if ok and n not in known]
    if expected:
        print(f"{len(expected)} failing tests are in the known-issues list: {' '.join(sorted(expected))}")
    if unexpected:
        print(f"tests in the known-issues list that now pass (remove them from it): "
              f"{' '.join(sorted(unexpected))}")
    print(f"{len(passed)} passed, {len(failed) + len(unexpected)} failed")
    return 1 if failed or unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
