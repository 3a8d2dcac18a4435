# Gate-level tests of the risk gate netlist in front of the engine

import os
import random
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parent))
sys.path.insert(0, str(HERE.parent / "system"))

import gate_model as g  # noqa: E402
from gate_checks import reset_from_x as check_reset_from_x  # noqa: E402
from gate_checks import unknown_outputs  # noqa: E402
from tb import model as m  # noqa: E402
from tb.env import beats_of  # noqa: E402
from tb.mac import ABORTED, OK  # noqa: E402
from test_system import MESSAGE, check_intent, finish_phase, queue_case, setup  # noqa: E402

SEED = int(os.environ.get("COA_SEED", "31"))

GATE_OUTPUTS = (
    "gate_decision_commit", "gate_decision_abort", "m_verdict_valid", "gate_irq",
    "s_gaxil_awready", "s_gaxil_wready", "s_gaxil_bvalid", "s_gaxil_arready", "s_gaxil_rvalid",
)

IDLE_INPUTS = (
    "m_axis_tx_tready", "s_axis_rx_tvalid", "s_axis_rx_tdata", "s_axis_rx_tkeep", "s_axis_rx_tlast",
    "s_axis_rx_tuser", "s_trig_valid", "s_trig_session", "s_trig_template", "s_field_valid",
    "s_field_offset", "s_field_data", "s_decision_commit", "s_decision_abort", "m_axis_host_tready",
    "s_axil_awaddr", "s_axil_awvalid", "s_axil_wdata", "s_axil_wstrb", "s_axil_wvalid", "s_axil_bready",
    "s_axil_araddr", "s_axil_arvalid", "s_axil_rready",
    "s_gaxil_awaddr", "s_gaxil_awvalid", "s_gaxil_wdata", "s_gaxil_wstrb", "s_gaxil_wvalid", "s_gaxil_bready",
    "s_gaxil_araddr", "s_gaxil_arvalid", "s_gaxil_rready",
)

SINKS = ("m_axis_tx_tready", "m_axis_host_tready", "s_axil_bready", "s_axil_rready", "s_gaxil_bready",
         "s_gaxil_rready")

# Sessions and cases of the order test, with one failing check
ORDERS = ((0, "pass_late"), (1, "pass_constant"), (0, "price_high"), (1, "pass_late"), (0, "pass_constant"))


async def watch_outputs(dut, names, faults):
    """Note every cycle after the first reset with X or Z on one of names."""
    started = False
    while True:
        await FallingEdge(dut.clk)
        resets = (dut.rst_gate.value, dut.rst_engine.value)
        if not started:
            started = all(r.is_resolvable and int(r) == 0 for r in resets)
            continue
        unknown = unknown_outputs(dut, names)
        if unknown:
            faults.append(unknown)


@cocotb.test()
async def reset_from_x(dut):
    """From an all-X start, every control output of the gate is 0 or 1 in every cycle after reset ends."""
    await check_reset_from_x(dut, ("rst_gate", "rst_engine"), IDLE_INPUTS, GATE_OUTPUTS, SINKS)


@cocotb.test()
async def gate_orders(dut):
    """Passing orders and one failing order through the gate netlist and the engine."""
    unknown = []
    cocotb.start_soon(watch_outputs(dut, GATE_OUTPUTS, unknown))

    # Configure both blocks, wait for SETTLED and enable the gate
    env, layouts = await setup(dut, SEED, sessions=(0, 1), templates=(0, 1))
    rng = random.Random(SEED + 1)
    intended = {}
    orders = []
    for session, name in ORDERS:
        orders.append(queue_case(env, layouts[session], name, rng, intended, delay=rng.randint(0, 40)))
    env.log(f"queued {len(orders)} orders at cycle {env.cycle}: {[name for _, name in ORDERS]}")
    faults = await finish_phase(env, orders, "gate orders")
    faults += check_intent(env, orders, intended)

    # Passing orders leave complete and commit, the failing one is cut with the error flag
    for order in orders:
        name, code = intended[id(order)]
        frame = order.frame
        status = getattr(frame, "status", frame)
        beats = getattr(frame, "beats", None)
        final = None if order.final is None else order.final.code
        env.log(f"order {order.session}/{order.template} ({name}): verdict {g.VERDICT_NAMES[code]}, frame {status}"
                f" with {beats} beats, result {final}")
        if code == g.PASS:
            if status != OK or beats != beats_of(MESSAGE) or final != m.COMMITTED:
                faults.append(f"{name} on session {order.session}: frame {status} with {beats} beats, result {final}")
        elif status != ABORTED or final != m.ABORTED:
            faults.append(f"{name} on session {order.session}: frame {status}, result {final}")

    # Compare the gate's counters, exposure and used notional with the model
    instruments = {layouts[s].ordinary[t] for s in layouts for t in (0, 1)}
    faults += await env.check_gate_registers(env.counters_from, instruments=sorted(instruments),
                                             sessions=sorted(layouts))
    if unknown:
        faults.append(f"{len(unknown)} cycles with X or Z on a gate output, first on {unknown[0]}")
    env.log(f"finished at cycle {env.cycle}")
    env.finish("gate_risk_orders", extra=faults)
