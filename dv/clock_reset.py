# Clock and reset start-up of the unit testbenches

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge

CLOCK_PS = 3103


def start_clock(dut, period=CLOCK_PS, unit="ps"):
    """Start clk low, so its first rising edge comes half a period in."""
    dut.clk.value = 0
    clock = Clock(dut.clk, period, unit=unit, period_high=(period + 1) // 2)
    clock.start(start_high=False)
    return clock


def start_in_reset(dut, period=CLOCK_PS, unit="ps"):
    """Drive rst high before the first rising edge and start the clock."""
    dut.rst.value = 1
    return start_clock(dut, period, unit)


def power_up(dut, one_edge_reset=False):
    """Drive rst high and clk low before the simulator's first evaluation.

    Call it first in a test that starts from a random initial state (run with init_seed), before
    the environment starts the clock. Verilator draws the clock port and its internal copy apart,
    so without it a quarter of the initial states show a rising clock edge at time zero, while rst
    is still random. With one_edge_reset, rst also falls after the first rising edge, so the reset
    lasts one cycle; start the environment with reset_cycles=0 then.
    """
    dut.clk.set(Immediate(0))
    dut.rst.set(Immediate(1))
    if one_edge_reset:
        cocotb.start_soon(_release_reset(dut))


async def _release_reset(dut):
    """Drive rst low at the first falling edge."""
    await FallingEdge(dut.clk)
    dut.rst.value = 0
