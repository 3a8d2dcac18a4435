# RAM wrapper tests

import os
import random
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import FallingEdge, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from clock_reset import start_clock  # noqa: E402

CYCLES = 3000


def config():
    """Return the build parameters passed through the environment."""
    return {
        "width": int(os.environ["RAM_WIDTH"]),
        "depth": int(os.environ["RAM_DEPTH"]),
        "mapping": os.environ["RAM_MAPPING"],
    }


async def start(dut):
    """Start the clock and settle the inputs."""
    start_clock(dut)
    await FallingEdge(dut.clk)


def check_mapping(dut, mapping):
    """Check that the wrapper took the expected flop or macro branch."""
    if mapping == "flops":
        assert hasattr(dut, "g_flops"), "expected a flop array"
    else:
        assert hasattr(dut, "g_macro"), "expected a macro mapping"
        bank = dut.g_macro.g_bank[0]
        if mapping == "narrow":
            assert hasattr(bank, "g_narrow"), "expected fakeram7_256x32 banks"
        elif mapping == "wide":
            assert hasattr(bank, "g_wide"), "expected fakeram7_2048x39 banks"


async def random_single_port(dut):
    """Random reads and writes on coa_ram_sp against a dictionary."""
    cfg = config()
    check_mapping(dut, cfg["mapping"])
    rng = random.Random(11)
    mask = (1 << cfg["width"]) - 1
    await start(dut)

    # Bias toward hot words and bank edges
    hot = [0, cfg["depth"] - 1, 255 % cfg["depth"], 256 % cfg["depth"], 2047 % cfg["depth"]]
    model = {}
    expected = None
    checked = 0
    dut.en.value = 0
    dut.we.value = 0
    dut.addr.value = 0
    dut.wdata.value = 0
    for cycle in range(CYCLES):
        if expected is not None:
            assert int(dut.rdata.value) == expected, f"cycle {cycle}: rdata {int(dut.rdata.value):#x} expected {expected:#x}"
            checked += 1
        enable = rng.random() < 0.7
        write = rng.random() < (0.7 if cycle < CYCLES // 3 else 0.4)
        address = rng.choice(hot) if rng.random() < 0.2 else rng.randrange(cfg["depth"])
        data = rng.getrandbits(cfg["width"]) & mask
        dut.en.value = int(enable)
        dut.we.value = int(write)
        dut.addr.value = address
        dut.wdata.value = data
        await FallingEdge(dut.clk)

        # Update the model
        if enable and write:
            model[address] = data
        elif enable:
            expected = model.get(address)
        if cycle % 1000 == 999:
            dut._log.info("cycle %d, %d reads checked", cycle + 1, checked)
    assert checked > CYCLES // 4, "too few checked reads"


async def random_one_read_one_write(dut):
    """Random reads and writes on coa_ram_1r1w against a dictionary."""
    cfg = config()
    check_mapping(dut, cfg["mapping"])
    rng = random.Random(23)
    mask = (1 << cfg["width"]) - 1
    await start(dut)

    model = {}
    expected = None
    checked = 0
    collisions = 0
    dut.wr_en.value = 0
    dut.rd_en.value = 0
    dut.wr_addr.value = 0
    dut.rd_addr.value = 0
    dut.wr_data.value = 0
    for cycle in range(CYCLES):
        if expected is not None:
            assert int(dut.rd_data.value) == expected, f"cycle {cycle}: rd_data {int(dut.rd_data.value):#x} expected {expected:#x}"
            checked += 1
        write = rng.random() < 0.6
        read = rng.random() < 0.6
        write_address = rng.randrange(cfg["depth"])
        read_address = write_address if rng.random() < 0.15 else rng.randrange(cfg["depth"])
        data = rng.getrandbits(cfg["width"]) & mask
        dut.wr_en.value = int(write)
        dut.wr_addr.value = write_address
        dut.wr_data.value = data
        dut.rd_en.value = int(read)
        dut.rd_addr.value = read_address
        await FallingEdge(dut.clk)

        # Read before write on a collision
        if read:
            expected = model.get(read_address)
            if write and read_address == write_address and expected is not None:
                collisions += 1
        if write:
            model[write_address] = data
        if cycle % 1000 == 999:
            dut._log.info("cycle %d, %d reads checked, %d collisions", cycle + 1, checked, collisions)
    assert checked > CYCLES // 4, "too few checked reads"
    assert collisions > 10, "too few read-write collisions"


# Fail a test that runs past 30,000 cycles
WATCHDOG = {"timeout_time": 30_000 * 3103, "timeout_unit": "ps"}


@cocotb.test(**WATCHDOG)
async def random_access(dut):
    """Random access of the wrapper under test."""
    if hasattr(dut, "we"):
        await random_single_port(dut)
    else:
        await random_one_read_one_write(dut)


CONFIGS = [
    ("coa_ram_sp", 35, 32, 5, "flops"),
    ("coa_ram_sp", 32, 1024, 10, "narrow"),
    ("coa_ram_sp", 32, 4096, 12, "wide"),
    ("coa_ram_sp", 35, 512, 9, "wide"),
    ("coa_ram_1r1w", 16, 64, 6, "flops"),
    ("coa_ram_1r1w", 32, 1024, 10, "macro"),
    ("coa_ram_1r1w", 100, 96, 7, "macro"),
]


@pytest.mark.parametrize("top,width,depth,addr_width,mapping", CONFIGS)
def test_ram_runner(top, width, depth, addr_width, mapping):
    from sim import DV, RTL, run

    models = sorted((DV / "models").glob("*.v"))
    run(
        top=top,
        sources=[RTL / f"{top}.v", *models],
        test_module="test_ram",
        build_name=f"core/ram_{top}_{width}x{depth}",
        parameters={"WIDTH": width, "DEPTH": depth, "ADDR_WIDTH": addr_width},
        extra_env={"RAM_WIDTH": str(width), "RAM_DEPTH": str(depth), "RAM_MAPPING": mapping},
    )
