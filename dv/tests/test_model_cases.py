# Cases found by the retransmission message model

import os
import random
import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from tb import model as m  # noqa: E402
from tb import sender_model as sm  # noqa: E402
from tb.env import COMMIT, TopEnv  # noqa: E402
from tb.pcap import WINDOW_WARNINGS  # noqa: E402

SEED = int(os.environ.get("COA_SEED", "41"))
WATCHDOG_MS = 20
SLOW_RTO = {"rto_min": 300, "rto_initial": 300, "rto_max": 2000, "retry_limit": 8}


def message(rng, length):
    return bytes(rng.randrange(256) for _ in range(length))


async def setup(dut, seed, timers=SLOW_RTO, **open_args):
    """Start with fast-forward on, set the timers before the open and open session 0."""
    env = TopEnv(dut, seed=seed)
    env.fast_forward = os.environ.get("COA_FAST", "1") == "1"
    await env.start()
    await env.configure()
    await env.configure_timers(**timers)
    await env.open_session(0, **open_args)
    env.log(f"setup done at cycle {env.cycle}, timers {timers}")
    return env


def hold_data(env):
    """Drop every data segment on its way to the peer until the returned switch is cleared."""
    holding = {"on": True}

    def drop(frame):
        seg = m.parse_frame(frame)
        return holding["on"] and seg is not None and bool(seg.payload)

    env.peer.to_peer.drop_if = drop
    return holding


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def zero_window_duplicate_acks(dut):
    """Three duplicate ACKs with a zero window resend no data past SND.UNA + SND.WND.

    The repeats of the ACK that closes the window count as duplicates, and the window cuts the resend to nothing.
    """
    env = await setup(dut, SEED)
    rng = random.Random(SEED)
    await env.write_template(0, 0, message(rng, 64))
    info = env.sessions[0]
    holding = hold_data(env)
    order = await env.send_order(0, 0, decision=COMMIT, decision_cycle=4)
    faults = env.check_order(order)
    una = info.first_seq
    env.log(f"order of 64 bytes at {una:08x} held from the peer, cycle {env.cycle}")

    # Close the window, then send three duplicate ACKs
    first = env.cycle
    for index in range(4):
        env.peer_ack(0, ack=una, window=0)
        await env.cycles(80)
    third = env.cycle
    registers = await env.session_registers(0)
    env.log(f"after the duplicate ACKs: SND.UNA {registers['snd_una']:08x}, RE - SND.UNA {registers['snd_wnd']},"
            f" credit {registers['credit']}")

    # A zero window leaves RE at SND.NXT, so RE - SND.UNA is the flight and the credit is zero
    flight = m.seq_diff(info.next_seq, una)
    if registers["snd_wnd"] != flight or registers["credit"] != 0:
        faults.append(f"RE - SND.UNA {registers['snd_wnd']} and credit {registers['credit']} after the"
                      f" zero-window ACKs, expected {flight} and 0")

    # Nothing may be resent before the window opens
    await env.cycles(3000)
    resent = [s for s in env.engine_segments(0, after=first) if s.payload]
    for segment in resent:
        env.log(f"data segment at cycle {segment.cycle}: {segment.kind} seq {segment.seq:08x},"
                f" {len(segment.payload)} bytes")
        faults.append(f"{segment.kind} of {len(segment.payload)} bytes at {segment.seq:08x} with SND.WND 0")

    # Open the window and let the RTO deliver the order
    holding["on"] = False
    env.peer_ack(0, ack=una)
    await env.wait_segment(0, ("retransmit",), third, env.tick.cycles(2 * SLOW_RTO["rto_max"]), "the go-back")
    await env.drain(timeout=200000)
    faults += env.check_stream(0, sm.max_payload(1460, 1518))
    env.finish("zero_window_duplicate_acks", extra=faults, allowed=WINDOW_WARNINGS)
