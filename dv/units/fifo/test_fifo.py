# FIFO tests

import os
import random
import sys
from collections import deque
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import FallingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from clock_reset import start_in_reset  # noqa: E402


async def start(dut):
    """Start the clock and hold reset for a few cycles."""
    start_in_reset(dut)
    dut.s_valid.value = 0
    dut.s_data.value = 0
    dut.m_ready.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
        assert int(dut.s_ready.value) == 0, "s_ready high in reset"
        assert int(dut.m_valid.value) == 0, "m_valid high in reset"
    dut.rst.value = 0

    # Expect ready low after reset
    assert int(dut.s_ready.value) == 0, "s_ready high in the first cycle after reset"
    await FallingEdge(dut.clk)


async def traffic(dut, rng, cycles, input_rate, output_rate, queue, counts, reset_at=None):
    """Drive random pushes and pops and check every popped word against the queue."""
    width = int(os.environ["FIFO_WIDTH"])
    depth = int(os.environ["FIFO_DEPTH"])
    word = rng.getrandbits(width)
    for cycle in range(cycles):
        if reset_at is not None and cycle == reset_at:
            dut.rst.value = 1
            dut.s_valid.value = int(rng.random() < 0.5)
            dut.m_ready.value = 1
            await FallingEdge(dut.clk)
            dut.rst.value = 0
            queue.clear()
            assert int(dut.s_ready.value) == 0, "s_ready high in the cycle after reset"
            assert int(dut.m_valid.value) == 0, "m_valid high after reset"
            dut.s_valid.value = 0
            await FallingEdge(dut.clk)
            counts["resets"] += 1
            continue
        valid = rng.random() < input_rate
        ready = rng.random() < output_rate
        dut.s_valid.value = int(valid)
        dut.s_data.value = word
        dut.m_ready.value = int(ready)
        s_ready = int(dut.s_ready.value)
        m_valid = int(dut.m_valid.value)
        m_data = int(dut.m_data.value) if m_valid else None

        # Check capacity and the head of the queue
        assert len(queue) <= depth + 1, "model overfilled"
        if len(queue) < depth:
            assert s_ready, f"cycle {cycle}: s_ready low with {len(queue)} words held"
        if m_valid:
            assert queue, f"cycle {cycle}: m_valid with nothing pushed"
            assert m_data == queue[0], f"cycle {cycle}: m_data {m_data:#x} expected {queue[0]:#x}"
        await FallingEdge(dut.clk)

        # Apply the edge just passed
        if m_valid and ready:
            queue.popleft()
            counts["pops"] += 1
        if valid and s_ready:
            queue.append(word)
            counts["pushes"] += 1
            word = rng.getrandbits(width)
        if not m_valid and queue and cycle > 0:
            counts["empty_with_data"] += 1


# Fail a test that runs past 50,000 cycles
WATCHDOG = {"timeout_time": 50_000 * 3103, "timeout_unit": "ps"}


@cocotb.test(**WATCHDOG)
async def random_traffic(dut):
    """Random pushes and pops with backpressure, a mid-traffic reset and full rate."""
    rng = random.Random(5)
    await start(dut)
    queue = deque()
    counts = {"pushes": 0, "pops": 0, "resets": 0, "empty_with_data": 0}

    # Run under several rates
    for input_rate, output_rate in [(0.9, 0.3), (0.3, 0.9), (0.6, 0.6), (1.0, 1.0)]:
        await traffic(dut, rng, 1500, input_rate, output_rate, queue, counts)
        dut._log.info("rates %.1f/%.1f: %d pushes, %d pops", input_rate, output_rate, counts["pushes"], counts["pops"])

    # Reset in mid-traffic
    await traffic(dut, rng, 600, 0.8, 0.5, queue, counts, reset_at=300)
    dut._log.info("after reset: %d pushes, %d pops", counts["pushes"], counts["pops"])
    assert counts["resets"] == 1
    assert counts["pops"] > 3000, "too few words popped"


@cocotb.test(**WATCHDOG)
async def full_throughput(dut):
    """One word per cycle with both sides always ready."""
    rng = random.Random(9)
    await start(dut)
    queue = deque()
    counts = {"pushes": 0, "pops": 0, "resets": 0, "empty_with_data": 0}
    await traffic(dut, rng, 200, 1.0, 1.0, queue, counts)
    dut._log.info("%d pushes and %d pops in 200 cycles", counts["pushes"], counts["pops"])
    assert counts["pushes"] >= 198, "input side stalled"
    assert counts["pops"] >= 197, "output side stalled"


@pytest.mark.parametrize("width,depth", [(8, 1), (40, 4), (12, 16)])
def test_fifo_runner(width, depth):
    from sim import DV, RTL, run

    run(
        top="coa_fifo",
        sources=[RTL / "coa_fifo.v", DV / "checkers" / "coa_fifo_checker.sv"],
        test_module="test_fifo",
        build_name=f"core/fifo_{width}x{depth}",
        parameters={"WIDTH": width, "DEPTH": depth},
        extra_env={"FIFO_WIDTH": str(width), "FIFO_DEPTH": str(depth)},
    )
