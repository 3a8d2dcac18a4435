# Release fix tests at the top level

import os
import sys
from xml.etree import ElementTree
from pathlib import Path

import pytest
from cocotb_tools.runner import get_results

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[0]))

from sim import SMALL, run, sim_sources  # noqa: E402

# Tests that fail on the design as it stands; delete a line once its fix is merged
KNOWN_ISSUES = {
}

# Every cocotb test of the module and the fix it checks
CASES = {"resend_reset_sweep": "resend_reset_sweep"}
CASES.update({f"resend_back_to_back_{cap}_{mss}": "resend_back_to_back"
              for cap in (64, 128, 1518) for mss in (64, 1460)})
# Full-size segments already leave back to back; this case guards the fix
CASES["resend_back_to_back_1518_1460"] = None
CASES.update({name: name for name in ("timer_under_refusals", "counters_against_model", "time_wait_fin_again")})
# The delayed-ACK race of the timer wheel does not reach the ports, so this case passes and guards the fix
CASES["delayed_ack_meets_report"] = None


class CaseFailed(AssertionError):
    """A cocotb test of the case ran and failed; anything else (no test run, a crash) is not a known issue."""


def case_param(name):
    fix = CASES[name]
    marks = []
    if fix in KNOWN_ISSUES:
        marks.append(pytest.mark.xfail(strict=True, raises=CaseFailed, reason=KNOWN_ISSUES[fix]))
    return pytest.param(name, marks=marks, id=name)


@pytest.mark.parametrize("case", [case_param(name) for name in CASES])
def test_release_fix(case):
    build = Path(os.environ.get("COA_BUILD", HERE.parents[1] / "build")) / "top_small"
    pcap_dir = build / "pcap"
    pcap_dir.mkdir(parents=True, exist_ok=True)
    results = build / f"release_fixes.{case}.results.xml"
    results.unlink(missing_ok=True)
    print(f"running release_fixes.{case} on the small build")
    try:
        run_case(case, pcap_dir)
    except (AssertionError, SystemExit) as error:
        # Only a check of the test that failed is the known issue; a missing test or a crash is not
        failure = check_failure(results)
        if failure is not None:
            raise CaseFailed(f"release_fixes.{case} failed: {failure}") from error
        raise RuntimeError(f"release_fixes.{case} did not run to a check: {error!r}") from error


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


def run_case(case, pcap_dir):
    run(
        top="coa_toe",
        sources=sim_sources("coa_toe"),
        test_module="release_fixes",
        build_name="top_small",
        parameters=SMALL,
        test_dir=HERE,
        testcase=case,
        extra_env={
            "COA_RING_WIDTH": str(SMALL["RING_WIDTH"]),
            "COA_BUILD_SIZE": "small",
            "COA_PCAP_DIR": str(pcap_dir),
        },
    )
