#!/usr/bin/env python3
import concurrent.futures
import os
import pathlib
import re
import shutil
import subprocess
import sys
import time

from run_tests import ROOT, parse_options, select

OUT = ROOT / "build" / "coverage"
EXCLUSIONS = ROOT / "dv" / "coverage_exclusions.txt"
SCOPE = ("rtl/units/", "rtl/common/")
TARGET = 90.0
DESIGN_FILELISTS = ("rtl/erh_top.f", "rtl/macros.f")
DESIGN_TOP = "erh_top"
VERILATOR_FLAGS = ["--binary", "--timing", "--assert", "--coverage-line", "--coverage-user", "-Wno-fatal"]

LINE_KINDS = {"block", "case", "if", "else", "elsif"}
ARM_LINE_KINDS = {"case", "if", "else", "elsif"}
BRANCH_KINDS = {"if", "else", "cond_then", "cond_else"}
POINT = re.compile(r"C '(.*)' (\d+)$")


class CoverageError(Exception):
    pass


def run_logged(command, log, env=None, timeout=None):
    log.write(f"$ {command if isinstance(command, str) else ' '.join(map(str, command))}\n")
    log.flush()
    return subprocess.run(command, shell=isinstance(command, str), cwd=ROOT, env=env, stdout=log,
                          stderr=subprocess.STDOUT, timeout=timeout).returncode


def split_args(test):
    params = []
    plusargs = []
    for word in test["args"]:
        if word.startswith("param:"):
            params.append("-G" + word[len("param:"):])
        elif word.startswith("+"):
            plusargs.append(word)
        else:
            raise CoverageError(f"{test['name']}: cannot place argument {word}")
    return tuple(params), plusargs


def build_name(filelist, top, params, taken):
    name = top + "".join("-" + p[2:].lower().replace("=", "") for p in params)
    if name in taken:
        name += "-" + pathlib.Path(filelist).stem
    base, number = name, 2
    while name in taken:
        name, number = f"{base}-{number}", number + 1
    return name


def filelist_sources(filelist):
    sources = set()
    for line in (ROOT / filelist).read_text().splitlines():
        line = line.strip()
        if line.startswith("-f "):
            sources |= filelist_sources(line[3:].strip())
        elif line and not line.startswith(("+", "-", "//", "#")):
            sources.add(line)
    return sources


def source_size(filelist):
    paths = [ROOT / source for source in filelist_sources(filelist)]
    return sum(path.stat().st_size for path in paths if path.exists())


def build(name, filelists, top, params, build_jobs, unoptimized=False):
    folder = OUT / "builds" / name
    folder.mkdir(parents=True, exist_ok=True)
    command = ["verilator", *VERILATOR_FLAGS]
    for filelist in filelists:
        command += ["-f", filelist]
    command += ["--top-module", top, *params, "-Mdir", str(folder), "--build-jobs", str(build_jobs)]

    # -O1 builds the top-level model in a fraction of the default -Os time and runs about as fast.
    # the design top simulates nothing, so it gets -O0.
    fast = "-O0" if unoptimized else "-O1"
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


def list_design_points(build_future):
    binary = build_future.result()
    if binary is None:
        raise CoverageError("the design top did not build, see build/coverage/builds/design/build.log")
    raw = OUT / "builds" / "design" / "points.dat"
    with open(OUT / "builds" / "design" / "run.log", "w") as log:
        code = run_logged([str(binary), f"+verilator+coverage+file+{raw}"], log, timeout=600)
    if code != 0 or not raw.exists():
        raise CoverageError("the design top did not write its coverage points")

    # counts cleared, so the design top adds points but no hits
    zeroed = OUT / "data" / "design_points.dat"
    lines = []
    for line in raw.read_text().splitlines():
        match = POINT.match(line)
        lines.append(f"C '{match.group(1)}' 0" if match else line)
    zeroed.write_text("\n".join(lines) + "\n")
    return zeroed


def run_test(test, plusargs, commands, build_future, seed, timeout):
    name = test["name"]
    test_build = ROOT / "build" / "tests" / name
    test_build.mkdir(parents=True, exist_ok=True)
    env = dict(os.environ, ERH_TEST_BUILD=str(test_build))
    log_path = OUT / "logs" / f"{name}.log"
    data = OUT / "data" / f"{name}.dat"
    start = time.time()

    # the time shown leaves out the wait for the build
    with open(log_path, "w") as log:
        try:
            for command in commands:
                if run_logged(command, log, env=env, timeout=timeout) != 0:
                    return name, False, "prep failed", time.time() - start, None
            prep_seconds = time.time() - start
            binary = build_future.result()
            start = time.time() - prep_seconds
            if binary is None:
                return name, False, "build failed", 0.0, None
            words = [str(binary), f"+verilator+seed+{seed}", f"+verilator+coverage+file+{data}", *plusargs]
            command = " ".join(words)
            code = run_logged(command, log, env=env, timeout=timeout)
        except subprocess.TimeoutExpired:
            return name, False, "wall-clock time-out", time.time() - start, None

    text = log_path.read_text(errors="replace")
    passed = code == 0 and "TEST PASSED" in text and "TEST FAILED" not in text
    why = "" if passed else f"exit {code}" + ("" if "TEST PASSED" in text else ", no pass line")
    if passed and not data.exists():
        passed, why = False, "no coverage data written"
    return name, passed, why, time.time() - start, data if passed else None


def read_points(path):
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line or line.startswith("#"):
            continue
        match = POINT.match(line)
        if not match:
            raise CoverageError(f"{path.name}:{number}: unparsed line")
        fields = dict(part.split("\x02", 1) for part in match.group(1).split("\x01") if part)
        yield fields, int(match.group(2))


def line_set(text):
    lines = set()
    for part in text.split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def collect(merged):
    code_points = {}
    cover_points = {}
    for fields, count in read_points(merged):
        kind = fields.get("t")
        if kind in ("line", "branch"):
            arm = fields["o"]
            if arm not in (LINE_KINDS if kind == "line" else BRANCH_KINDS):
                raise CoverageError(f"unknown {kind} point kind {arm} at {fields['f']}:{fields['l']}")
            key = (fields["f"], int(fields["l"]), int(fields["n"]), kind, arm)
            point = code_points.setdefault(key, {"count": 0, "lines": {int(fields["l"])}})
            point["count"] += count
            if "S" in fields:
                point["lines"] |= line_set(fields["S"])
        elif kind in ("user", "covergroup"):
            label = fields["o"] if kind == "user" else fields["h"]
            key = (fields["f"], int(fields["l"]), int(fields["n"]), label)
            cover_points[key] = cover_points.get(key, 0) + count
        else:
            raise CoverageError(f"unknown point type {kind} at {fields.get('f')}:{fields.get('l')}")
    return code_points, cover_points


def read_exclusions(path):
    rules = []
    if not path.exists():
        raise CoverageError(f"{path.name} is missing")
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        match = re.match(r"(\S+)\s+(\S+)\s+(\S.*)$", line)
        if not match:
            raise CoverageError(f"{path.name}:{number}: expected a file, lines or a pattern, and a reason")
        file, where, reason = match.groups()
        arm = None
        if "@" in where and where.rsplit("@", 1)[1] in LINE_KINDS | BRANCH_KINDS:
            where, arm = where.rsplit("@", 1)
        if where.startswith("/") and where.endswith("/") and len(where) > 2:
            pattern = re.compile(where[1:-1])
            source = (ROOT / file).read_text().splitlines() if (ROOT / file).exists() else []
            lines = {n for n, text in enumerate(source, 1) if pattern.search(text)}
        elif re.fullmatch(r"\d+(-\d+)?", where):
            lines = line_set(where)
        else:
            raise CoverageError(f"{path.name}:{number}: {where} is neither a line range nor a /pattern/")
        rules.append(dict(number=number, file=file, lines=lines, arm=arm, reason=reason))
    return rules


def apply_exclusions(code_points, rules):
    problems = []
    excluded = set()
    for rule in rules:
        chosen = [key for key in code_points
                  if key[0] == rule["file"] and key[1] in rule["lines"] and rule["arm"] in (None, key[4])]
        if not chosen:
            problems.append(f"exclusion line {rule['number']} matches no point in {rule['file']}")
        for key in chosen:
            if code_points[key]["count"]:
                problems.append(f"exclusion line {rule['number']}: {key[0]}:{key[1]} {key[4]} was reached "
                                f"{code_points[key]['count']} times")
        excluded.update(chosen)
    return excluded, problems


def summarize(code_points, excluded):
    files = {}
    for key, point in code_points.items():
        if not key[0].startswith(SCOPE) or key in excluded:
            continue
        entry = files.setdefault(key[0], {"lines": {}, "arms": [0, 0]})
        for line in point["lines"]:
            entry["lines"][line] = entry["lines"].get(line, False) or point["count"] > 0
        if key[3] == "branch" or key[4] in ARM_LINE_KINDS:
            entry["arms"][0] += point["count"] > 0
            entry["arms"][1] += 1
    return files


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    options = parse_options()

    for tool in ("verilator", "verilator_coverage"):
        if not shutil.which(tool):
            print(f"missing tool: {tool}")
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
    try:
        for test in chosen:
            params, plusargs[test["name"]] = split_args(test)
            builds.setdefault((test["filelist"], test["top"], params), None)
    except CoverageError as error:
        print(error)
        return 1
    names = set()
    build_jobs = max(1, min(4, options.jobs // 4))
    compiled = set().union(*(filelist_sources(f) for f in DESIGN_FILELISTS))

    with concurrent.futures.ThreadPoolExecutor(options.jobs) as pool:
        design = pool.submit(build, "design", DESIGN_FILELISTS, DESIGN_TOP, (), build_jobs, True)
        # largest models first, because their compiles set the length of the run
        for filelist, top, params in sorted(builds, key=lambda key: -source_size(key[0])):
            name = build_name(filelist, top, params, names)
            names.add(name)
            compiled |= filelist_sources(filelist)
            builds[(filelist, top, params)] = pool.submit(build, name, [filelist], top, params, build_jobs)
        design_points = pool.submit(list_design_points, design)

        futures = []
        for test in chosen:
            params, _ = split_args(test)
            futures.append(pool.submit(run_test, test, plusargs[test["name"]], preps.get(test["name"], []),
                                       builds[(test["filelist"], test["top"], params)], options.seed,
                                       options.timeout))
        results = []
        for future in concurrent.futures.as_completed(futures):
            name, passed, why, seconds, data = future.result()
            tag = "PASS" if passed else ("KNOWN" if name in known else "FAIL")
            print(f"{tag:5} {name:40} {seconds:7.1f} s {why}", flush=True)
            results.append((name, passed, data))

    failed = sorted(n for n, p, _ in results if not p and n not in known)
    known_failed = sorted(n for n, p, _ in results if not p and n in known)
    passed = sum(1 for _, p, _ in results if p)
    problems = []

    try:
        inputs = [str(design_points.result())] + sorted(str(d) for _, _, d in results if d)
        merged = OUT / "merged.dat"
        with open(OUT / "merge.log", "w") as log:
            if run_logged(["verilator_coverage", "--write", str(merged), *inputs], log) != 0:
                raise CoverageError("the data files did not merge, see build/coverage/merge.log")
            run_logged(["verilator_coverage", "--write-info", str(OUT / "coverage.info"), str(merged)], log)
            shutil.rmtree(OUT / "annotated", ignore_errors=True)
            run_logged(["verilator_coverage", "--annotate", str(OUT / "annotated"), "--annotate-min", "1",
                        str(merged)], log)

        code_points, cover_points = collect(merged)
        excluded, exclusion_problems = apply_exclusions(code_points, read_exclusions(EXCLUSIONS))
        problems += exclusion_problems
        files = summarize(code_points, excluded)
    except CoverageError as error:
        print(f"coverage not measured: {error}")
        print(f"{passed} passed, {len(failed)} failed")
        return 1

    # per-file table
    on_disk = sorted(str(p.relative_to(ROOT)) for s in SCOPE for p in (ROOT / s).glob("*.v"))
    report = [f"{'file':40} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6}"]
    totals = [0, 0, 0, 0]
    for file in sorted(set(on_disk) | set(files)):
        if file not in files:
            if file not in compiled:
                problems.append(f"{file} is in no build, so its lines are not counted")
            report.append(f"{file:40} {'no points':>13}")
            continue
        lines = files[file]["lines"]
        line_hit, line_total = sum(lines.values()), len(lines)
        arm_hit, arm_total = files[file]["arms"]
        totals = [a + b for a, b in zip(totals, (line_hit, line_total, arm_hit, arm_total))]
        report.append(f"{file:40} {line_hit:6}/{line_total:<6} {percent(line_hit, line_total):6.1f} "
                      f"{arm_hit:6}/{arm_total:<6} {percent(arm_hit, arm_total):6.1f}")
    line_percent = percent(totals[0], totals[1])
    branch_percent = percent(totals[2], totals[3])
    report.append(f"{'total':40} {totals[0]:6}/{totals[1]:<6} {line_percent:6.1f} "
                  f"{totals[2]:6}/{totals[3]:<6} {branch_percent:6.1f}")
    report.append(f"excluded points: {len(excluded)} (dv/coverage_exclusions.txt)")
    outside = sum(1 for key in code_points if key[0].startswith("rtl/") and not key[0].startswith(SCOPE))
    report.append(f"not counted: {outside} points in rtl/include and rtl/macros")

    # cover points
    missed = sorted(key for key, count in cover_points.items() if count == 0)
    report.append(f"cover points: {len(cover_points) - len(missed)} of {len(cover_points)} hit")
    for file, line, _, label in missed:
        report.append(f"  never hit: {file}:{line} {label}")
    if not cover_points:
        problems.append("no cover point is in the data, so the cover points are not measured")
    elif missed:
        problems.append(f"{len(missed)} cover points never hit")

    if line_percent < TARGET:
        problems.append(f"line coverage {line_percent:.1f}% is below {TARGET:.0f}%")
    if branch_percent < TARGET:
        problems.append(f"branch coverage {branch_percent:.1f}% is below {TARGET:.0f}%")
    for name in known_failed:
        report.append(f"known issue, still failing, its coverage not counted: {name}: {known[name]}")
    for name in sorted(n for n, p, _ in results if p and n in known):
        report.append(f"known issue now passing, remove it from the list: {name}")
    report += [f"coverage failure: {p}" for p in problems]
    report.append(f"{passed} passed, {len(failed)} failed")

    text = "\n".join(report)
    (OUT / "report.txt").write_text(version + "\n" + text + "\n")
    print(text)
    return 1 if failed or problems else 0


if __name__ == "__main__":
    sys.exit(main())
