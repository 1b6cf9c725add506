#!/usr/bin/env python3
# Mutant copy of one RTL file, for an equivalence proof

import argparse
import pathlib
import re
import sys

sys.dont_write_bytecode = True
import mutant_table


def main():
    parser = argparse.ArgumentParser(description="write one row's file with the fault applied and the module renamed")
    parser.add_argument("--table", required=True)
    parser.add_argument("--id", required=True)
    parser.add_argument("--source", required=True, help="the unchanged RTL file of the row")
    parser.add_argument("--out", required=True, help="file to write")
    args = parser.parse_args()

    # Find the row
    _, rows = mutant_table.read(args.table)
    row = next((row for row in rows if row["id"] == args.id), None)
    if row is None:
        raise SystemExit(f"mutant_copy: no row {args.id} in {args.table}")
    source = pathlib.Path(args.source)
    if source.name != pathlib.Path(row["file"]).name:
        raise SystemExit(f"mutant_copy: {args.id} changes {row['file']}, not {source}")

    # Apply the fault, then rename the module so both copies can be read together
    text = mutant_table.mutate(row, source.read_text())
    if text in ("gone", "no-build"):
        raise SystemExit(f"mutant_copy: {args.id}: {text}")
    module = source.stem
    renamed, count = re.subn(rf"^module {module}\b", f"module {module}_{args.id.lower()}", text, flags=re.M)
    if count != 1:
        raise SystemExit(f"mutant_copy: module {module} not declared once in {source}")
    pathlib.Path(args.out).write_text(renamed)
    print(f"mutant_copy: {args.id} applied to {source.name}, module {module}_{args.id.lower()}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
