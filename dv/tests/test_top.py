# Top-level test runner

import os
import re
import sys
from pathlib import Path
from xml.etree import ElementTree

import pytest
from cocotb_tools.runner import get_results

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[0]))

from sim import LARGE, SMALL, run, sim_sources  # noqa: E402

BUILDS = {"large": LARGE, "small": SMALL}


# Runs of several minutes that make test-long takes instead of make test, by build
LONG = {
    "rto_one_second": {"small"},
    "loss_reorder_duplicate": {"large"},
    "heavy_loss": {"large"},
    "ack_loss_only": {"large"},
}

# Tests that fail on the design as it stands, by test name; delete a line once its fix is merged
KNOWN_ISSUES = {
    "tick_change_no_burst": "TIME_NOW advances in a burst after a smaller TICK_MODULUS; fixed on the timer branch",
}


class CheckFailed(AssertionError):
    """A check of the cocotb test failed; anything else (no test run, a crash) is not a known issue."""


def cocotb_tests():
    """Every (module, test) of dv/tests: each cocotb test runs in its own simulation."""
    found = []
    for path in sorted(HERE.glob("test_*.py")):
        if path.name == "test_top.py":
            continue
        text = path.read_text()
        declared = len(re.findall(r"^@cocotb\.test", text, re.MULTILINE))
        pattern = r"^@cocotb\.test\(([^\n]*)\)\n(?:@[^\n]*\n)*async def (\w+)"
        matches = list(re.finditer(pattern, text, re.MULTILINE))
        assert len(matches) == declared, f"{path.name}: a cocotb test decorator spans lines"
        for match in matches:
            large = "COA_BUILD_SIZE\") == \"large\"" not in match.group(1)
            for size in ("large", "small") if large else ("small",):
                marks = [pytest.mark.long] if size in LONG.get(match.group(2), ()) else []
                if match.group(2) in KNOWN_ISSUES:
                    marks.append(pytest.mark.xfail(strict=True, raises=CheckFailed,
                                                   reason=KNOWN_ISSUES[match.group(2)]))
                found.append(pytest.param(size, path.stem, match.group(2), marks=marks,
                                          id=f"{size}-{path.stem}-{match.group(2)}"))
    return found


@pytest.mark.parametrize("size, module, name", cocotb_tests())
def test_top_runner(size, module, name):
    parameters = BUILDS[size]
    pcap_dir = Path(os.environ.get("COA_BUILD", HERE.parents[1] / "build")) / f"top_{size}" / "pcap"
    pcap_dir.mkdir(parents=True, exist_ok=True)
    print(f"running {module}.{name} on the {size} build")
    results = Path(os.environ.get("COA_BUILD", HERE.parents[1] / "build")) / f"top_{size}" / \
        f"{module}.{name}.results.xml"
    results.unlink(missing_ok=True)
    try:
        run_top(size, module, name, parameters, pcap_dir)
    except (AssertionError, SystemExit) as error:
        if name not in KNOWN_ISSUES:
            raise
        # Only a failed check of the test is the known issue; a missing test or a crash is not
        failure = check_failure(results)
        if failure is None:
            raise RuntimeError(f"{module}.{name} did not run to a check: {error!r}") from error
        raise CheckFailed(f"{module}.{name} failed: {failure}") from error


def check_failure(results):
    """Return the message of a failed check in a results file, or None for anything else."""
    if not results.exists():
        return None
    total, failed = get_results(results)
    failures = ElementTree.parse(results).getroot().iter("failure")
    checks = [f.get("message", "") for f in failures if f.get("type") == "AssertionError"]
    if total != 1 or failed != 1 or not checks:
        return None
    return checks[0].splitlines()[0]


def run_top(size, module, name, parameters, pcap_dir):
    run(
        top="coa_toe",
        sources=sim_sources("coa_toe"),
        test_module=module,
        build_name=f"top_{size}",
        parameters=parameters,
        test_dir=HERE,
        testcase=name,
        test_filter=rf"^{module}\.{name}(/.*)?$",
        extra_env={
            "COA_RING_WIDTH": str(parameters["RING_WIDTH"]),
            "COA_BUILD_SIZE": size,
            "COA_PCAP_DIR": str(pcap_dir),
        },
    )
