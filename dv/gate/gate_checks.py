# Checks shared by the gate-level tests

import os
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from tb.mac import CLOCK_PERIOD_PS

RESET_CYCLES = 8
CHECK_CYCLES = int(os.environ.get("COA_GATE_CHECK_CYCLES", "600"))


def unknown_outputs(dut, names):
    """Return the outputs among names whose value is not a plain 0 or 1."""
    return [name for name in names if not getattr(dut, name).value.is_resolvable]


async def reset_from_x(dut, resets, idle_inputs, outputs, sinks):
    """Start from X with the inputs idle, hold every reset, release them together and check outputs.

    The sinks go ready in the second cycle after reset. Fails on any cycle of CHECK_CYCLES with X or
    Z on one of outputs.
    """
    # Drive the inputs idle, leave every flop and RAM word at X
    for name in idle_inputs:
        getattr(dut, name).value = 0
    for name in resets:
        getattr(dut, name).value = 1
    cocotb.start_soon(Clock(dut.clk, CLOCK_PERIOD_PS, unit="ps", period_high=CLOCK_PERIOD_PS // 2)
                      .start(start_high=False))
    for _ in range(RESET_CYCLES):
        await FallingEdge(dut.clk)
    before = unknown_outputs(dut, outputs)
    dut._log.info(f"unknown outputs in the last reset cycle: {before or 'none'}")

    # Release reset, then check every cycle with the sinks ready
    for name in resets:
        getattr(dut, name).value = 0
    faults = []
    for cycle in range(CHECK_CYCLES):
        await FallingEdge(dut.clk)
        if cycle == 1:
            for name in sinks:
                getattr(dut, name).value = 1
        unknown = unknown_outputs(dut, outputs)
        if unknown:
            faults.append((cycle, unknown))
        if cycle % 200 == 199:
            dut._log.info(f"cycle {cycle + 1} after reset, {len(faults)} cycles with an unknown output so far")
    for cycle, unknown in faults[:10]:
        dut._log.info(f"cycle {cycle} after reset: X or Z on {', '.join(unknown)}")
    dut._log.info(f"checked {len(outputs)} outputs for {CHECK_CYCLES} cycles after reset,"
                  f" {len(faults)} cycles with an unknown value")
    assert not faults, f"{len(faults)} cycles with X or Z on an output, first in cycle {faults[0][0]}"
