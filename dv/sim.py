# Verilator build and cocotb run helpers shared by every testbench

import fcntl
import hashlib
import os
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

ROOT = Path(__file__).resolve().parents[1]
RTL = Path(os.environ.get("COA_RTL", ROOT / "rtl"))
DV = ROOT / "dv"
BUILD = Path(os.environ.get("COA_BUILD", ROOT / "build"))

LARGE = {"SESSION_WIDTH": 6, "TEMPLATE_WIDTH": 5, "RING_WIDTH": 13}
SMALL = {"SESSION_WIDTH": 2, "TEMPLATE_WIDTH": 3, "RING_WIDTH": 12}

# Collect line and cover-point coverage in every run unless COA_COVERAGE=0 (the mutant runs)
COVERAGE = os.environ.get("COA_COVERAGE", "1") != "0"
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]


def file_list(name):
    """Return the source paths of rtl/<name>.f, following -F entries and skipping other options."""
    path = RTL / f"{name}.f"
    sources = []
    for line in path.read_text().splitlines():
        line = line.split("//")[0].strip()
        if line.startswith("-F "):
            sources += file_list(Path(line[3:].strip()).stem)
            continue
        if not line or line.startswith("-") or line.startswith("+"):
            continue
        sources.append((path.parent / line).resolve())
    return sources


def sim_sources(name="coa_toe"):
    """Return the RTL of a file list plus the macro models and bound checkers for simulation."""
    models = sorted((DV / "models").glob("*.v"))
    checkers = sorted((DV / "checkers").glob("*.sv"))
    return file_list(name) + models + checkers


def coverage_file(build_name, stem, parameters):
    """Return the coverage data path of one run, filed under the build its parameters belong to."""
    width = parameters.get("SESSION_WIDTH")
    build = {LARGE["SESSION_WIDTH"]: "large", SMALL["SESSION_WIDTH"]: "small"}.get(width, "common")
    folder = BUILD / "coverage" / build
    folder.mkdir(parents=True, exist_ok=True)
    return folder / f"{build_name.replace('/', '_')}.{stem}.dat"


def run(top, sources, test_module, build_name, parameters=None, test_dir=None,
        testcase=None, seed=None, extra_build_args=(), extra_env=None, timescale=("1ns", "1ps"),
        test_filter=None, init_seed=None):
    """Build top with Verilator (assertions on, random initial state from a fixed seed) and run a cocotb module.

    init_seed picks the random initial state of this run; without it the state comes from COA_INIT_SEED,
    or from seed 1.
    """
    runner = get_runner("verilator")
    build_dir = BUILD / build_name
    build_dir.mkdir(parents=True, exist_ok=True)

    # Lock the build folder against parallel pytest workers until the file is closed
    with open(build_dir / ".build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        print(f"sim: building {top} in {build_dir}", flush=True)
        runner.build(
            sources=[str(s) for s in sources],
            hdl_toplevel=top,
            includes=[str(RTL)],
            parameters=parameters or {},
            build_dir=str(build_dir),
            build_args=[
                "--assert",
                "-Wno-fatal",
                "-Wno-lint",
                "-Wno-style",
                "-Wwarn-IMPLICIT",
                "-Werror-IMPLICIT",
                "--x-assign", "unique",
                "--x-initial", "unique",
                "-O2",
                # Split the large evaluation functions, which gcc otherwise compiles for many minutes
                "--output-split-cfuncs", "2000",
                *(COVERAGE_ARGS if COVERAGE else []),
                *extra_build_args,
            ],
            timescale=timescale,
        )
    env = dict(extra_env or {})
    name = test_module if isinstance(test_module, str) else "_".join(test_module)
    case = testcase if isinstance(testcase, str) else "_".join(testcase or [])
    if len(case) > 60:
        # Keep file names short when a run names many tests
        case = f"{case[:40]}-{hashlib.sha1(case.encode()).hexdigest()[:8]}"
    stem = f"{name}{'.' + case if case else ''}"
    if init_seed is None:
        init_seed = int(os.environ.get("COA_INIT_SEED", "1"))
    else:
        # Keep the results and coverage of each initial state apart
        stem += f".init{init_seed}"
    results_xml = build_dir / f"{stem}.results.xml"
    # Verilator takes seed 0 as a request for an unrepeatable seed
    assert init_seed > 0, f"initial state seed {init_seed}: give a seed of 1 or more"
    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{init_seed}"]
    if COVERAGE:
        data = coverage_file(build_name, stem, parameters or {})
        data.unlink(missing_ok=True)
        plusargs.append(f"+verilator+coverage+file+{data}")
    results = runner.test(
        hdl_toplevel=top,
        test_module=test_module,
        test_dir=str(test_dir) if test_dir else None,
        build_dir=str(build_dir),
        testcase=testcase,
        seed=seed,
        test_filter=test_filter,
        plusargs=plusargs,
        extra_env=env,
        results_xml=str(results_xml),
    )
    total, failed = get_results(results)
    print(f"sim: {name}{' ' + case if case else ''}: {total - failed} of {total} cocotb tests passed", flush=True)
    assert total > 0, f"{test_module}: no cocotb test ran"
    assert failed == 0, f"{test_module}: {failed} of {total} cocotb tests failed"
