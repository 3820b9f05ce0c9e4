#!/usr/bin/env python3
import concurrent.futures
import os
import pathlib
import re
import shutil
import subprocess
import sys
import time

from run_tests import ROOT, judge, parse_options, report_known, run_command, select

OUT = ROOT / "build" / "coverage"
SCOPE = ("rtl/units/", "rtl/common/")
TARGET = 90.0
PLAN_COVER_POINTS = 27
# Verilator inlines every task of the plan arming bench into its stimulus process, one function of
# some 300,000 lines that takes over half an hour to compile at -O1 and about two minutes at -O0.
UNOPTIMIZED_TOPS = {"tb_plan_arming"}

VERILATOR_FLAGS = ["--binary", "--timing", "--assert", "--coverage-line", "--coverage-user", "-Wno-fatal",
                   "dv/coverage.vlt"]
TOTAL = re.compile(r"^\s+(\w+)\s*:\s*([\d.]+)%\s*\(\s*(\d+)\s*/\s*(\d+)\s*\)\s*$")
SOURCE_LINES = re.compile(r"lines\.*:\s*([\d.]+)%\s*\((\d+) of (\d+) lines\)")

# a model stops at its first $error or failed assertion, prints "Verilog $stop" after the report and exits with 1
VERILATOR_FAILURE = r"%(Error|Fatal)(?!.*: Verilog \$stop\s*$)"
VERILATOR_FAIL_STATUS = 1


def run_logged(command, log, env=None, timeout=None):
    log.write(f"$ {command if isinstance(command, str) else ' '.join(map(str, command))}\n")
    log.flush()
    return run_command(command, log, env, timeout)


def split_args(test):
    params = []
    plusargs = []
    for word in test["args"]:
        if word.startswith("param:"):
            params.append("-G" + word[len("param:"):])
        elif word.startswith("+"):
            plusargs.append(word)
        else:
            sys.exit(f"{test['name']}: cannot place argument {word}")
    return tuple(params), plusargs


def filelist_sources(filelist):
    sources = set()
    for line in (ROOT / filelist).read_text().splitlines():
        line = line.strip()
        if line.startswith("-f "):
            sources |= filelist_sources(line[3:].strip())
        elif line and not line.startswith(("+", "-", "//", "#")):
            sources.add(line)
    return sources


def build(name, filelist, top, params, build_jobs):
    folder = OUT / "builds" / name
    folder.mkdir(parents=True, exist_ok=True)
    command = ["verilator", *VERILATOR_FLAGS, "-f", filelist, "--top-module", top, *params,
               "-Mdir", str(folder), "--build-jobs", str(build_jobs)]

    # -O1 builds the top-level model in a fraction of the default -Os time and runs about as fast
    fast = "-O0" if top in UNOPTIMIZED_TOPS else "-O1"
    command += ["--MAKEFLAGS", f"OPT_FAST={fast} OPT_SLOW=-O0 OPT_GLOBAL=-O0"]

    start = time.time()
    with open(folder / "build.log", "w") as log:
        try:
            code = run_logged(command, log, timeout=3600)
        except subprocess.TimeoutExpired:
            code = None
    binary = folder / f"V{top}"
    ok = code == 0 and binary.exists()
    why = "" if ok else f"see build/coverage/builds/{name}/build.log"
    print(f"{'BUILT' if ok else 'FAIL':5} {name:40} {time.time() - start:7.1f} s {why}", flush=True)
    return binary if ok else None


def run_test(test, plusargs, commands, build_future, seed, timeout):
    name = test["name"]
    test_build = ROOT / "build" / "tests" / name
    test_build.mkdir(parents=True, exist_ok=True)
    env = dict(os.environ, ERH_TEST_BUILD=str(test_build))
    log_path = OUT / "logs" / f"{name}.log"
    data = OUT / "data" / f"{name}.dat"
    start = time.time()
    result = dict(name=name, passed=False, code=None, text="", data=None)

    # the time shown leaves out the wait for the build
    with open(log_path, "w") as log:
        try:
            for command in commands:
                if run_logged(command, log, env=env, timeout=timeout) != 0:
                    return dict(result, why="prep failed", seconds=time.time() - start)
            prep_seconds = time.time() - start
            binary = build_future.result()
            start = time.time() - prep_seconds
            if binary is None:
                return dict(result, why="build failed", seconds=0.0)
            words = [str(binary), f"+verilator+seed+{seed}", f"+verilator+coverage+file+{data}", *plusargs]
            code = run_logged(" ".join(words), log, env=env, timeout=timeout)
        except subprocess.TimeoutExpired:
            return dict(result, why="wall-clock time-out", seconds=time.time() - start)

    text = log_path.read_text(errors="replace")
    passed = code == 0 and "TEST PASSED" in text and "TEST FAILED" not in text
    why = "" if passed else f"exit {code}" + ("" if "TEST PASSED" in text else ", no pass line")
    if passed and not data.exists():
        passed, why = False, "no coverage data written"
    return dict(result, passed=passed, why=why, code=code, text=text, seconds=time.time() - start,
                data=data if passed else None)


def tool(arguments, log_name):
    result = subprocess.run(["verilator_coverage", *arguments], cwd=ROOT, capture_output=True, text=True)
    (OUT / log_name).write_text(result.stdout + result.stderr)
    if result.returncode != 0:
        raise RuntimeError(f"verilator_coverage {arguments[0]} failed, see build/coverage/{log_name}")
    return result.stdout


def source_lines(info):
    # lcov merges the line points of every instance and parameter set of a source line into one
    extract = subprocess.run(["lcov", "--extract", str(info), "rtl/*", "--output-file", str(OUT / "rtl.info")],
                             cwd=ROOT, capture_output=True, text=True)
    summary = subprocess.run(["lcov", "--summary", str(OUT / "rtl.info")], cwd=ROOT, capture_output=True, text=True)
    (OUT / "lines.txt").write_text(extract.stdout + extract.stderr + summary.stdout + summary.stderr)
    match = SOURCE_LINES.search(summary.stdout + summary.stderr)
    if extract.returncode != 0 or summary.returncode != 0 or not match:
        raise RuntimeError("lcov gave no line summary of the RTL, see build/coverage/lines.txt")
    percent, hit, total = match.groups()
    return float(percent), int(hit), int(total)


def totals(report, name):
    # the tool's own summary over every point it kept
    lines = report.splitlines()
    if "Coverage Summary:" not in lines:
        raise RuntimeError(f"the tool printed no summary, see build/coverage/{name}")
    figures = {}
    for line in lines[lines.index("Coverage Summary:") + 1:]:
        match = TOTAL.match(line)
        if not match:
            break
        kind, percent, hit, total = match.groups()
        figures[kind] = (float(percent), int(hit), int(total))
    return figures


def missed_points(report):
    # a scope of the tool's hierarchy report that holds others is their sum, so only the innermost are named
    section = report.partition("Hierarchy Coverage Summary:")[2].partition("Design Unit Coverage Summary:")[0]
    scopes = []
    missed = set()
    for line in section.splitlines():
        match = TOTAL.match(line)
        if match and scopes and match.group(1) == "user" and int(match.group(3)) < int(match.group(4)):
            missed.add(scopes[-1])
        elif line.strip() and not match:
            scopes.append(line.strip())
    return [s for s in scopes if s in missed and not any(o.startswith(s + ".") for o in scopes)]


def main():
    options = parse_options()

    for name in ("verilator", "verilator_coverage", "lcov"):
        if not shutil.which(name):
            print(f"missing tool: {name}")
            return 1

    chosen, preps, known = select(options)
    if not chosen:
        print("no test selected")
        return 1

    for folder in ("data", "logs"):
        shutil.rmtree(OUT / folder, ignore_errors=True)
        (OUT / folder).mkdir(parents=True)
    version = subprocess.run(["verilator", "--version"], capture_output=True, text=True).stdout.strip()
    print(version, flush=True)

    # one build per file list, top and parameter set
    builds = {}
    plusargs = {}
    for test in chosen:
        params, plusargs[test["name"]] = split_args(test)
        builds.setdefault((test["filelist"], test["top"], params), None)
    build_jobs = max(1, min(4, options.jobs // 4))
    problems = []

    # every unit file must be in some build, or its code would silently leave the totals
    compiled = set().union(*(filelist_sources(filelist) for filelist, _, _ in builds))
    for scope in SCOPE:
        for path in sorted((ROOT / scope).glob("*.v")):
            if str(path.relative_to(ROOT)) not in compiled:
                problems.append(f"{path.relative_to(ROOT)} is in no build, so its code is not measured")

    with concurrent.futures.ThreadPoolExecutor(options.jobs) as pool:
        # largest file lists first, because their compiles set the length of the run
        names = set()
        for key in sorted(builds, key=lambda key: -len(filelist_sources(key[0]))):
            filelist, top, params = key
            name = top + "".join("-" + p[2:].lower().replace("=", "") for p in params)
            if name in names:
                name += "-" + pathlib.Path(filelist).stem
            base, number = name, 2
            while name in names:
                name, number = f"{base}-{number}", number + 1
            names.add(name)
            builds[key] = pool.submit(build, name, filelist, top, params, build_jobs)

        futures = []
        for test in chosen:
            params, _ = split_args(test)
            futures.append(pool.submit(run_test, test, plusargs[test["name"]], preps.get(test["name"], []),
                                       builds[(test["filelist"], test["top"], params)], options.seed,
                                       options.timeout))
        results = []
        for future in concurrent.futures.as_completed(futures):
            result = judge(future.result(), known, VERILATOR_FAILURE, VERILATOR_FAIL_STATUS)
            print(f"{result['tag']:5} {result['name']:40} {result['seconds']:7.1f} s {result['why']}", flush=True)
            results.append(result)

    failed = sorted(r["name"] for r in results if r["tag"] == "FAIL")
    passed = sum(1 for r in results if r["tag"] == "PASS")
    inputs = sorted(str(r["data"]) for r in results if r["data"])
    report = [version]

    # merge, then the tool's own summaries
    merged = OUT / "merged.dat"
    try:
        if not inputs:
            raise RuntimeError("no test wrote coverage data")
        merged.unlink(missing_ok=True)
        tool(["--write", str(merged), *inputs], "merge.log")
        if not merged.exists():
            raise RuntimeError("the merged data file was not written")
        tool(["--write-info", str(OUT / "coverage.info"), str(merged)], "info.log")
        shutil.rmtree(OUT / "annotated", ignore_errors=True)
        tool(["--annotate", str(OUT / "annotated"), "--annotate-min", "1", str(merged)], "annotate.log")
        code_report = tool(["--report", "summary,hier", str(merged)], "summary.txt")
        user_report = tool(["--filter-type", "user", "--report", "summary,hier", str(merged)], "cover.txt")
        code = totals(code_report, "summary.txt")
        lines = source_lines(OUT / "coverage.info")
        user = totals(user_report, "cover.txt")
        for kind, figures in (("line", code), ("branch", code), ("user", user)):
            if kind not in figures:
                raise RuntimeError(f"the tool's summary has no {kind} total")
    except RuntimeError as error:
        print("\n".join(report_known(results, known, ", its coverage not counted")))
        print(f"coverage not measured: {error}")
        print(f"{passed} passed, {len(failed)} failed")
        return 1

    # lines of the RTL source from lcov, branches from the coverage tool; the tool's own line figure counts each
    # instance and parameter set of a line apart and is printed beside them
    percent, hit, total = code["line"]
    report.append(f"line points {hit:6} / {total:<6} {percent:5.1f} %   per instance (build/coverage/summary.txt)")
    for kind, label, (percent, hit, total), where in (("line", "lines", lines, "lines.txt"),
                                                      ("branch", "branches", code["branch"], "summary.txt")):
        report.append(f"{label:11} {hit:6} / {total:<6} {percent:5.1f} %   (build/coverage/{where})")
        if total == 0:
            problems.append(f"the tool reports no {kind} point")
        elif percent < TARGET:
            problems.append(f"{kind} coverage {percent:.1f} % is below {TARGET:.0f} %")

    # cover points of the test plan
    percent, hit, total = user["user"]
    report.append(f"cover points: {hit} of {total} hit   (build/coverage/cover.txt)")
    for scope in missed_points(user_report):
        report.append(f"  never hit: {scope}")
    if total != PLAN_COVER_POINTS:
        problems.append(f"the tool reports {total} cover points, the test plan has {PLAN_COVER_POINTS}")
    if hit < total:
        problems.append(f"{total - hit} cover points never hit")

    report += report_known(results, known, ", its coverage not counted")
    report += [f"coverage failure: {p}" for p in problems]
    report.append(f"{passed} passed, {len(failed)} failed")

    text = "\n".join(report)
    (OUT / "report.txt").write_text(text + "\n")
    print(text)
    return 1 if failed or problems else 0


if __name__ == "__main__":
    sys.exit(main())
