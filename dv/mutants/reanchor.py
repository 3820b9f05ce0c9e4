#!/usr/bin/env python3
"""Move each row of mutants.tsv to the line that now holds its old text.

Edits above a drawn line shift it. A row whose old text is still in its file
is moved to the nearest line with exactly that text; a row whose text is gone
is left as it is, and the mutant run reports it as gone.
"""

import pathlib

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"


def main():
    lines = TABLE.read_text().splitlines()
    header = lines[0].split("\t")
    out = [lines[0]]
    for line in lines[1:]:
        if not line.strip():
            continue
        row = dict(zip(header, line.split("\t")))
        text = (ROOT / row["file"]).read_text().splitlines()
        number = int(row["line"])
        if number > len(text) or text[number - 1].strip() != row["old"]:
            matches = [n for n, t in enumerate(text, 1) if t.strip() == row["old"]]
            if matches:
                moved = min(matches, key=lambda n: abs(n - number))
                print(f"{row['id']}: {row['file']} line {number} -> {moved}")
                row["line"] = str(moved)
            else:
                print(f"{row['id']}: old text no longer in {row['file']}")
        out.append("\t".join(row[name] for name in header))
    TABLE.write_text("\n".join(out) + "\n")


if __name__ == "__main__":
    main()
