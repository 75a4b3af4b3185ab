#!/usr/bin/env python3
# Draw mutation lines

import argparse
import hashlib
import os
import subprocess
import sys
import tempfile

import operators
import table

# Units of each block and the testbench folder that covers each
UNIT_TESTS = {
    "imc": {
        "up": "dv/unit/tracker",
        "meta": "dv/unit/meta",
        "alloc": "dv/unit/alloc",
        "mig": "dv/unit/mig",
        "dn": "dv/unit/dn",
        "regs": "dv/unit/regs",
        "codec": "dv/unit/codec",
    },
    "mee": {
        "up": "dv/mee/unit/up",
        "ctr": "dv/mee/unit/ctr",
        "tag": "dv/mee/unit/tag",
        "aes": "dv/mee/unit/aes",
        "hash": "dv/mee/unit/hash",
        "rekey": "dv/mee/unit/rekey",
        "dn": "dv/mee/unit/dn",
        "regs": "dv/mee/unit/regs",
    },
}

SEED = "onehunga-imc mutants"
CONTROL_SHARE = 15
DATA_SHARE = 15


def root_dir():
    return os.path.abspath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))


def random_source(path, seed, size=1 << 20):
    """Write a fixed byte stream for shuf, SHA-256 over a counter."""
    with open(path, "wb") as handle:
        counter = 0
        written = 0
        while written < size:
            block = hashlib.sha256(f"{seed}:{counter}".encode()).digest()
            handle.write(block)
            written += len(block)
            counter += 1


def pick(seed, key, count):
    digest = hashlib.sha256(f"{seed}:{key}".encode()).digest()
    return int.from_bytes(digest[:8], "big") % count


def candidates(root, block):
    """List every line that some operator applies to, with its class."""
    found = []
    rtl = table.BLOCKS[block]["rtl"]
    for unit in UNIT_TESTS[block]:
        folder = os.path.join(root, rtl, unit)
        for name in sorted(os.listdir(folder)):
            if not name.endswith(".sv") or name.endswith("_pkg.sv"):
                continue
            relative = f"{rtl}/{unit}/{name}"
            with open(os.path.join(root, relative), encoding="utf-8") as handle:
                lines = handle.read().split("\n")
            for number, info in operators.scan(lines):
                choices = operators.mutations(info["text"], info)
                if choices:
                    kind = "control" if info.get("control") else "data"
                    found.append((unit, relative, number, kind, info, choices))
    return found


def main():
    parser = argparse.ArgumentParser(description="Draw mutation lines into the table")
    parser.add_argument("--control", type=int, default=CONTROL_SHARE,
                        help="control rows the table should hold")
    parser.add_argument("--data", type=int, default=DATA_SHARE,
                        help="datapath rows the table should hold")
    parser.add_argument("--prune", action="store_true",
                        help="drop rows recorded as not building or gone before filling")
    parser.add_argument("--tree", default=root_dir(),
                        help="source tree to draw from, the project root by default")
    parser.add_argument("--list", action="store_true", help="print the eligible lines and stop")
    parser.add_argument("--block", choices=sorted(table.BLOCKS), default="imc",
                        help="block whose table is drawn, the controller by default")
    args = parser.parse_args()

    root = os.path.abspath(args.tree)
    block = args.block
    prefix = table.BLOCKS[block]["prefix"]
    rows = table.load(block=block)
    if args.prune:
        for row in rows:
            if row["result"] in ("build error", "gone"):
                print(f"draw: {row['id']} leaves the table ({row['result']})")
        rows = [row for row in rows if row["result"] not in ("build error", "gone")]
    pool = candidates(root, block)
    print(f"draw: {len(pool)} eligible lines in {len(UNIT_TESTS[block])} units")
    if args.list:
        for unit, relative, number, kind, info, choices in pool:
            print(f"{relative}:{number}\t{kind}\t{','.join(choices)}")
        return 0

    # Shuffle the eligible lines once, with a fixed byte stream
    keys = {f"{entry[1]}:{entry[2]}": entry for entry in pool}
    with tempfile.TemporaryDirectory() as scratch:
        source = os.path.join(scratch, "random")
        random_source(source, SEED)
        listing = "\n".join(sorted(keys)) + "\n"
        shuffled = subprocess.run(
            ["shuf", f"--random-source={source}"],
            input=listing, capture_output=True, text=True, check=True,
        ).stdout.split()

    # Fill each class up to its share, skipping lines already in the table
    taken = {(row["file"], row["line"]) for row in rows}
    taken_text = {(row["file"], row["old"]) for row in rows}
    need = {
        "control": args.control - sum(row["class"] == "control" for row in rows),
        "data": args.data - sum(row["class"] == "data" for row in rows),
    }
    next_id = 1 + max((int(row["id"][len(prefix):]) for row in rows), default=0)
    added = 0
    for key in shuffled:
        unit, relative, number, kind, info, choices = keys[key]
        old = info["text"].strip()
        if need[kind] <= 0 or (relative, number) in taken or (relative, old) in taken_text:
            continue
        names = list(choices)
        operator = names[pick(SEED, key, len(names))]
        variants = choices[operator]
        new = variants[pick(SEED, key + ":" + operator, len(variants))].strip()
        rows.append({
            "id": f"{prefix}{next_id:02d}",
            "unit": unit,
            "file": relative,
            "line": number,
            "class": kind,
            "operator": operator,
            "test": UNIT_TESTS[block][unit],
            "old": old,
            "new": new,
            "result": "not run",
            "note": "-",
        })
        print(f"draw: {prefix}{next_id:02d} {relative}:{number} {kind} {operator}")
        taken.add((relative, number))
        taken_text.add((relative, old))
        need[kind] -= 1
        next_id += 1
        added += 1

    if any(count > 0 for count in need.values()):
        print(f"draw: not enough eligible lines, still short {need}", file=sys.stderr)
        return 1
    table.save(rows, block=block)
    print(f"draw: {added} rows added, {len(rows)} in the table")
    return 0


if __name__ == "__main__":
    sys.exit(main())
