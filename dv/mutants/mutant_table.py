# Mutant table file

import pathlib

COLUMNS = ["id", "unit", "file", "old", "new", "kind", "test", "status", "operator", "note"]
STATUSES = ("open", "killed", "survived", "waived", "equivalent", "gone", "no-build")
RUNNABLE = ("open", "killed", "survived")
MAX_WAIVED = 2


def read(path):
    lines = pathlib.Path(path).read_text().splitlines()
    header = [line for line in lines if line.startswith("#")]
    body = [line.split("\t") for line in lines if line.strip() and not line.startswith("#")]
    if not body or body[0] != COLUMNS:
        raise SystemExit(f"{path}: header must be {' '.join(COLUMNS)}")

    # Check each row
    rows = []
    for fields in body[1:]:
        row = dict(zip(COLUMNS, fields))
        if len(fields) != len(COLUMNS) or row["status"] not in STATUSES:
            raise SystemExit(f"{path}: bad row {fields[0]}")
        if row["status"] in ("waived", "equivalent") and not row["note"]:
            raise SystemExit(f"{path}: {row['id']} needs its reason in note")
        rows.append(row)
    if sum(row["status"] == "waived" for row in rows) > MAX_WAIVED:
        raise SystemExit(f"{path}: more than {MAX_WAIVED} rows waived")
    return header, rows


def write(path, header, rows):
    lines = header + ["\t".join(COLUMNS)] + ["\t".join(row[name] for name in COLUMNS) for row in rows]
    pathlib.Path(path).write_text("\n".join(lines) + "\n")
