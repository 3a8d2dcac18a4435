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


def start_from_power_up(dut, period=CLOCK_PS, unit="ps"):
    """Drive clk low and rst high before the first evaluation and start the clock, so that rst is high
    at the first rising edge, half a period in, from the random power-up state."""
    from cocotb.handle import Immediate

    # Write now rather than after the first evaluation, because Verilator randomizes the clock input as
    # well, and a clock that powers up high gives a rising edge at time 0 with random inputs
    dut.clk.value = Immediate(0)
    dut.rst.value = Immediate(1)
    clock = Clock(dut.clk, period, unit=unit, period_high=(period + 1) // 2)
    clock.start(start_high=False)
    return clock
