# Mutant table access

import os
import shutil
import sys

SOURCES = ["rtl", "dv", "sw"]

COLUMNS = ["id", "unit", "file", "line", "occurrence", "class", "operator",
           "old", "new", "test", "status", "note"]


def read(path):
    header, rows = [], []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, start=1):
            line = line.rstrip("\n")
            if not rows and (line.startswith("#") or not line or line.split("\t") == COLUMNS):
                header.append(line)
                continue
            fields = line.split("\t")
            if len(fields) != len(COLUMNS):
                raise SystemExit(f"{path}:{number}: {len(fields)} fields, not {len(COLUMNS)}")
            rows.append(dict(zip(COLUMNS, fields)))
    return header, rows


def write(path, header, rows):
    with open(path, "w", encoding="utf-8") as handle:
        for line in header:
            handle.write(line + "\n")
        for row in rows:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")


def find(lines, row):
    """Return the index of the row's line in lines, or None once it is gone.

    The recorded line number is tried first, then the k-th of n lines with the
    same text, which still finds a line after others have moved around it.
    """
    matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    k, n = (int(part) for part in row["occurrence"].split("/"))
    if int(row["line"]) - 1 in matches:
        return int(row["line"]) - 1
    if len(matches) == 1:
        return matches[0]
    if len(matches) == n:
        return matches[k - 1]
    return None


def apply(row, folder):
    """Copy the sources into folder, apply the row and return its line number, or None once it is gone."""
    shutil.rmtree(folder, ignore_errors=True)
    for name in SOURCES:
        shutil.copytree(name, os.path.join(folder, name))
    path = os.path.join(folder, row["file"])
    if not os.path.isfile(path):
        return None
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    index = find(lines, row)
    if index is None:
        return None
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))
    return index + 1


# Apply one row to a copy, for proofs and debugging
if __name__ == "__main__":
    if len(sys.argv) != 4:
        sys.exit("usage: table.py TABLE ID FOLDER")
    rows = [row for row in read(sys.argv[1])[1] if row["id"] == sys.argv[2]]
    if not rows:
        sys.exit(f"{sys.argv[1]} has no row {sys.argv[2]}")
    number = apply(rows[0], sys.argv[3])
    if number is None:
        sys.exit(f"{sys.argv[2]}: no line of {rows[0]['file']} reads as the row's old text")
    print(f"{sys.argv[2]}: {rows[0]['file']}:{number} changed in {sys.argv[3]}")
