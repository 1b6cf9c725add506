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


# Replace the row's line, found exactly once by its text, keeping its indentation.
# Returns the new text, or the verdict gone or no-build.
def mutate(row, text):
    lines = text.split("\n")
    hits = [n for n, line in enumerate(lines) if line.strip() == row["old"]]
    if len(hits) != 1:
        return "gone" if not hits else "no-build"
    line = lines[hits[0]]
    lines[hits[0]] = line[: len(line) - len(line.lstrip())] + row["new"]
    return "\n".join(lines)
