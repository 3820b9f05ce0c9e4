#!/usr/bin/env python3
"""Draw one-line RTL faults for a unit and append them to mutants.tsv.

Lines are drawn with shuf from a fixed seed. Each drawn line takes the first
operator of OPERATORS that applies to it. Rows are only ever appended.
"""

import argparse
import pathlib
import re
import subprocess

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"

# fixed operator list: pattern, replacement
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!-])>(?![>=])", ">="),
    (r"(?<=\S) \+ (?=\S)", " - "),
    (r"(?<=\S) - (?=\S)", " + "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<=if \()(?!!)", "!"),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r" \^ ", " & "),
]

CONTROL = re.compile(r"\bif\b|\bcase\b|state|_valid|_ready|_last|_first|_en\b|_done|_busy|_full|_empty|_ptr|_req|_ack|_take|_release|_start|_step")
SKIP = re.compile(r"^\s*(//|/\*|\*|`|module|endmodule|input|output|parameter|localparam|wire|reg|genvar|integer|function|endfunction|begin\s*$|end\s*$|\)|\.)")


def candidates(path):
    rows = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if SKIP.match(text) or not text.strip():
            continue
        for pattern, replacement in OPERATORS:
            match = re.search(pattern, text)
            if match:
                new = text[:match.start()] + replacement + text[match.end():]
                kind = "control" if CONTROL.search(text) else "data"
                rows.append((number, text, new, kind))
                break
    return rows


def shuffled(items, seed):
    listing = "\n".join(str(i) for i in range(len(items))) + "\n"
    source = subprocess.run(["bash", "-c", f"yes {seed} | head -c 65536"], capture_output=True).stdout
    source_file = ROOT / "build" / "mutants" / "random_source"
    source_file.parent.mkdir(parents=True, exist_ok=True)
    source_file.write_bytes(source)
    order = subprocess.run(["shuf", f"--random-source={source_file}"], input=listing,
                           capture_output=True, text=True, check=True).stdout.split()
    return [items[int(i)] for i in order]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--test", required=True)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--seed", default="erhu")
    parser.add_argument("files", nargs="+")
    options = parser.parse_args()

    existing = TABLE.read_text().splitlines() if TABLE.exists() else []
    header = "id\tunit\tfile\tline\tkind\told\tnew\ttest"
    if not existing:
        existing = [header]
    next_id = 1 + max((int(line.split("\t")[0][1:]) for line in existing[1:] if line.strip()), default=0)
    pool = []
    for name in options.files:
        for number, old, new, kind in candidates(ROOT / name):
            pool.append((name, number, old, new, kind))
    pool = shuffled(pool, options.seed + options.unit)
    wanted = {"control": (options.count + 1) // 2, "data": options.count // 2}
    rows = []
    for name, number, old, new, kind in pool:
        if wanted[kind] > 0:
            wanted[kind] -= 1
            rows.append(f"M{next_id:02d}\t{options.unit}\t{name}\t{number}\t{kind}\t{old.strip()}\t{new.strip()}\t{options.test}")
            next_id += 1
    TABLE.write_text("\n".join(existing + rows) + "\n")
    print("\n".join(rows))


if __name__ == "__main__":
    main()
