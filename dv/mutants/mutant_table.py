# Mutant table file

import pathlib

COLUMNS = ["id", "unit", "file", "old", "new", "kind", "test", "status", "operator", "note"]
KINDS = ("control", "data")

# Row status
#   open        drawn, run on every call
#   waived      survives for the reason in note, at most two rows
#   equivalent  proved equal to the RTL, the proof named in note
#   gone        its line is no longer in the file
#   no-build    the changed file does not compile
STATUSES = ("open", "waived", "equivalent", "gone", "no-build")
RUNNABLE = ("open",)
MAX_WAIVED = 2

HEADER = """\
# Mutants of the slice RTL
#
# Every row below is a deliberate test bug. run.py applies one row at a time
# to a copy of the repository under build/mutants/<id>/ and runs the row's
# test there. No row is ever applied to rtl/, and the product has no switch
# that turns a fault on.
#
# Rows are drawn by draw.py and never redrawn. A row leaves the table only
# as gone (its line no longer exists) or no-build (the change does not
# compile). Later draws only add rows. Columns are separated by tabs. old is
# the exact source line without its indentation and new is its replacement.
# A waived row (at most two) or an equivalent row gives its reason or proof
# in note.
"""


class TableError(Exception):
    pass


def read(path):
    path = pathlib.Path(path)
    if not path.is_file():
        raise TableError(f"{path}: no such table")

    rows = []
    header_seen = False
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if not header_seen:
            if fields != COLUMNS:
                raise TableError(f"{path}:{number}: header must be {' '.join(COLUMNS)}")
            header_seen = True
            continue
        if len(fields) != len(COLUMNS):
            raise TableError(f"{path}:{number}: {len(fields)} fields, {len(COLUMNS)} expected")
        row = dict(zip(COLUMNS, fields))
        if row["kind"] not in KINDS:
            raise TableError(f"{path}:{number}: kind {row['kind']!r} is not one of {KINDS}")
        if row["status"] not in STATUSES:
            raise TableError(f"{path}:{number}: status {row['status']!r} is not one of {STATUSES}")
        if row["status"] in ("waived", "equivalent") and not row["note"].strip():
            raise TableError(f"{path}:{number}: a {row['status']} row needs its reason in note")
        rows.append(row)

    if not header_seen:
        raise TableError(f"{path}: no header line")

    # Check ids
    ids = [row["id"] for row in rows]
    duplicates = sorted({name for name in ids if ids.count(name) > 1})
    if duplicates:
        raise TableError(f"{path}: repeated ids {' '.join(duplicates)}")

    waived = [row["id"] for row in rows if row["status"] == "waived"]
    if len(waived) > MAX_WAIVED:
        raise TableError(f"{path}: {len(waived)} rows waived ({' '.join(waived)}), at most {MAX_WAIVED}")
    return rows


def write(path, rows):
    path = pathlib.Path(path)
    path.parent.mkdir(parents=True, exist_ok=True)
    lines = [HEADER.rstrip("\n"), "\t".join(COLUMNS)]
    for row in rows:
        for column in COLUMNS:
            if "\t" in row[column] or "\n" in row[column]:
                raise TableError(f"{row['id']}: tab or newline in {column}")
        lines.append("\t".join(row[column] for column in COLUMNS))
    path.write_text("\n".join(lines) + "\n")


def id_number(name):
    if not (name.startswith("M") and name[1:].isdigit()):
        raise TableError(f"bad mutant id {name!r}")
    return int(name[1:])


def id_name(number):
    return f"M{number:02d}"
