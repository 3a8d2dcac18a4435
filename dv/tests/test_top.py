# Top-level test runner

import os
import re
import sys
from pathlib import Path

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
                found.append(pytest.param(size, path.stem, match.group(2), marks=marks,
                                          id=f"{size}-{path.stem}-{match.group(2)}"))
    return found


@pytest.mark.parametrize("size, module, name", cocotb_tests())
def test_top_runner(size, module, name):
    parameters = BUILDS[size]
    pcap_dir = Path(os.environ.get("COA_BUILD", HERE.parents[1] / "build")) / f"top_{size}" / "pcap"
    pcap_dir.mkdir(parents=True, exist_ok=True)
    print(f"running {module}.{name} on the {size} build")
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
