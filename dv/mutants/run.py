#!/usr/bin/env python3
# Run the mutation table

import argparse
import concurrent.futures
import os
import shlex
import shutil
import subprocess
import sys
import time

import operators
import table

# Units of each block whose own testbench passes, and so whose rows run
JOINED = {
    "imc": ["alloc", "mig", "dn", "regs", "codec", "meta", "up"],
    "mee": ["ctr", "tag", "aes", "hash", "rekey", "dn", "regs", "up"],
}

# Data that a block's testbenches read from outside their own folder
BENCH_DATA = {
    "imc": ["dv/tests/cases"],
    "mee": ["dv/mee/tests/fixtures"],
}

MAX_WAIVED = 2


def root_dir():
    return os.path.abspath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))


def make_copy(source, folder, bench, data=()):
    """Copy the RTL tree, one testbench folder and its data, in the project layout."""
    if os.path.exists(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    shutil.copytree(os.path.join(source, "rtl"), os.path.join(folder, "rtl"))
    for part in [bench] + list(data):
        shutil.copytree(os.path.join(source, part), os.path.join(folder, part))


def locate(lines, number, old):
    """Find the mutated line by its text, at its recorded number or nearest to it."""
    def text(index):
        return operators.strip_comment(lines[index]).strip()

    if 0 < number <= len(lines) and text(number - 1) == old:
        return number - 1
    matches = [index for index in range(len(lines)) if text(index) == old]
    if not matches:
        return None
    return min(matches, key=lambda index: abs(index - (number - 1)))


def apply(folder, row):
    path = os.path.join(folder, row["file"])
    if not os.path.exists(path):
        return None
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    index = locate(lines, row["line"], row["old"])
    if index is None:
        return None
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))
    return index + 1


def bench_name(row_test):
    """Name the runner gives a testbench folder; engine units carry the mee_ prefix."""
    name = row_test.rstrip("/").split("/")[-1]
    return "mee_" + name if row_test.startswith("dv/mee/unit/") else name


def run_bench(folder, bench, args):
    """Build, then run every seed; return (result, detail)."""
    name = bench_name(bench)
    build = shlex.split(args.build) + ["-f", f"{bench}/tb.f", "--top", f"tb_{name}"]
    with open(os.path.join(folder, "build.log"), "w") as log:
        status = subprocess.run(build, cwd=folder, stdout=log, stderr=subprocess.STDOUT).returncode
    if status != 0:
        return "build error", "see build.log"

    env = dict(os.environ, UNIT_TIME_LIMIT=str(args.time_limit))
    for seed in args.seeds.split():
        finished = subprocess.run(
            [args.unit_run, name, seed, "out"], cwd=folder, env=env,
            capture_output=True, text=True,
        )
        with open(os.path.join(folder, f"run.s{seed}.log"), "w") as log:
            log.write(finished.stdout + finished.stderr)
        if finished.returncode == 0:
            continue
        verdict = [line for line in finished.stdout.splitlines() if ": FAIL" in line]
        reason = verdict[0].split("FAIL", 1)[1].split(", log")[0].strip(" ()") if verdict else \
            f"exit status {finished.returncode}"
        if "exit status 124" in reason:
            return "time-out", f"seed {seed}"
        return "killed", f"seed {seed}: {reason}"
    return "survived", f"seeds {args.seeds}"


def run_row(row, args, source, out, data):
    folder = os.path.join(out, row["id"])
    if not row["test"].startswith(("dv/unit/", "dv/mee/unit/")):
        return "error", f"no runner for test {row['test']}"
    make_copy(source, folder, row["test"], data)
    placed = apply(folder, row)
    if placed is None:
        return "gone", "line not found"
    result, detail = run_bench(folder, row["test"], args)
    if placed != row["line"]:
        detail += f", line now {placed}"
    return result, detail


def run_baseline(bench, args, source, out, data):
    folder = os.path.join(out, "base-" + bench_name(bench))
    make_copy(source, folder, bench, data)
    return run_bench(folder, bench, args)


def copies_folder(out, block):
    """Place the copies of a block below the common output folder, as its table header says."""
    relative = os.path.relpath(table.BLOCKS[block]["copies"], table.BLOCKS["imc"]["copies"])
    return os.path.normpath(os.path.join(out, relative))


def run_block(block, args, source):
    """Run the joined rows of one table; return (passed, failed)."""
    out = copies_folder(args.out, block)
    rows = table.load(block=block)
    if not rows:
        print(f"mutants: {block} table is empty or missing")
        return 0, 1
    chosen = [row for row in rows if row["unit"] in JOINED[block]]
    if args.ids:
        chosen = [row for row in chosen if row["id"] in args.ids]
    for row in rows:
        if row not in chosen and not args.ids:
            print(f"{row['id']} {row['unit']}: not run, unit has not joined")
    waived = [row for row in rows if row["note"].startswith("waived:")]
    os.makedirs(out, exist_ok=True)
    start = time.time()

    # Check each testbench unmutated first, so that a kill means the fault
    benches = sorted({row["test"] for row in chosen})
    baseline = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_baseline, bench, args, source, out, BENCH_DATA[block]): bench for bench in benches}
        for future in concurrent.futures.as_completed(futures):
            bench = futures[future]
            baseline[bench] = future.result()
            result, detail = baseline[bench]
            verdict = "pass" if result == "survived" else f"FAIL, {result}"
            print(f"baseline {bench}: {verdict} ({detail})", flush=True)

    # Run the mutants in parallel
    outcome = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {}
        for row in chosen:
            if baseline[row["test"]][0] != "survived":
                outcome[row["id"]] = ("error", f"{row['test']} fails unmutated")
                continue
            futures[pool.submit(run_row, row, args, source, out, BENCH_DATA[block])] = row
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            outcome[row["id"]] = future.result()

    # Report per row, in table order
    passed = failed = 0
    counts = {}
    for row in chosen:
        result, detail = outcome[row["id"]]
        counts[result] = counts.get(result, 0) + 1
        accepted = result == "survived" and row["note"].startswith(("equivalent:", "waived:"))
        label = result
        if result == "survived" and accepted:
            label = "survived, " + row["note"].split(":", 1)[0]
        print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {row['operator']}: "
              f"{label} ({detail})")
        # Only a kill, a finished equivalence proof or one of the waivers passes
        if result == "killed" or accepted:
            passed += 1
        else:
            failed += 1
        row["result"] = result

    if len(waived) > MAX_WAIVED:
        print(f"mutants: {len(waived)} rows of {block} waived, at most {MAX_WAIVED} allowed")
        failed += 1
    summary = ", ".join(f"{count} {name}" for name, count in sorted(counts.items()))
    print(f"mutants {block}: {summary} in {time.time() - start:.0f} s")

    if args.record:
        table.save(rows, block=block)
        print(f"mutants: results written to {table.table_path(block)}")
    return passed, failed


def main():
    parser = argparse.ArgumentParser(description="Apply each mutant to a copy and run its test")
    parser.add_argument("--build", required=True, help="build command, given the file list and top")
    parser.add_argument("--unit-run", required=True, help="unit test runner script")
    parser.add_argument("--seeds", default="1 2 3")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--time-limit", type=int, default=300, help="seconds for one seed")
    parser.add_argument("--out", default=os.path.join(root_dir(), "build", "mutants"))
    parser.add_argument("--tree", default=root_dir(), help="tree whose rtl/ is copied")
    parser.add_argument("--block", choices=sorted(table.BLOCKS), action="append",
                        help="run this block's table only; every table by default")
    parser.add_argument("--ids", nargs="*", help="run these rows only")
    parser.add_argument("--record", action="store_true", help="write results into the table")
    args = parser.parse_args()
    args.unit_run = os.path.abspath(args.unit_run)
    args.out = os.path.abspath(args.out)
    source = os.path.abspath(args.tree)

    # Run the tables one after the other
    passed = failed = 0
    for block in args.block or list(table.BLOCKS):
        print(f"mutants: {block} table {table.BLOCKS[block]['table']}", flush=True)
        block_passed, block_failed = run_block(block, args, source)
        passed += block_passed
        failed += block_failed
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
