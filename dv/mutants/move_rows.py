"""Find the new line of every mutant row whose old text left its line.

A row moves only when its old text is on exactly one line of the file now, or
when --line ID=LINE names the line and the text is there. Rows with several
candidate lines, or none, are listed and left alone. With --write the table is
rewritten with the moved line numbers and nothing else changed.
"""

import argparse
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
TABLE = REPO / "dv" / "mutants" / "mutants.tsv"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--line", action="append", default=[], metavar="ID=LINE",
                        help="new line of a row, for example M21=312")
    parser.add_argument("--write", action="store_true")
    args = parser.parse_args()
    given = dict(item.split("=", 1) for item in args.line)

    table = TABLE.read_text().splitlines(keepends=True)
    header = next(i for i, text in enumerate(table) if text.startswith("id\t"))
    columns = table[header].rstrip("\n").split("\t")
    status = 0
    for number in range(header + 1, len(table)):
        fields = table[number].rstrip("\n").split("\t")
        row = dict(zip(columns, fields))
        path = REPO / row["file"]
        lines = path.read_text().splitlines() if path.is_file() else []
        line = int(row["line"])
        if 0 < line <= len(lines) and row["old"] in lines[line - 1]:
            continue

        hits = [n for n, text in enumerate(lines, 1) if row["old"] in text]
        if row["id"] in given:
            target = int(given[row["id"]])
            if target not in hits:
                print(f"{row['id']}: the old text is not on line {target} of {row['file']}")
                status = 1
                continue
        elif len(hits) == 1:
            target = hits[0]
        else:
            where = ", ".join(map(str, hits)) if hits else "no line"
            print(f"{row['id']}: {row['file']}:{line} is stale, old text on {where}")
            status = 1
            continue

        print(f"{row['id']}: {row['file']} line {line} -> {target}")
        fields[columns.index("line")] = str(target)
        table[number] = "\t".join(fields) + "\n"

    if args.write:
        TABLE.write_text("".join(table))
    return status


if __name__ == "__main__":
    sys.exit(main())
