# Top-level test runner

import os
import re
import sys
from pathlib import Path
from xml.etree import ElementTree

import pytest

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

# Modules whose tests start from the power-up state, run once for each of these Verilator seeds
POWER_UP_SEEDS = {"test_power_up": tuple(range(1, 9))}

# Tests that fail on the design as it stands: the builds, the reason and a text that the failure
# must contain, in the failed check or in the simulation output; delete a line once its fix is merged
KNOWN_ISSUES = {
    "abort_after_old_segment": (
        {"large", "small"},
        "a SYN-ACK whose effects land up to 6 cycles after a host abort's CLOSED write still draws its ACK after"
        " the abort's RST, and its ESTABLISHED event bit is lost",
        "old segment taken before an abort",
    ),
}


class KnownIssue(AssertionError):
    """The test failed with the text of its known issue; any other failure is not the known issue."""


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
                sizes, reason, _ = KNOWN_ISSUES.get(match.group(2), ((), None, None))
                if size in sizes:
                    marks.append(pytest.mark.xfail(strict=True, raises=KnownIssue, reason=reason))
                for seed in POWER_UP_SEEDS.get(path.stem, (None,)):
                    suffix = "" if seed is None else f"-seed{seed}"
                    found.append(pytest.param(size, path.stem, match.group(2), seed, marks=marks,
                                              id=f"{size}-{path.stem}-{match.group(2)}{suffix}"))
    return found


@pytest.mark.parametrize("size, module, name, seed", cocotb_tests())
def test_top_runner(size, module, name, seed, capfd):
    parameters = BUILDS[size]
    pcap_dir = Path(os.environ.get("COA_BUILD", HERE.parents[1] / "build")) / f"top_{size}" / "pcap"
    pcap_dir.mkdir(parents=True, exist_ok=True)
    print(f"running {module}.{name} on the {size} build{'' if seed is None else f' from power-up seed {seed}'}")
    sizes, _, signature = KNOWN_ISSUES.get(name, ((), None, None))
    if size not in sizes:
        run_top(size, module, name, parameters, pcap_dir, seed)
        return
    results = pcap_dir.parent / f"{module}.{name}{'' if seed is None else f'.init{seed}'}.results.xml"
    results.unlink(missing_ok=True)
    try:
        run_top(size, module, name, parameters, pcap_dir, seed)
    except (Exception, SystemExit) as error:
        # Pass the output on, and take only the failure of the known issue as expected
        out, err = capfd.readouterr()
        sys.stdout.write(out)
        sys.stderr.write(err)
        failure = failure_message(results)
        if signature not in failure and signature not in out + err:
            raise RuntimeError(f"{module}.{name} failed without the text of its known issue: {failure}") from error
        raise KnownIssue(f"{module}.{name} failed as known: {failure or signature}") from error


def failure_message(results):
    """Return the first line of every failure message in a results file, or an empty string."""
    if not results.exists():
        return ""
    failures = ElementTree.parse(results).getroot().iter("failure")
    return "; ".join(f.get("message", "").splitlines()[0] for f in failures if f.get("message"))


def run_top(size, module, name, parameters, pcap_dir, seed=None):
    run(
        top="coa_toe",
        sources=sim_sources("coa_toe"),
        test_module=module,
        build_name=f"top_{size}",
        parameters=parameters,
        test_dir=HERE,
        testcase=name,
        test_filter=rf"^{module}\.{name}(/.*)?$",
        init_seed=seed,
        extra_env={
            "COA_RING_WIDTH": str(parameters["RING_WIDTH"]),
            "COA_BUILD_SIZE": size,
            "COA_PCAP_DIR": str(pcap_dir),
        },
    )
