#!/usr/bin/env python3
"""Measure line and branch coverage of the RTL by running every testbench in Verilator.

Each unit testbench and the top-level testbenches of the ML-KEM and ML-DSA
engines are built once with line coverage and the checkers' cover properties,
and each of their tests is run on the cases that dv/run_tests.py would
generate. The counts are merged, and the RTL under rtl/ (checkers and macro
models aside) is reported per file, per unit and per block against the
required 90% of lines and of branches. A block is the file list it ships, so
a file of both lists (dpq_keccak, say) counts in both.
"""

import argparse
import collections
import concurrent.futures
import os
import pathlib
import re
import signal
import subprocess
import sys
import time

import run_tests

ROOT = pathlib.Path(__file__).resolve().parent.parent
BUILD = ROOT / "build" / "coverage"
EXCLUSIONS = ROOT / "dv" / "coverage_exclusions.txt"
REQUIRED = 90.0
BLOCKS = {"ML-KEM (dpq_top)": ROOT / "rtl" / "dpq_top.f",
          "ML-DSA (dpq_dsa_top)": ROOT / "rtl" / "dpq_dsa_top.f"}
TIMEOUT_S = 1200
VERILATOR_OPTIONS = ["--binary", "--timing", "--assert", "--coverage-line", "--coverage-user",
                     "-Wno-fatal", "-Wno-lint", "-Wno-style", "-o", "sim"]


def filelist_sources(filelist):
    sources = []
    for line in filelist.read_text().splitlines():
        line = line.split("//", 1)[0].strip()
        if line.startswith("-f "):
            sources += filelist_sources(ROOT / line[3:].strip())
        elif line and not line.startswith(("-", "+")):
            sources.append(line)
    return sources


def top_bench(name):
    return name.split("-", 1)[0] in ("top", "dsa")


def benches():
    found = {}
    for test in run_tests.unit_tests() + run_tests.top_tests() + run_tests.dsa_tests():
        params = test.get("params", [])
        # top.NAME and dsa.NAME share the testbench of their block
        bench = test["name"].split(".", 1)[0] if test["kind"] == "top" else test["name"]
        bench += "".join(f"-{param}" for param in params)
        found.setdefault(bench, {"name": bench, "filelist": test["filelist"], "top": test["top"],
                                 "params": params, "tests": []})["tests"].append(test)
    return sorted(found.values(), key=lambda b: (not top_bench(b["name"]), b["name"]))


def build(bench, jobs):
    work = BUILD / bench["name"]
    work.mkdir(parents=True, exist_ok=True)
    command = ["verilator"] + VERILATOR_OPTIONS + [
        "-j", str(jobs), "-Mdir", str(work / "obj"), "-f", str(bench["filelist"]),
        "--top-module", bench["top"]] + [f"-G{param}" for param in bench["params"]]
    started = time.time()
    with (work / "build.log").open("w") as log:
        try:
            # a group of its own, so that a time-out also stops the compiler jobs it started
            process = subprocess.Popen(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                       start_new_session=True)
            try:
                ok = process.wait(timeout=TIMEOUT_S) == 0 and (work / "obj" / "sim").exists()
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                log.write("time-out\n")
                ok = False
        except OSError as error:
            log.write(f"{error}\n")
            ok = False
    return ok, time.time() - started


def run(bench, test, seed):
    work = BUILD / test["name"]
    work.mkdir(parents=True, exist_ok=True)
    data = work / "coverage.dat"
    data.unlink(missing_ok=True)
    started = time.time()
    with (work / "run.log").open("w") as log:
        if test["kind"] == "top":
            case = test.get("case") or next(a[len("+test="):] for a in test["args"]
                                            if a.startswith("+test="))
            prepare = [test["dir"] / "cases.py", case, work] + test.get("params", [])
        else:
            gen = test["dir"] / "gen.py"
            prepare = [gen, work] if gen.exists() else None
        if prepare:
            result = subprocess.run([sys.executable] + [str(p) for p in prepare],
                                    cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                    timeout=TIMEOUT_S)
            if result.returncode != 0:
                return False, time.time() - started, data

        # a random start state asked for with +random_init=N takes N as its seed
        plusargs = [f"+verilator+seed+{seed}"]
        for arg in test["args"]:
            match = re.fullmatch(r"\+random_init=(\d+)", arg)
            if match:
                plusargs = [f"+verilator+seed+{match.group(1)}", "+verilator+rand+reset+2"]
        command = [str(BUILD / bench["name"] / "obj" / "sim"), f"+casedir={work}"] + \
            test["args"] + plusargs + [f"+verilator+coverage+file+{data}"]
        try:
            result = subprocess.run(command, cwd=ROOT, stdout=subprocess.PIPE,
                                    stderr=subprocess.STDOUT, timeout=TIMEOUT_S, text=True)
        except subprocess.TimeoutExpired:
            log.write("time-out\n")
            return False, time.time() - started, data
        log.write(result.stdout)
    passed = result.returncode == 0 and re.search(r"\bPASS\b", result.stdout) is not None
    passed = passed and re.search(r"^\s*FAIL", result.stdout, re.MULTILINE) is None
    return passed and data.exists(), time.time() - started, data


def read_points(merged):
    points = collections.Counter()
    for line in merged.read_text(errors="replace").splitlines():
        if not line.startswith("C '"):
            continue
        key, count = line[3:].rsplit("' ", 1)
        fields = dict(f.split("\x02", 1) for f in key.split("\x01")[1:])
        points[(fields["f"], int(fields["l"]), int(fields["n"]), fields["t"], fields.get("o", ""),
                fields.get("S", ""))] += int(count)
    return points


def span_lines(span):
    lines = set()
    for part in span.split(","):
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


def read_exclusions(errors):
    exclusions = {}
    if not EXCLUSIONS.exists():
        return exclusions
    for number, text in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        match = re.fullmatch(r"(\S+):(\d+)(?:-(\d+))?\s+(.+?)\s+--\s+(\S.*)", text)
        if not match:
            errors.append(f"{EXCLUSIONS.name} line {number}: not read as "
                          f"FILE:LINE[-LAST] TEXT -- REASON")
            continue
        path, first, last, source, _reason = match.groups()
        first, last = int(first), int(last or first)
        lines = (ROOT / path).read_text().splitlines() if (ROOT / path).exists() else []
        if last < first or last > len(lines) or \
                " ".join(lines[first - 1].split()) != " ".join(source.split()):
            errors.append(f"{EXCLUSIONS.name} line {number}: {path}:{first} no longer reads "
                          f"'{source}'")
            continue
        exclusions[number] = (path, first, last)
    return exclusions


def excluded_by(exclusions, path, line):
    for number, (excluded_path, first, last) in exclusions.items():
        if path == excluded_path and first <= line <= last:
            return number
    return None


def measured_file(path):
    return (path.startswith("rtl/") and not path.startswith("rtl/macros/")
            and not path.endswith("_chk.sv"))


def unit_of(path, unit_sources):
    name = pathlib.Path(path).stem
    for unit in sorted(unit_sources, key=len, reverse=True):
        if name == f"dpq_{unit}" or name.startswith(f"dpq_{unit}_"):
            return unit
    owners = [u for u, sources in unit_sources.items() if path in sources]
    if len(owners) > 1 and "seq" in owners:
        owners.remove("seq")
    if len(owners) == 1:
        return owners[0]
    return "shared" if owners else name[len("dpq_"):]


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--only", default="", help="regular expression on testbench names; "
                        "a partial run measures only what it runs")
    options = parser.parse_args()
    BUILD.mkdir(parents=True, exist_ok=True)
    errors = []
    known = run_tests.known_failures()

    unit_dirs = sorted(p for p in (ROOT / "dv" / "unit").iterdir() if p.is_dir())
    for unit_dir in unit_dirs:
        if not (unit_dir / "sim.f").exists() and any(unit_dir.glob("tb_*.sv")):
            errors.append(f"dv/unit/{unit_dir.name} has a testbench but no sim.f, so it was not "
                          f"run")

    # builds, the top level first because it is the largest
    all_benches = [b for b in benches() if re.search(options.only, b["name"])]
    if options.only:
        errors.append(f"partial run: only the testbenches matching '{options.only}'")
    status = []
    built = {}
    # each build runs its own compiler jobs, so half as many builds as jobs keep the machine busy
    build_jobs = max(2, options.jobs // 2)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, options.jobs // 2)) as pool:
        futures = {pool.submit(build, b, build_jobs if top_bench(b["name"]) else 2): b
                   for b in all_benches}
        for future in concurrent.futures.as_completed(futures):
            bench = futures[future]
            ok, seconds = future.result()
            built[bench["name"]] = ok
            verdict = "built" if ok else "FAIL"
            line = f"{verdict:5} build {bench['name']} ({seconds:.0f} s, " \
                   f"{BUILD / bench['name'] / 'build.log'})"
            print(line, flush=True)
            status.append((bench["name"], "", line))
            if not ok:
                errors.append(f"testbench {bench['name']} does not build in Verilator")

    # runs
    data_files = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        futures = {pool.submit(run, b, t, options.seed): t
                   for b in all_benches if built[b["name"]] for t in b["tests"]}
        for future in concurrent.futures.as_completed(futures):
            test = futures[future]
            try:
                passed, seconds, data = future.result()
            except Exception as error:  # a crash of the runner itself is a failure
                passed, seconds, data = False, 0.0, None
                errors.append(f"runner error in {test['name']}: {error}")
            if passed:
                verdict = "PASS"
                data_files.append(data)
            elif test["name"] in known:
                verdict = "XFAIL"
            else:
                verdict = "FAIL"
                errors.append(f"test {test['name']} fails in Verilator")
            line = f"{verdict:5} run {test['name']} ({seconds:.0f} s, " \
                   f"{BUILD / test['name'] / 'run.log'})"
            print(line, flush=True)
            status.append((test["name"], "run", line))

    merged = BUILD / "merged.dat"
    merged.unlink(missing_ok=True)
    if data_files:
        result = subprocess.run(["verilator_coverage", "--write", str(merged)] +
                                sorted(str(d) for d in data_files), cwd=ROOT,
                                capture_output=True, text=True)
        if result.returncode != 0 or not merged.exists():
            errors.append(f"merging the coverage data failed: {result.stdout}{result.stderr}")
        else:
            subprocess.run(["verilator_coverage", "--annotate", str(BUILD / "annotated"),
                            str(merged)], cwd=ROOT, capture_output=True)
    points = read_points(merged) if merged.exists() else collections.Counter()

    # exclusions must name a point that exists and was never reached
    exclusions = read_exclusions(errors)
    used = set()
    measured = {}
    for key, count in points.items():
        path, line, _column, kind, comment, span = key
        if kind not in ("line", "branch") or not measured_file(path):
            continue
        number = excluded_by(exclusions, path, line)
        if number:
            used.add(number)
            if count:
                errors.append(f"{path}:{line} is excluded as unreachable ({EXCLUSIONS.name} line "
                              f"{number}) but was reached {count} times")
            continue
        measured[key] = count
    for number, (path, first, last) in sorted(exclusions.items()):
        if number not in used:
            errors.append(f"{EXCLUSIONS.name} line {number}: no coverage point on "
                          f"{path}:{first}-{last}")

    # a source line is covered when every point whose statements it holds was reached;
    # a branch is any point that marks a decision arm
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(lambda: [0, 0])
    for (path, line, _column, kind, comment, span), count in measured.items():
        for number in span_lines(span):
            lines[path][number] = lines[path].get(number, True) and count > 0
        if comment != "block":
            branches[path][0] += count > 0
            branches[path][1] += 1

    unit_sources = {b["name"][len("unit."):]: set(filelist_sources(b["filelist"]))
                    for b in all_benches if not top_bench(b["name"])}
    compiled = set()
    for bench in all_benches:
        if built[bench["name"]]:
            compiled.update(filelist_sources(bench["filelist"]))
    blocks = {name: [s for s in filelist_sources(filelist) if measured_file(s)]
              for name, filelist in BLOCKS.items()}
    for source in sorted(set().union(*blocks.values())):
        if source not in compiled:
            errors.append(f"{source} was not compiled by any testbench that built, so it is "
                          f"not measured")

    report = ["Line and branch coverage of the RTL under rtl/, measured in Verilator by "
              "make coverage", "", "Testbenches:"] + ["  " + s[2] for s in sorted(status)]
    header = f"  {'':34} {'lines':>17} {'branches':>17}"
    rows = ["", "Per file:", header]
    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    total = [0, 0, 0, 0]
    for path in sorted(set(lines) | set(branches)):
        figures = [sum(lines[path].values()), len(lines[path]), *branches[path]]
        unit = unit_of(path, unit_sources)
        for index, value in enumerate(figures):
            units[unit][index] += value
            total[index] += value
        rows.append(format_row(path, figures))
    rows += ["", "Per unit:", header]
    rows += [format_row(unit, units[unit]) for unit in sorted(units)]
    rows += ["", format_row("total", total)]
    rows += ["", "Per block (the measured files of its file list):", header]
    block_totals = {}
    for block, sources in blocks.items():
        figures = [0, 0, 0, 0]
        for source in sources:
            source_lines = lines.get(source, {})
            source_branches = branches.get(source, [0, 0])
            figures[0] += sum(source_lines.values())
            figures[1] += len(source_lines)
            figures[2] += source_branches[0]
            figures[3] += source_branches[1]
        block_totals[block] = figures
        rows.append(format_row(block, figures))
    report += rows
    silent = sorted(s for s in compiled
                    if measured_file(s) and s not in lines and s not in branches)
    report += ["", "Compiled, but without a coverage point (declarations only, or package "
               "functions that Verilator does not instrument):"]
    report += ["  " + " ".join(silent[i:i + 4]) for i in range(0, len(silent), 4)]

    report += ["", "Cover properties of the checkers:"]
    checkers = sorted(str(p.relative_to(ROOT)) for p in (ROOT / "rtl").glob("*_chk.sv"))
    covers = collections.defaultdict(list)
    for (path, line, _column, kind, comment, _span), count in points.items():
        if kind == "user" and path.endswith("_chk.sv"):
            covers[path].append((line, comment, count))
    for checker in checkers:
        declared = len(re.findall(r"\bcover\s+property\b", (ROOT / checker).read_text()))
        if not declared:
            report.append(f"  {checker}: none")
            continue
        found = sorted(covers.get(checker, []))
        reached = sum(1 for _, _, count in found if count)
        report.append(f"  {checker}: {declared} declared, {len(found)} compiled, "
                      f"{reached} reached")
        for line, comment, count in found:
            if not count:
                report.append(f"    never reached: line {line} {comment}")
                errors.append(f"cover property {checker}:{line} was never reached")
        if len(found) < declared:
            errors.append(f"{checker}: {declared - len(found)} cover properties were not compiled "
                          f"by any testbench that passed")

    report += functional_cover(data_files, any(b["name"].startswith("top") for b in all_benches), errors)

    excluded_points = len([k for k in points if k[3] in ("line", "branch")
                           and measured_file(k[0]) and excluded_by(exclusions, k[0], k[1])])
    report += ["", f"Excluded: {excluded_points} points under {len(exclusions)} entries of "
               f"dv/{EXCLUSIONS.name}"]
    report += ["", f"Required: {REQUIRED:.0f}% of lines and {REQUIRED:.0f}% of branches"]
    for block, figures in block_totals.items():
        for name, hit, count in (("line", *figures[0:2]), ("branch", *figures[2:4])):
            figure = percent(hit, count)
            if not count:
                report.append(f"{block} {name} coverage: nothing was measured")
                errors.append(f"no {name} of {block} was measured")
            elif figure < REQUIRED:
                needed = -(-int(REQUIRED * count) // 100) - hit
                report.append(f"{block} {name} coverage {figure:.1f}% is "
                              f"{REQUIRED - figure:.1f} points short of {REQUIRED:.0f}% "
                              f"({needed} more of {count} {name}s needed)")
                errors.append(f"{block} {name} coverage {figure:.1f}% is below {REQUIRED:.0f}%")
            else:
                report.append(f"{block} {name} coverage {figure:.1f}% meets {REQUIRED:.0f}%")
    if errors:
        report += ["", "Failed:"] + ["  " + e for e in errors]
    report.append("")
    report.append("FAIL" if errors else "PASS")
    text = "\n".join(report) + "\n"
    (BUILD / "summary.txt").write_text(text)
    print()
    print(text, end="")
    return 1 if errors else 0


def functional_cover(data_files, top_run, errors):
    """Cover points of the test plan that the random top-level test's checker counts, merged
    over the tests that passed."""
    counts = collections.Counter()
    found = [d.parent / "funcover.txt" for d in data_files if (d.parent / "funcover.txt").exists()]
    for path in found:
        for line in path.read_text().splitlines():
            name, count = line[len("cover "):].rsplit(" ", 1)
            counts[name] += int(count)
    report = ["", f"Functional cover points of the random top-level test ({len(found)} runs):"]
    if top_run and not found:
        errors.append("no random top-level test passed, so no functional cover point was measured")
    for name in sorted(counts):
        if not counts[name]:
            report.append(f"  never reached: {name}")
            errors.append(f"functional cover point '{name}' was never reached")
    report.append(f"  {sum(1 for c in counts.values() if c)} of {len(counts)} reached")
    return report


def format_row(name, figures):
    cells = []
    for hit, count in (figures[0:2], figures[2:4]):
        figure = f"{percent(hit, count):5.1f}%" if count else "     -"
        cells.append(f"{hit:5}/{count:<5} {figure}")
    return f"  {name:34} {cells[0]} {cells[1]}"


if __name__ == "__main__":
    sys.exit(main())
