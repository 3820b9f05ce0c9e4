#!/usr/bin/env python3
"""Apply each fault of mutants.tsv to a copy of the tree and run its test there.

A fault is killed when its test builds, runs and fails. A build error or a
wall-clock time-out is not a kill.
"""

import argparse
import concurrent.futures
import os
import pathlib
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WAIVED = ROOT / "dv" / "mutants" / "waived.tsv"
PROVED = ROOT / "dv" / "mutants" / "proved.tsv"
COPY_DIRS = ["rtl", "dv", "model", "tools"]


def load(path):
    if not path.exists():
        return []
    lines = path.read_text().splitlines()
    header = lines[0].split("\t")
    return [dict(zip(header, line.split("\t"))) for line in lines[1:] if line.strip()]


def run_row(row, timeout):
    work = ROOT / "build" / "mutants" / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    for name in COPY_DIRS:
        shutil.copytree(ROOT / name, work / name, ignore=shutil.ignore_patterns("__pycache__"))
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        return row["id"], "line gone"
    lines[number - 1] = lines[number - 1].replace(row["old"], row["new"])
    target.write_text("".join(lines))
    result = subprocess.run([sys.executable, "dv/run_tests.py", "--only", row["test"], "--jobs", "1",
                             "--timeout", str(timeout)], cwd=work, capture_output=True, text=True)
    log_path = work / "build" / "tests" / row["test"] / "run.log"
    log = log_path.read_text(errors="replace") if log_path.exists() else ""
    if "wall-clock time-out" in result.stdout:
        return row["id"], "time-out"
    if result.returncode == 0:
        return row["id"], "survived"
    ran = "TEST FAILED" in log or "TEST PASSED" in log or "Assertion" in log or "assert" in log.lower()
    return row["id"], "killed" if ran else "build error"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--only", default="", help="ids or units, separated by spaces or commas")
    options = parser.parse_args()
    rows = load(TABLE)
    chosen = set(options.only.replace(",", " ").split())
    if chosen:
        rows = [row for row in rows if row["id"] in chosen or row["unit"] in chosen]
        if not rows:
            sys.exit(f"no mutant matches {options.only}")
    waived = {row["id"]: row["reason"] for row in load(WAIVED)}
    proved = {row["id"] for row in load(PROVED)}
    if len(waived) > 2:
        sys.exit("more than two waivers")
    if not rows:
        sys.exit("no mutants listed")
    outcome = {}
    with concurrent.futures.ThreadPoolExecutor(options.jobs) as pool:
        for identifier, verdict in pool.map(lambda r: run_row(r, options.timeout), rows):
            outcome[identifier] = verdict
            print(f"{identifier} {verdict}", flush=True)
    accounted = set(waived) | proved
    bad = [i for i, v in outcome.items() if v in ("build error", "time-out")
           or (v == "survived" and i not in accounted)]
    gone = [i for i, v in outcome.items() if v == "line gone"]
    killed = sum(1 for v in outcome.values() if v == "killed")
    survived_proved = sorted(i for i, v in outcome.items() if v == "survived" and i in proved)
    print(f"killed {killed} of {len(rows)}, proved equivalent {len(survived_proved)} (checked by make equiv), "
          f"waived {len(waived)}, line gone {len(gone)}")
    print(f"{killed} passed, {len(bad)} failed")
    return 1 if bad or gone else 0


if __name__ == "__main__":
    sys.exit(main())
