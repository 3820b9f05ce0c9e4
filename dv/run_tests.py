#!/usr/bin/env python3
"""Run the tests listed in dv/tests.list with the simulator command given by the make include."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import shlex
import signal
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent

# lines by which the testbenches report a failed check, and their closing count of failed checks
TESTBENCH_FAILURE = r"^(ERROR|check failed:|mismatch:|survey:|TEST FAILED:)"
CLOSING_COUNT = re.compile(r"\b(\d+) checks failed\s*$")


def read_list(path):
    tests = []
    preps = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        words = shlex.split(line)
        if words[0] == "prep":
            preps.setdefault(words[1], []).append(" ".join(words[2:]))
            continue
        if len(words) < 4:
            sys.exit(f"{path.name}:{number}: expected name, tier, file list and top")
        name, tier, filelist, top = words[:4]
        tests.append(dict(name=name, tier=tier, filelist=filelist, top=top, args=words[4:]))
    names = [t["name"] for t in tests]
    if len(names) != len(set(names)):
        sys.exit(f"{path.name}: a test name is listed twice")
    for name in preps:
        if name not in names:
            sys.exit(f"{path.name}: prep for unknown test {name}")
    return tests, preps


def read_known(path, tests):
    """Listed names with their reason and expected failures; a name without one is a target or a feature."""
    known = {}
    name = None
    if not path.exists():
        return known
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        if not line[0].isspace():
            name, _, reason = line.partition(" ")
            if name in known:
                sys.exit(f"{path.name}:{number}: {name} is listed twice")
            known[name] = dict(reason=reason.strip(), expect=[])
            continue
        keyword, _, pattern = line.strip().partition(" ")
        if keyword != "expect" or not pattern.strip() or name is None:
            sys.exit(f"{path.name}:{number}: expected an indented line 'expect PATTERN' below a listed test")
        try:
            known[name]["expect"].append(re.compile(pattern.strip()))
        except re.error as error:
            sys.exit(f"{path.name}:{number}: {error}")
    names = {t["name"] for t in tests}
    for name, entry in known.items():
        if entry["expect"] and name not in names:
            sys.exit(f"{path.name}: {name} has an expected failure but is not a test of tests.list")
        if name in names and not entry["expect"]:
            sys.exit(f"{path.name}: {name} is a test of tests.list but has no expected failure")
    return known


def other_failures(entry, code, text, simulator_failure, fail_status):
    """Everything a listed test shows besides its expected failures, empty if it failed exactly as listed."""
    failure = re.compile(f"{TESTBENCH_FAILURE}|{simulator_failure}")
    others = []
    if code not in (0, fail_status):
        others.append(f"exit {code}")

    verdicts = [line.strip() for line in text.splitlines() if line.strip() in ("TEST PASSED", "TEST FAILED")]
    if verdicts != ["TEST FAILED"]:
        others.append("verdict lines: " + (", ".join(verdicts) if verdicts else "none"))

    lines = [line.strip() for line in text.splitlines() if failure.search(line)]
    shown = [line for line in lines if not CLOSING_COUNT.search(line)]
    others += [line for line in shown if not any(p.search(line) for p in entry["expect"])]
    others += [f"not shown: {p.pattern}" for p in entry["expect"] if not any(p.search(line) for line in shown)]

    # the unit testbenches print only their first 20 or 40 failures
    for line in lines:
        match = CLOSING_COUNT.search(line)
        if match and int(match.group(1)) > len(shown):
            others.append(f"{match.group(1)} checks failed, {len(shown)} shown")
    return others


def judge(result, known, simulator_failure, fail_status):
    """Tag a result, and note what a listed test showed beyond its expected failures."""
    entry = known.get(result["name"])
    result["others"] = []
    if result["passed"]:
        result["tag"] = "PASS"
    elif entry is None:
        result["tag"] = "FAIL"
    else:
        if result["code"] is None:
            result["others"] = [result["why"]]
        else:
            result["others"] = other_failures(entry, result["code"], result["text"], simulator_failure, fail_status)
        result["tag"] = "FAIL" if result["others"] else "KNOWN"
        if result["others"]:
            result["why"] += ", not as listed"
    return result


def report_known(results, known, note=""):
    lines = []
    for result in sorted(results, key=lambda result: result["name"]):
        name = result["name"]
        if name not in known:
            continue
        if result["tag"] == "KNOWN":
            lines.append(f"known issue, failing as listed{note}: {name}: {known[name]['reason']}")
        elif result["tag"] == "PASS":
            lines.append(f"known issue now passing, remove it from the list: {name}")
        else:
            lines.append(f"known issue failing otherwise, this fails the run: {name}: {known[name]['reason']}")
            lines += [f"  expected: {p.pattern}" for p in known[name]["expect"]]
            lines += [f"  also: {line}" for line in result["others"][:20]]
            if len(result["others"]) > 20:
                lines.append(f"  and {len(result['others']) - 20} more")
    return lines


def kill_tree(pid):
    for children in pathlib.Path(f"/proc/{pid}/task").glob("*/children"):
        for child in children.read_text().split():
            kill_tree(int(child))
    try:
        os.kill(pid, signal.SIGKILL)
    except ProcessLookupError:
        pass


def run_command(command, out, env, timeout):
    """Exit code of a command; on a time-out the command and everything it started are killed."""
    # the simulator started by the shell would outlive a kill of the shell alone
    process = subprocess.Popen(command, shell=isinstance(command, str), cwd=ROOT, env=env, stdout=out,
                               stderr=subprocess.STDOUT)
    try:
        return process.wait(timeout=timeout)
    except subprocess.TimeoutExpired:
        kill_tree(process.pid)
        process.wait()
        raise


def render(test, seed, build):
    params = []
    others = []
    for word in test["args"]:
        if word.startswith("param:"):
            name, _, value = word[len("param:"):].partition("=")
            params.append(os.environ["ERH_PARAM_FMT"].format(name=name, value=value))
        else:
            others.append(word)
    command = os.environ["ERH_SIM_CMD"].format(
        filelist=test["filelist"], top=test["top"], seed=seed, build=build,
        args=" ".join(params + others))
    return command


def run_one(test, preps, seed, timeout):
    build = ROOT / "build" / "tests" / test["name"]
    build.mkdir(parents=True, exist_ok=True)
    log = build / "run.log"
    env = dict(os.environ, ERH_TEST_BUILD=str(build))
    start = time.time()
    result = dict(name=test["name"], passed=False, code=None, text="")
    with open(log, "w") as out:
        try:
            for command in preps.get(test["name"], []):
                out.write(f"$ {command}\n")
                out.flush()
                if run_command(command, out, env, timeout) != 0:
                    return dict(result, why="prep failed", seconds=time.time() - start)
            command = render(test, seed, build)
            out.write(f"$ {command}\n")
            out.flush()
            code = run_command(command, out, env, timeout)
        except subprocess.TimeoutExpired:
            return dict(result, why="wall-clock time-out", seconds=time.time() - start)
    text = log.read_text(errors="replace")
    passed = code == 0 and "TEST PASSED" in text and "TEST FAILED" not in text
    why = "" if passed else f"exit {code}" + ("" if "TEST PASSED" in text else ", no pass line")
    return dict(result, passed=passed, why=why, code=code, text=text, seconds=time.time() - start)


def parse_options():
    parser = argparse.ArgumentParser()
    parser.add_argument("--tiers", default="unit top")
    parser.add_argument("--only", default="")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=1200)
    return parser.parse_args()


def select(options):
    """Tests of the chosen tiers and names, the prep commands of all tests and the known issues."""
    tests, preps = read_list(ROOT / "dv" / "tests.list")
    known = read_known(ROOT / "dv" / "known_issues.list", tests)
    tiers = options.tiers.split()
    names = options.only.split()
    chosen = [t for t in tests if t["tier"] in tiers and (not names or t["name"] in names)]
    missing = sorted(set(names) - {t["name"] for t in chosen})
    if missing:
        sys.exit(f"not a test of tiers {options.tiers}: {' '.join(missing)}")
    return chosen, preps, known


def main():
    options = parse_options()
    chosen, preps, known = select(options)
    if not chosen:
        sys.exit("no test selected")
    simulator_failure = os.environ["ERH_SIM_FAILURE"]
    fail_status = int(os.environ["ERH_SIM_FAIL_STATUS"])

    results = []
    with concurrent.futures.ThreadPoolExecutor(options.jobs) as pool:
        futures = [pool.submit(run_one, t, preps, options.seed, options.timeout) for t in chosen]
        for future in concurrent.futures.as_completed(futures):
            result = judge(future.result(), known, simulator_failure, fail_status)
            print(f"{result['tag']:5} {result['name']:40} {result['seconds']:7.1f} s {result['why']}", flush=True)
            results.append(result)

    failed = [r for r in results if r["tag"] == "FAIL"]
    passed = sum(1 for r in results if r["tag"] == "PASS")
    for line in report_known(results, known):
        print(line)
    print(f"known issues: {sum(1 for r in results if r['tag'] == 'KNOWN')} failing as listed in dv/known_issues.list")
    print(f"{passed} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
