# Gate-level tests of the synthesized netlist

import os
import random
import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from gate_checks import reset_from_x as check_reset_from_x
from gate_checks import unknown_outputs
from tb import model as m
from tb.env import ABORT, COMMIT, TopEnv, beats_of

SEED = int(os.environ.get("COA_SEED", "11"))

CONTROL_OUTPUTS = (
    "m_axis_tx_tvalid", "m_axis_tx_tlast", "m_axis_tx_tuser",
    "s_axis_rx_tready", "s_trig_ready", "m_result_valid",
    "m_axis_host_tvalid", "m_axis_host_tlast",
    "s_axil_awready", "s_axil_wready", "s_axil_bvalid", "s_axil_arready", "s_axil_rvalid",
    "irq",
)

IDLE_INPUTS = (
    "m_axis_tx_tready", "s_axis_rx_tvalid", "s_axis_rx_tdata", "s_axis_rx_tkeep", "s_axis_rx_tlast",
    "s_axis_rx_tuser", "s_trig_valid", "s_trig_session", "s_trig_template", "s_field_valid",
    "s_field_offset", "s_field_data", "s_decision_commit", "s_decision_abort", "m_axis_host_tready",
    "s_axil_awaddr", "s_axil_awvalid", "s_axil_wdata", "s_axil_wstrb", "s_axil_wvalid", "s_axil_bready",
    "s_axil_araddr", "s_axil_arvalid", "s_axil_rready",
)

SINKS = ("m_axis_tx_tready", "m_axis_host_tready", "s_axil_bready", "s_axil_rready")


@cocotb.test()
async def reset_from_x(dut):
    """From an all-X start, every control output is 0 or 1 in every cycle after reset ends."""
    await check_reset_from_x(dut, ("rst",), IDLE_INPUTS, CONTROL_OUTPUTS, SINKS)


@cocotb.test()
async def two_session_orders(dut):
    """Orders on two sessions, one committed and one aborted, checked against the model and tshark."""
    env = TopEnv(dut, seed=SEED)
    watch = []
    env.monitors.append(lambda cycle: watch.append(cycle) if unknown_outputs(dut, CONTROL_OUTPUTS) else None)
    await env.start()
    await env.configure()
    for session in (0, 1):
        await env.open_session(session)
        env.log(f"session {session} established at cycle {env.cycle}")

    # Write one template per session
    rng = random.Random(SEED)
    lengths = {0: 64, 1: 97}
    for session, length in lengths.items():
        await env.write_template(session, 1, bytes(rng.randrange(256) for _ in range(length)))
    env.log(f"templates written at cycle {env.cycle}")

    # Commit on session 0, abort on the last beat on session 1, then commit on session 1
    faults = []
    committed = await env.send_order(0, 1, decision=COMMIT, decision_cycle=4)
    aborted = await env.send_order(1, 1, decision=ABORT, decision_at_last_load=True)
    after = await env.send_order(1, 1, decision=COMMIT, decision_cycle=6)
    for order in (committed, aborted, after):
        faults += env.check_order(order)
        env.log(f"order {order.session}/{order.template}: {[str(r) for r in order.results]}")
    if [r.code for r in committed.results] != [m.COMMITTED]:
        faults.append(f"committed order gave {[r.code for r in committed.results]}")
    if [r.code for r in aborted.results] != [m.ABORTED]:
        faults.append(f"aborted order gave {[r.code for r in aborted.results]}")
    if aborted.frame is None or isinstance(aborted.frame, str) or aborted.frame.status != "aborted" \
            or aborted.frame.beats != beats_of(lengths[1]):
        faults.append(f"aborted frame: {getattr(aborted.frame, 'status', aborted.frame)}")
    await env.drain()

    # Compare SND.NXT with the bytes the model committed
    for session in (0, 1):
        registers = await env.session_registers(session)
        expected = env.sessions[session].next_seq
        if registers["snd_nxt"] != expected:
            faults.append(f"session {session}: SND.NXT {registers['snd_nxt']:08x}, expected {expected:08x}")
    if watch:
        faults.append(f"{len(watch)} cycles with X or Z on a control output, first in cycle {watch[0]}")
    env.log(f"finished at cycle {env.cycle}")
    env.finish("gate_two_session_orders", extra=faults)
