# Clock and reset start-up of the unit testbenches

from cocotb.clock import Clock

CLOCK_PS = 3103


def start_clock(dut, period=CLOCK_PS, unit="ps"):
    """Start clk low, so its first rising edge comes half a period in."""
    dut.clk.value = 0
    clock = Clock(dut.clk, period, unit=unit, period_high=(period + 1) // 2)
    clock.start(start_high=False)
    return clock


def start_in_reset(dut, period=CLOCK_PS, unit="ps"):
    """Drive rst high before the first rising edge and start the clock.

    Hold rst for at least two edges before you release it, so the checkers' $past
    looks back at reset state only.
    """
    dut.rst.value = 1
    return start_clock(dut, period, unit)
