# Mutation table reader and writer

import os

COLUMNS = ["id", "unit", "file", "line", "class", "operator", "test", "old", "new", "result", "note"]

# Tables of the blocks: file, row id prefix, RTL folder of the units and folder of the copies
BLOCKS = {
    "imc": {"table": "mutants.tsv", "prefix": "M", "rtl": "rtl", "copies": "build/mutants"},
    "mee": {"table": "mee_mutants.tsv", "prefix": "E", "rtl": "rtl/mee", "copies": "build/mutants/mee"},
}

HEAD = """\
# Mutation table
#
# Every row below is a deliberate bug for measuring the tests. It is applied only to a
# copy of the RTL tree under {copies}/<id>/ and never to rtl/ or to the product.
#
# Rows are drawn by dv/mutants/draw.py from a fixed seed and were committed before any
# mutant ran. The result and note columns are filled in by dv/mutants/run.py --record.
# A row leaves the table only when its mutant does not build or its line is gone, and
# later draws only add rows.
#
# class: control (transitions, enables, handshakes, compares in conditions) or data.
# test: the testbench expected to catch the fault.
# result: killed, survived, build error, time-out, gone or not run.
# note: for a survivor, the equivalence proof or the reason for a waiver.
"""


def table_path(block="imc"):
    return os.path.join(os.path.dirname(os.path.abspath(__file__)), BLOCKS[block]["table"])


def load(path=None, block="imc"):
    path = path or table_path(block)
    rows = []
    if not os.path.exists(path):
        return rows
    with open(path, encoding="utf-8") as handle:
        header = None
        for line in handle:
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            fields = line.split("\t")
            if header is None:
                header = fields
                if header != COLUMNS:
                    raise ValueError(f"unexpected table columns: {header}")
                continue
            if len(fields) != len(COLUMNS):
                raise ValueError(f"row with {len(fields)} fields: {line}")
            row = dict(zip(COLUMNS, fields))
            row["line"] = int(row["line"])
            rows.append(row)
    return rows


def save(rows, path=None, block="imc"):
    path = path or table_path(block)
    with open(path, "w", encoding="utf-8") as handle:
        handle.write(HEAD.format(copies=BLOCKS[block]["copies"]))
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            fields = [str(row[column]) for column in COLUMNS]
            for field in fields:
                if "\t" in field or "\n" in field:
                    raise ValueError(f"tab or newline in row {row['id']}")
            handle.write("\t".join(fields) + "\n")
