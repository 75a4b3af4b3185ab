#!/usr/bin/env python3
# Prove a surviving mutant equal to the unmutated design

import argparse
import os
import shutil
import signal
import subprocess
import sys

import table

# Proof settings for each survivor argued equivalent. Nets of both copies are matched by
# name, except the ones listed, so that the partition holding the fault also holds the
# state that masks it. Reset faults need an invariant across cycles, so they use PDR from
# one common start state; the others use k-induction to the given depth. A miter proof
# compares the outputs of a harness, read unmutated into both copies, that shows each value
# only while its valid is high; it runs as one PDR proof from one common start state.
PROOFS = {
    "M02": {"top": "imc_mig_linebuf_view", "engine": "miter",
            "harness": ["dv/mutants/harness/imc_mig_linebuf_view.sv"]},
    "M21": {"top": "imc_meta_lock_view", "engine": "miter",
            "harness": ["dv/mutants/harness/imc_meta_lock_view.sv"]},
    "M22": {"top": "imc_tracker_wr", "engine": "pdr",
            "nomatch": ["ltail_r", "ltail_nxt", "valid_r", "valid_nxt"]},
    "M30": {"top": "imc_alloc_reader_view", "engine": "miter",
            "harness": ["dv/mutants/harness/imc_alloc_reader_view.sv"]},
    "E06": {"top": "imc_mee_rekey_pick_view", "engine": "miter",
            "harness": ["dv/mutants/harness/imc_mee_rekey_pick_view.sv"]},
    "E17": {"top": "imc_mee_ctr_pipe", "engine": "induction", "depth": 2},
    "E21": {"top": "imc_mee_regs_geometry_view", "engine": "pdr",
            "harness": ["dv/mutants/harness/imc_mee_regs_geometry_view.sv"],
            "nomatch": ["u_geometry.pages_ok_r", "u_geometry.o_pages_ok", "pages_ok",
                        "u_geometry.layout_ok_r", "u_geometry.o_layout_ok", "layout_ok"]},
    "E27": {"top": "imc_mee_regs_view", "engine": "pdr",
            "harness": ["dv/mutants/harness/imc_mee_regs_view.sv"],
            "nomatch": ["u_regs.prdata_r", "u_regs.o_apb_prdata", "prdata", "u_regs.ready_r",
                        "u_regs.commit", "u_regs.o_apb_pready", "o_apb_pready"]},
    "E29": {"top": "imc_mee_up_axi", "engine": "induction", "depth": 2, "no_asserts": True},
}


def root_dir():
    return os.path.abspath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))


def design_files(tree, bench):
    """Expand a testbench file list to the design sources it names."""
    files = []

    def walk(listing):
        with open(os.path.join(tree, listing), encoding="utf-8") as handle:
            for line in handle:
                words = line.split()
                if not words:
                    continue
                if words[0] in ("-f", "-F"):
                    walk(words[1])
                elif words[0].startswith("rtl/") and words[0] not in files:
                    files.append(words[0])

    walk(f"{bench}/tb.f")
    return files


def read_script(tree, files, top, common_start, harness=(), no_asserts=False):
    paths = " ".join([os.path.join(tree, name) for name in files] + list(harness))
    # Drop the RAM wrappers' range checks, which sit outside the SYNTHESIS guard
    ignore = " --ignore-assertions" if no_asserts else ""
    lines = [f"read_slang -DSYNTHESIS --best-effort-hierarchy{ignore} --top {top} {paths}"]
    # Keep the RAM macros as black boxes, matched by instance, because no mutant lies in them
    if any(name.startswith("rtl/macros/") for name in files):
        lines.append("blackbox fakeram7_* fakeregfile_*")
    lines += [f"prep -top {top}", "flatten", "memory_map", "opt_clean"]
    # Start both copies from one state, so that only a reset can part them
    if common_start:
        lines.append("setundef -init -zero")
    return "\n".join(lines)


def write_config(path, tree, mutant, files, proof):
    pdr = proof["engine"] == "pdr"
    harness = [os.path.join(tree, name) for name in proof.get("harness", [])]
    no_asserts = proof.get("no_asserts", False)
    config = [
        "[gold]", read_script(tree, files, proof["top"], pdr, harness, no_asserts), "",
        "[gate]", read_script(mutant, files, proof["top"], pdr, harness, no_asserts), "",
        "[collect *]", "", "[match *]",
    ]
    for pattern in proof.get("nomatch", []):
        config += [f"gold-nomatch {pattern}", f"gate-nomatch {pattern}"]
    # Quick SAT first for the many partitions the fault does not reach
    config += ["", "[strategy quick]", "use sat", "depth 2", "timeout 60", "", "[strategy proof]", "use sby"]
    if pdr:
        config += ["xprop off", "engine abc pdr"]
    else:
        config += [f"depth {proof.get('depth', 5)}", "engine smtbmc bitwuzla"]
    config += [f"timeout {proof.get('timeout', 1200)}", ""]
    with open(path, "w") as handle:
        handle.write("\n".join(config))


def write_miter(path, tree, mutant, files, proof):
    top = proof["top"]
    harness = [os.path.join(tree, name) for name in proof.get("harness", [])]
    script = []
    for name, source in (("gold", tree), ("gate", mutant)):
        # The harness leaves the RAM data unused, so the macro boxes go
        script += [read_script(source, files, top, True, harness),
                   "delete t:fakeram7_* t:fakeregfile_*", "opt_clean",
                   f"rename {top} {name}", f"design -stash {name}"]
    script += ["design -copy-from gold -as gold gold", "design -copy-from gate -as gate gate",
               "miter -equiv -flatten -make_assert gold gate miter", "hierarchy -top miter"]
    config = ["[options]", "mode prove", "", "[engines]", "abc pdr", "", "[script]"] + script
    with open(path, "w") as handle:
        handle.write("\n".join(config) + "\n")


def main():
    parser = argparse.ArgumentParser(description="Run the equivalence proof of a survivor")
    parser.add_argument("ids", nargs="+")
    parser.add_argument("--tree", default=root_dir(), help="tree holding the unmutated rtl/")
    parser.add_argument("--block", choices=sorted(table.BLOCKS), default="imc",
                        help="block whose table holds the rows, the controller by default")
    parser.add_argument("--out", help="folder holding the mutated copies, the block's own by default")
    parser.add_argument("--top", help="prove at this module instead of the row's own cut")
    parser.add_argument("--budget", type=int, default=3600,
                        help="wall-clock seconds for one proof; an unfinished proof fails")
    parser.add_argument("--jobs", type=int, default=4, help="partitions proved at once")
    args = parser.parse_args()
    tree = os.path.abspath(args.tree)

    out = args.out or os.path.join(root_dir(), table.BLOCKS[args.block]["copies"])
    rows = {row["id"]: row for row in table.load(block=args.block)}
    failed = 0
    for ident in args.ids:
        row = rows.get(ident)
        proof = PROOFS.get(ident)
        if proof is not None and args.top:
            proof = dict(proof, top=args.top)
        if row is None or proof is None:
            print(f"{ident}: no proof settings")
            failed += 1
            continue
        mutant = os.path.join(os.path.abspath(out), ident)
        if not os.path.isdir(os.path.join(mutant, "rtl")):
            print(f"{ident}: no mutated copy in {mutant}, run the row first")
            failed += 1
            continue

        # Prove in a fresh folder below the copy
        folder = os.path.join(mutant, "equiv")
        if os.path.exists(folder):
            shutil.rmtree(folder)
        os.makedirs(folder)
        files = design_files(tree, row["test"])
        if proof["engine"] == "miter":
            write_miter(os.path.join(folder, "proof.sby"), tree, mutant, files, proof)
            command = ["sby", "-f", "proof.sby"]
        else:
            write_config(os.path.join(folder, "proof.eqy"), tree, mutant, files, proof)
            command = ["eqy", "-j", str(args.jobs), "-f", "proof.eqy"]
        print(f"{ident}: proving at {proof['top']}, budget {args.budget} s", flush=True)

        # Stop the whole proof, solvers included, when the budget runs out
        with open(os.path.join(folder, "proof.log"), "w") as log:
            job = subprocess.Popen(command, cwd=folder, stdout=log,
                                   stderr=subprocess.STDOUT, start_new_session=True)
            try:
                status = job.wait(timeout=args.budget)
            except subprocess.TimeoutExpired:
                os.killpg(job.pid, signal.SIGTERM)
                job.wait()
                status = None
        if status is None:
            verdict = f"not proved (budget of {args.budget} s ran out)"
        else:
            verdict = "proved equal" if status == 0 else f"not proved (exit {status})"
        print(f"{ident} {row['file']}:{row['line']} at {proof['top']}: {verdict}")
        if status != 0:
            failed += 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
