#!/usr/bin/env python3
"""Run the top-level cocotb tests in the simulator and check every result file."""

import argparse
import concurrent.futures
import os
import pathlib
import shlex
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree

ROOT = pathlib.Path(__file__).resolve().parents[1]
DV = ROOT / "dv"

# Builds other than the default, at the ends of the parameter ranges
BUILDS = {
    "default": {},
    "small": {"META_ENTRIES": 128, "READ_TRACKERS": 32, "WRITE_TRACKERS": 16, "BASE_ENTRIES": 16},
    "large": {"META_ENTRIES": 1024},
}

# Test modules, their fixed seeds and builds
MODULES = [
    ("test_smoke", 1, "default"),
    ("test_image", 1, "default"),
    ("test_random", 1, "default"),
    ("test_random", 2, "default"),
    ("test_reset", 1, "default"),
    ("test_short_reset", 1, "default"),
    ("test_errors", 1, "default"),
    ("test_corners", 1, "default"),
    ("test_latency", 1, "default"),
    ("test_review", 1, "default"),
    ("test_migration", 1, "default"),
    ("test_policy", 1, "default"),
    ("test_mig_corners", 1, "default"),
    ("test_encodings", 1, "default"),
    ("test_base", 1, "default"),
    ("test_base", 1, "small"),
    ("test_perf", 1, "default"),
    ("test_cover_commands", 1, "default"),
    ("test_smoke", 1, "small"),
    ("test_image", 1, "small"),
    ("test_random", 3, "small"),
    ("test_smoke", 1, "large"),
    ("test_image", 1, "large"),
    ("test_bursts", 1, "default"),
    ("test_lock_refusal", 1, "default"),
    ("test_error_reports", 1, "default"),
    ("test_writeback_errors", 1, "default"),
    ("test_page_op_codes", 1, "default"),
    ("test_ports", 1, "default"),
    ("test_region_switch", 1, "default"),
    ("test_unpack_rules", 1, "default"),
    ("test_way_reservation", 1, "default"),
    ("test_way_reservation", 1, "small"),
    ("test_meta_review", 1, "default"),
]

TOP = "imc_top"

# The memory encryption engine: its builds at the ends of the cache and tracker ranges, and its modules
MEE_BUILDS = {
    "default": {},
    "small": {"CTR_ENTRIES": 64, "TAG_ENTRIES": 128, "READ_TRACKERS": 32},
    "large": {"CTR_ENTRIES": 512, "TAG_ENTRIES": 1024, "READ_TRACKERS": 96},
}

MEE_MODULES = [
    ("test_mee_smoke", 1, "default"),
    ("test_mee_random", 1, "default"),
    ("test_mee_random", 2, "default"),
    ("test_mee_random_incr_fixed", 1, "default"),
    ("test_mee_bursts", 1, "default"),
    ("test_mee_ordering", 1, "default"),
    ("test_mee_regions", 1, "default"),
    ("test_mee_downstream_errors", 1, "default"),
    ("test_mee_commands", 1, "default"),
    ("test_mee_reconfigure", 1, "default"),
    ("test_mee_quiet_reconfig", 1, "default"),
    ("test_mee_lockdown", 1, "default"),
    ("test_mee_flush", 1, "default"),
    ("test_mee_layout_write", 1, "default"),
    ("test_mee_refused_write", 1, "default"),
    ("test_mee_tamper", 1, "small"),
    ("test_mee_tamper_nodes", 1, "small"),
    ("test_mee_replay", 1, "small"),
    ("test_mee_swap", 1, "small"),
    ("test_mee_review", 1, "small"),
    ("test_mee_perf", 1, "default"),
    ("test_mee_smoke", 1, "small"),
    ("test_mee_random", 3, "small"),
    ("test_mee_capacity", 1, "small"),
    ("test_mee_smoke", 1, "large"),
    ("test_mee_random", 4, "large"),
    ("test_mee_capacity", 1, "large"),
    ("test_mee_reencrypt", 1, "default"),
    ("test_mee_review2", 1, "small"),
    ("test_mee_short_reset", 1, "default"),
]


# Modules that run for an hour or more, left out unless asked for by --long or --only
MEE_LONG_MODULES = [
    ("test_mee_cold_path", 1, "default"),
]
LONG_TIME_LIMIT = 3 * 3600


class Block:
    """Top, builds, modules, file list, test folder and known failures of one block."""

    def __init__(self, top, builds, modules, filelist, folder, model_tests, known_failures, long_modules=()):
        self.top = top
        self.builds = builds
        self.modules = modules
        self.long_modules = list(long_modules)
        self.filelist = filelist
        self.folder = folder
        self.model_tests = model_tests
        self.known_failures = known_failures

    def python_path(self):
        return [str(self.folder), str(self.folder / "tests")]


BLOCKS = {
    "imc": Block(TOP, BUILDS, MODULES, ROOT / "rtl" / "imc.f", DV, DV / "model" / "tests", DV / "known_failures.txt"),
    "mee": Block("imc_mee_top", MEE_BUILDS, MEE_MODULES, ROOT / "rtl" / "mee" / "mee.f", DV / "mee",
                 DV / "mee" / "model" / "tests", DV / "mee" / "known_failures.txt", MEE_LONG_MODULES),
}
BLOCK = BLOCKS["imc"]

# Folders of test modules given by their file, searched before the block's own
EXTRA_PYTHON_PATH = []

# Verilator build of the top for line, branch and cover-point coverage
VERILATOR_FLAGS = [
    "--cc", "--exe", "--vpi", "--public-flat-rw", "--prefix", "Vtop", "-o", "Vtop",
    "--timescale", "1ns/1ps", "--assert", "--coverage-line", "--coverage-user",
    "--x-assign", "unique", "--x-initial", "unique", "-Wno-fatal",
]
VERILATOR_RUN_ARGUMENTS = "+verilator+seed+{seed} +verilator+rand+reset+0"


def parse_results(path):
    """Return a list of (name, passed, reason) from a cocotb results file."""
    tree = ElementTree.parse(path)
    outcomes = []
    for case in tree.iter("testcase"):
        name = case.get("name", "?")
        reason = ""
        for tag in ("failure", "error", "skipped"):
            element = case.find(tag)
            if element is not None:
                reason = tag
                break
        outcomes.append((name, reason == "", reason))
    return outcomes


def build_verilator(variant, build, filelist, jobs):
    """Verilate and compile the top of one build with coverage; return the executable or None."""
    folder = build / f"verilator.{variant}"
    log = build / f"verilator.{variant}.log"
    folder.mkdir(parents=True, exist_ok=True)
    share = subprocess.run(["cocotb-config", "--share"], capture_output=True, text=True).stdout.strip()
    libraries = subprocess.run(["cocotb-config", "--lib-dir"], capture_output=True, text=True).stdout.strip()
    if not share or not libraries:
        print(f"verilator {variant} build: cocotb-config gave no paths", flush=True)
        return None
    command = ["verilator"] + VERILATOR_FLAGS + [
        "-Mdir", str(folder), "--top-module", BLOCK.top,
        "-LDFLAGS", f"-Wl,-rpath,{libraries} -L{libraries} -lcocotbvpi_verilator",
        "-f", str(filelist), "-f", str(DV / "coverage" / "cover.f"),
        str(pathlib.Path(share) / "lib" / "verilator" / "verilator.cpp"),
    ]
    command += [f"-G{key}={value}" for key, value in BLOCK.builds[variant].items()]
    compile_command = ["make", "-C", str(folder), "-f", "Vtop.mk", f"-j{jobs}", "OPT_SLOW=-O0"]

    print(f"verilator {variant} build: running", flush=True)
    started = time.time()
    with open(log, "w") as output:
        for step in (command, compile_command):
            status = subprocess.run(step, cwd=ROOT, stdout=output, stderr=subprocess.STDOUT).returncode
            if status != 0:
                print(f"verilator {variant} build: FAIL (exit status {status}), log in {log}", flush=True)
                return None
    print(f"verilator {variant} build: finished in {time.time() - started:.0f} s", flush=True)
    return folder / "Vtop"


def run_module(module, seed, variant, build, time_limit, simulator, seed_arguments, filelist):
    name = f"{module} seed {seed}" + ("" if variant == "default" else f" {variant} build")
    folder = build / (f"{module}.s{seed}" + ("" if variant == "default" else f".{variant}"))
    parameters = BLOCK.builds[variant]
    folder.mkdir(parents=True, exist_ok=True)
    results = folder / "results.xml"
    log = folder / "sim.log"
    if results.exists():
        results.unlink()

    environment = dict(os.environ)
    environment.update(
        COCOTB_TEST_MODULES=module,
        COCOTB_TOPLEVEL=BLOCK.top,
        COCOTB_RANDOM_SEED=str(seed),
        COCOTB_RESULTS_FILE=str(results),
        TOP_PARAMETERS=" ".join(f"{key}={value}" for key, value in parameters.items()),
        PYTHONPATH=os.pathsep.join(EXTRA_PYTHON_PATH + BLOCK.python_path() + [environment.get("PYTHONPATH", "")]),
    )
    if isinstance(simulator, pathlib.Path):
        # Verilator executable, with this build's parameters compiled in
        environment["COCOTB_TRUST_INERTIAL_WRITES"] = "1"
        command = [str(simulator)] + shlex.split(VERILATOR_RUN_ARGUMENTS.format(seed=seed))
        command.append(f"+verilator+coverage+file+{folder / 'coverage.dat'}")
    else:
        command = shlex.split(simulator) + ["-f", str(filelist), "--top", BLOCK.top]
        for key, value in parameters.items():
            command += ["-G", f"{key}={value}"]
        if seed_arguments:
            command += shlex.split(seed_arguments.format(seed=seed, top=BLOCK.top))

    print(f"{name}: running", flush=True)
    started = time.time()
    try:
        with open(log, "w") as output:
            status = subprocess.run(command, cwd=ROOT, env=environment, stdout=output,
                                    stderr=subprocess.STDOUT, timeout=time_limit).returncode
    except subprocess.TimeoutExpired:
        return [("run", False, f"time limit of {time_limit} s")], log
    elapsed = time.time() - started

    if not results.exists():
        return [("run", False, f"no results file (simulator exit status {status})")], log
    try:
        outcomes = parse_results(results)
    except ElementTree.ParseError as error:
        return [("run", False, f"results file unreadable: {error}")], log
    if not outcomes:
        return [("run", False, "results file lists no test")], log
    if status != 0:
        outcomes = [(name, False, f"simulator exit status {status}") for name, _, _ in outcomes]
    print(f"{name}: finished in {elapsed:.0f} s", flush=True)
    return outcomes, log


def run_model_tests(build):
    """Run the reference model's own unit tests under pytest."""
    folder = build / "model"
    folder.mkdir(parents=True, exist_ok=True)
    results = folder / "results.xml"
    log = folder / "pytest.log"
    if results.exists():
        results.unlink()
    print("model unit tests: running", flush=True)
    command = [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider", f"--junitxml={results}",
               str(BLOCK.model_tests)]
    with open(log, "w") as output:
        status = subprocess.run(command, cwd=DV, stdout=output, stderr=subprocess.STDOUT).returncode
    if not results.exists():
        return [("run", False, f"no results file (pytest exit status {status})")], log
    outcomes = parse_results(results)
    if not outcomes:
        return [("run", False, "results file lists no test")], log
    if status != 0 and all(ok for _, ok, _ in outcomes):
        outcomes.append(("run", False, f"pytest exit status {status}"))
    return outcomes, log


def load_known_failures():
    """Tests that fail on purpose until their known issue is fixed, with the reason."""
    known = {}
    path = BLOCK.known_failures
    for line in path.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        test_id, _, reason = line.partition(" ")
        known[test_id] = reason.strip()
    return known


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--block", choices=sorted(BLOCKS), default="imc",
                        help="imc: the compression controller; mee: the memory encryption engine")
    selection = parser.add_mutually_exclusive_group()
    selection.add_argument("--only", action="append", help="run only this cocotb module (may be repeated); skips the model unit tests")
    selection.add_argument("--module-file", help="run only the cocotb module in this file, on the default build; "
                           "skips the model unit tests")
    parser.add_argument("--seed", type=int, help="override every module's seed")
    parser.add_argument("--build", default=str(ROOT / "build" / "top"), help="output folder")
    parser.add_argument("--filelist", help="design file list (default: the block's own)")
    parser.add_argument("--variant", choices=sorted(BUILDS), help="run only the modules of this build")
    parser.add_argument("--skip-model-tests", action="store_true", help="leave the model's own tests to the caller")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1, help="simulations run at once")
    parser.add_argument("--time-limit", type=int, default=int(os.environ.get("TOP_TIME_LIMIT", "900")))
    parser.add_argument("--simulator", choices=("default", "verilator"), default="default",
                        help="default: the command in COCOTB_SIM; verilator: a coverage build of each build used")
    parser.add_argument("--build-jobs", type=int, default=2, help="compile jobs of each Verilator build")
    parser.add_argument("--skip", action="append", default=[], help="leave out this cocotb module (may be repeated)")
    parser.add_argument("--long", action="store_true", help="also run the block's modules that take an hour or more")
    arguments = parser.parse_args()
    global BLOCK
    BLOCK = BLOCKS[arguments.block]

    simulator = os.environ.get("COCOTB_SIM", "").strip()
    if arguments.simulator == "default" and not simulator:
        print("COCOTB_SIM is not set: run through make, which takes the simulator command from tools/")
        print("0 passed, 1 failed")
        return 1
    seed_arguments = os.environ.get("COCOTB_SIM_SEED_ARGS", "").strip()

    modules = BLOCK.modules + (BLOCK.long_modules if arguments.long else [])
    if arguments.module_file:
        module_file = pathlib.Path(arguments.module_file).resolve()
        if module_file.suffix != ".py" or not module_file.is_file():
            print(f"no cocotb module at {arguments.module_file}")
            print("0 passed, 1 failed")
            return 1
        EXTRA_PYTHON_PATH.append(str(module_file.parent))
        modules = [(module_file.stem, 1, "default")]
    elif arguments.only:
        every = BLOCK.modules + BLOCK.long_modules
        modules = [entry for entry in every if entry[0] in arguments.only]
        unknown = set(arguments.only) - {entry[0] for entry in every}
        if unknown:
            print(f"unknown test modules: {', '.join(sorted(unknown))}")
            print("0 passed, 1 failed")
            return 1
    if arguments.variant:
        modules = [entry for entry in modules if entry[2] == arguments.variant]
    modules = [entry for entry in modules if entry[0] not in arguments.skip]
    for module, _, variant in BLOCK.long_modules:
        if not arguments.module_file and (module, variant) not in {(entry[0], entry[2]) for entry in modules}:
            print(f"{module}: not run, it takes an hour or more; run it with --long or --only {module}")
    if arguments.seed is not None:
        modules = sorted({(module, arguments.seed, variant) for module, _, variant in modules})

    build = pathlib.Path(arguments.build).resolve()
    passed = 0
    failed = 0
    if not arguments.only and not arguments.module_file and not arguments.skip_model_tests:
        outcomes, log = run_model_tests(build)
        for name, ok, reason in outcomes:
            if ok:
                passed += 1
            else:
                failed += 1
                print(f"  FAIL model.{name}: {reason}, log in {log}")
        print(f"model unit tests: {sum(ok for _, ok, _ in outcomes)} of {len(outcomes)} passed", flush=True)
    filelist = pathlib.Path(arguments.filelist or BLOCK.filelist).resolve()
    simulators = {variant: simulator for _, _, variant in modules}
    if arguments.simulator == "verilator":
        variants = sorted(simulators)
        with concurrent.futures.ThreadPoolExecutor(max_workers=min(len(variants), arguments.jobs)) as pool:
            executables = pool.map(build_verilator, variants, [build] * len(variants),
                                   [filelist] * len(variants), [arguments.build_jobs] * len(variants))
        simulators = dict(zip(variants, executables))
        if None in simulators.values():
            print("0 passed, 1 failed")
            return 1
    known = load_known_failures()
    known_failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        futures = [
            pool.submit(run_module, module, seed, variant, build,
                        max(arguments.time_limit, LONG_TIME_LIMIT) if (module, seed, variant) in BLOCK.long_modules
                        else arguments.time_limit, simulators[variant], seed_arguments, filelist)
            for module, seed, variant in modules
        ]
        for (module, seed, variant), future in zip(modules, futures):
            outcomes, log = future.result()
            suffix = "" if variant == "default" else f" {variant} build"
            for name, ok, reason in outcomes:
                test_id = f"{module}.{name}"
                if ok:
                    passed += 1
                    print(f"  PASS {test_id} seed {seed}{suffix}")
                    if test_id in known:
                        print(f"  note: {test_id} is listed as a known failure but passed")
                elif test_id in known:
                    known_failed += 1
                    print(f"  KNOWN {test_id} seed {seed}{suffix}: {reason}, log in {log} ({known[test_id]})")
                else:
                    failed += 1
                    print(f"  FAIL {test_id} seed {seed}{suffix}: {reason}, log in {log}")
    if known_failed:
        print(f"{known_failed} failures of tests listed in the known issues")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
