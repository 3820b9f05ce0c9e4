#!/usr/bin/env python3
"""Run the tests listed in dv/tests.list with the simulator command given by the make include."""

import argparse
import concurrent.futures
import os
import pathlib
import shlex
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent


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


def read_known(path):
    known = {}
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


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
    with open(log, "w") as out:
        try:
            for command in preps.get(test["name"], []):
                out.write(f"$ {command}\n")
                out.flush()
                result = subprocess.run(command, shell=True, cwd=ROOT, env=env, stdout=out,
                                        stderr=subprocess.STDOUT, timeout=timeout)
                if result.returncode != 0:
                    return test["name"], False, "prep failed", time.time() - start
            command = render(test, seed, build)
            out.write(f"$ {command}\n")
            out.flush()
            result = subprocess.run(command, shell=True, cwd=ROOT, env=env, stdout=out,
                                    stderr=subprocess.STDOUT, timeout=timeout)
        except subprocess.TimeoutExpired:
            return test["name"], False, "wall-clock time-out", time.time() - start
    text = log.read_text(errors="replace")
    passed = result.returncode == 0 and "TEST PASSED" in text and "TEST FAILED" not in text
    why = "" if passed else f"exit {result.returncode}" + ("" if "TEST PASSED" in text else ", no pass line")
    return test["name"], passed, why, time.time() - start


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
    known = read_known(ROOT / "dv" / "known_issues.list")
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

    results = []
    with concurrent.futures.ThreadPoolExecutor(options.jobs) as pool:
        futures = [pool.submit(run_one, t, preps, options.seed, options.timeout) for t in chosen]
        for future in concurrent.futures.as_completed(futures):
            name, passed, why, seconds = future.result()
            tag = "PASS" if passed else ("KNOWN" if name in known else "FAIL")
            print(f"{tag:5} {name:40} {seconds:7.1f} s {why}", flush=True)
            results.append((name, passed))

    failed = [n for n, p in results if not p and n not in known]
    known_failed = [n for n, p in results if not p and n in known]
    known_passed = [n for n, p in results if p and n in known]
    passed = sum(1 for _, p in results if p)
    for name in known_failed:
        print(f"known issue, still failing: {name}: {known[name]}")
    for name in known_passed:
        print(f"known issue now passing, remove it from the list: {name}")
    print(f"known issues: {len(known_failed)} failing as listed in dv/known_issues.list")
    print(f"{passed} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
