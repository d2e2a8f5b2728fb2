#!/usr/bin/env python3
"""Write the file of one row of the mutant table with the row's line replaced, as the gate of a proof,
or list the rows proved equivalent with their proof configs."""

import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "scripts"))

from mutants import read_table  # noqa: E402

PROOF = re.compile(r"\bproof (formal/eqy/[\w.]+\.(?:eqy|sby))\b")


def proofs():
    failed = False
    for row in read_table():
        if not row["status"].startswith("equivalent"):
            continue
        found = PROOF.search(row["status"])
        if not found or not (ROOT / found.group(1)).is_file():
            print(f"error: {row['id']}: no proof config in formal/eqy is named by its status", file=sys.stderr)
            failed = True
            continue
        print(row["id"], row["file"], found.group(1))
    sys.exit(failed)


def main():
    if sys.argv[1:] == ["--proofs"]:
        proofs()
    if len(sys.argv) != 3:
        sys.exit("usage: mutant.py <row id> <output file>\n       mutant.py --proofs")
    row_id, output = sys.argv[1:]
    rows = {row["id"]: row for row in read_table()}
    if row_id not in rows:
        sys.exit(f"error: no row {row_id} in the mutant table")
    row = rows[row_id]

    # the same replacement as the mutant runs make
    lines = (ROOT / row["file"]).read_text().split("\n")
    found = [index for index, line in enumerate(lines) if line.strip() == row["old"]]
    if len(found) != 1:
        sys.exit(f"error: {row_id}: the line is not found exactly once in {row['file']}")
    line = lines[found[0]]
    lines[found[0]] = line[:len(line) - len(line.lstrip())] + row["new"]

    output = Path(output)
    output.parent.mkdir(parents=True, exist_ok=True)
    output.write_text("\n".join(lines))


if __name__ == "__main__":
    main()
