#!/usr/bin/env python3
# Gate-level run of the small build in Icarus

import argparse
import os
import re
import shutil
import sys
import time
from dataclasses import dataclass, field
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

HERE = Path(__file__).resolve().parent
DV = HERE.parent
ROOT = DV.parent
sys.path.insert(0, str(DV))

from sim import RTL, file_list  # noqa: E402

FLOW_HOME = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow"))
CELL_DIR = FLOW_HOME / "platforms" / "asap7" / "verilog" / "stdcell"
SMALL_ENV = {"COA_RING_WIDTH": "12", "COA_BUILD_SIZE": "small"}


@dataclass(frozen=True)
class Design:
    """One gate-level run: the netlist's top, its port wrapper and what is simulated around it."""

    top: str
    ports: str
    toplevel: str
    test_module: str
    tests: tuple
    rtl: tuple = ()
    sources: tuple = ()
    env: dict = field(default_factory=dict)


DESIGNS = {
    "coa_toe": Design(top="coa_toe", ports="coa_toe_gate", toplevel="coa_toe_gate", test_module="gate_top",
                      tests=("reset_from_x", "two_session_orders"), env=SMALL_ENV),
    "coa_risk_gate": Design(top="coa_risk_gate", ports="coa_risk_gate_ports", toplevel="coa_risk_system_gate",
                            test_module="gate_risk", tests=("reset_from_x", "gate_orders"), rtl=("coa_toe",),
                            sources=(HERE / "coa_risk_system_gate.v",),
                            env={**SMALL_ENV, "COA_INSTRUMENT_WIDTH": "4"}),
}
PORT = re.compile(r"^\s*(input|output)\s+(?:wire\s+)?(?:\[(\d+):0\]\s+)?(\\\S+|\w+)\s*;")
BIT = re.compile(r"^\\?(\w+)\[(\d+)\]$")


def fail(message):
    print(f"gate: {message}", flush=True)
    sys.exit(1)


def netlist_ports(netlist, top):
    """Return the ports of the netlist's top module as (direction, name, width), in file order."""
    ports = []
    inside = False
    with open(netlist) as text:
        for line in text:
            if line.startswith("module "):
                inside = line.split()[1].split("(")[0] == top
                continue
            if inside:
                if line.startswith("endmodule"):
                    break
                match = PORT.match(line)
                if match:
                    width = int(match.group(2)) + 1 if match.group(2) else 0
                    ports.append((match.group(1), match.group(3), width))
    if not ports:
        fail(f"no ports of module {top} found in {netlist}")
    return ports


def write_wrapper(netlist, path, top, wrapper):
    """Write a wrapper with the RTL's vector ports around the netlist's ports, bus or split into bits."""
    ports = netlist_ports(netlist, top)
    widths = {}
    directions = {}
    order = []
    for direction, name, width in ports:
        match = BIT.match(name)
        base, index = (match.group(1), int(match.group(2))) if match else (name.lstrip("\\"), None)
        if base not in widths:
            order.append(base)
            widths[base] = width
        directions[base] = direction
        if index is not None:
            widths[base] = max(widths[base], index + 1)

    # Declare the vector ports, then connect each netlist port by name
    lines = [f"// Vector ports around the bit ports of {netlist.name}", "", f"module {wrapper} ("]
    lines.append(",\n".join(f"    {directions[b]} wire {f'[{widths[b] - 1}:0] ' if widths[b] else ''}{b}"
                            for b in order))
    lines += [");", "", f"    {top} u_netlist ("]
    connections = []
    for _, name, _ in ports:
        match = BIT.match(name)
        signal = f"{match.group(1)}[{match.group(2)}]" if match else name.lstrip("\\")
        connections.append(f"        .{name} ({signal})")
    lines.append(",\n".join(connections))
    lines += ["    );", "", "endmodule", ""]
    path.write_text("\n".join(lines))
    print(f"gate: wrapper {path.name} with {len(order)} ports over {len(ports)} netlist ports", flush=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist", type=Path)
    parser.add_argument("--top", choices=sorted(DESIGNS), default="coa_toe")
    parser.add_argument("--build", type=Path, default=None)
    args = parser.parse_args()
    design = DESIGNS[args.top]
    netlist = args.netlist.resolve()
    build = (args.build or netlist.parent / "sim").resolve()

    # Check the tools, the netlist and the models
    for tool in ("iverilog", "vvp", "tshark"):
        if shutil.which(tool) is None:
            fail(f"{tool} not found on PATH")
    if not netlist.is_file():
        fail(f"netlist {netlist} not found; run make -C syn netlist first")
    cells = sorted(CELL_DIR.glob("*RVT*.v"))
    empty = CELL_DIR / "empty.v"
    if not cells or not empty.is_file():
        fail(f"ASAP7 RVT cell models or empty.v missing in {CELL_DIR}")
    macros = sorted((DV / "models").glob("*.v"))
    if not macros:
        fail("macro models missing in dv/models")
    rtl = [path for name in design.rtl for path in file_list(name)]

    build.mkdir(parents=True, exist_ok=True)
    wrapper = build / f"{design.ports}.v"
    write_wrapper(netlist, wrapper, design.top, design.ports)
    pcap_dir = build / "pcap"
    pcap_dir.mkdir(exist_ok=True)

    # Compile once, then run each test in its own simulation so that both start from X
    runner = get_runner("icarus")
    start = time.monotonic()
    print(f"gate: compiling {netlist} with {len(cells)} cell model files"
          f"{f' and the RTL of {len(rtl)} files' if rtl else ''}", flush=True)
    runner.build(
        sources=[str(s) for s in [netlist, wrapper, *design.sources, *rtl, empty, *cells, *macros]],
        hdl_toplevel=design.toplevel,
        includes=[str(RTL)],
        build_dir=str(build),
        timescale=("1ns", "1ps"),
    )
    print(f"gate: compiled in {time.monotonic() - start:.0f} s", flush=True)
    passed = failed = 0
    for test in design.tests:
        begin = time.monotonic()
        print(f"gate: running {test}", flush=True)
        results = runner.test(
            hdl_toplevel=design.toplevel,
            test_module=design.test_module,
            test_dir=str(HERE),
            build_dir=str(build),
            testcase=test,
            extra_env={**design.env, "COA_PCAP_DIR": str(pcap_dir)},
            results_xml=str(build / f"{test}.results.xml"),
        )
        total, failures = get_results(results)
        if total == 0:
            failures = 1
        print(f"gate: {test} {'failed' if failures else 'passed'} in {time.monotonic() - begin:.0f} s", flush=True)
        passed += total - failures if total else 0
        failed += failures
    print(f"gate: total {time.monotonic() - start:.0f} s")
    print(f"{passed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
