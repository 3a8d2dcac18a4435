# Session table tests

import os
import random
import re
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from clock_reset import start_in_reset  # noqa: E402

MASK32 = 0xFFFFFFFF
STATE_CLOSED = 0


def field_widths():
    """Read the field widths from the shared definitions."""
    text = (Path(__file__).resolve().parents[3] / "rtl" / "coa_defs.vh").read_text()
    values = {name: int(value) for name, value in re.findall(r"localparam\s+(ENTRY_\w+_W)\s*=\s*(\d+);", text)}
    return {
        "SND_UNA": 32, "SND_NXT": 32, "RE": 32, "SND_WND": 32, "WL1": 32, "WL2": 32,
        "RCV_NXT": 32, "CREDIT": values["ENTRY_CREDIT_W"], "DUP_COUNT": values["ENTRY_DUP_COUNT_W"],
        "EFF_MSS": values["ENTRY_MSS_W"], "LOC_MSS": values["ENTRY_MSS_W"],
        "PEER_SCALE": values["ENTRY_SCALE_W"], "RCV_SCALE": values["ENTRY_SCALE_W"], "WS_OK": 1,
        "FIN_SENT": 1, "RCV_WND": 16, "SYN_WND": 16, "IP_SUM": 16, "TCP_SUM": 16,
        "STATE": values["ENTRY_STATE_W"], "CLOSING": 1,
    }


FIELDS = field_widths()

# Fields of every read port, named as the port suffix and the model field
PORT_FIELDS = {
    "launch": ["STATE", "CLOSING", "CREDIT", "EFF_MSS", "SND_NXT", "RCV_NXT", "WS_OK", "RCV_WND",
               "SYN_WND", "IP_SUM", "TCP_SUM"],
    "arb": ["SND_UNA", "SND_NXT", "RCV_NXT", "LOC_MSS", "RCV_SCALE", "WS_OK", "RCV_WND", "SYN_WND",
            "IP_SUM", "TCP_SUM"],
    "rx": ["STATE", "SND_UNA", "SND_NXT", "SND_WND", "WL1", "WL2", "RCV_NXT", "DUP_COUNT", "LOC_MSS",
           "WS_OK", "PEER_SCALE", "RCV_SCALE", "RCV_WND", "SYN_WND", "FIN_SENT"],
    "ctrl": ["STATE", "CLOSING", "SND_UNA", "SND_NXT", "RE", "RCV_NXT", "WS_OK", "PEER_SCALE",
             "EFF_MSS", "CREDIT"],
    "rtx": ["STATE", "SND_UNA", "SND_NXT", "SND_WND", "FIN_SENT", "EFF_MSS", "RCV_NXT", "RCV_WND",
            "SYN_WND", "WS_OK", "IP_SUM", "TCP_SUM"],
    "tmr": ["STATE", "SND_UNA", "SND_NXT", "CREDIT", "EFF_MSS", "FIN_SENT", "WND_ZERO"],
}
READERS = list(PORT_FIELDS)


def expected_field(entry, name):
    """Return a field of a model entry, with the zero-window flag derived from SND.WND."""
    if name == "WND_ZERO":
        return None if entry["SND_WND"] is None else int(entry["SND_WND"] == 0)
    return entry[name]


class SessionTableModel:
    """Session table written from the unit contract; None marks a field not known."""

    def __init__(self, sessions, ring_width):
        self.sessions = sessions
        self.ring_bytes = 1 << ring_width
        self.entries = [{name: None for name in FIELDS} for _ in range(sessions)]

    def reset(self):
        for entry in self.entries:
            for name in FIELDS:
                entry[name] = None
            entry["STATE"] = STATE_CLOSED
            entry["CLOSING"] = 0

    def apply(self, w):
        """Apply the writes of one cycle, all reading the values before the edge."""
        old = [dict(entry) for entry in self.entries]
        for s in range(self.sessions):
            entry = self.entries[s]
            nxt_hit = w["nxt_valid"] and w["nxt_session"] == s
            rx_hit = w["rx_valid"] and w["rx_session"] == s
            re_hit = rx_hit and w["re_en"]
            if w["init_valid"] and w["init_session"] == s:
                isn = w["isn"]
                entry.update(SND_UNA=isn, SND_NXT=(isn + 1) & MASK32, RE=(isn + 1) & MASK32, CREDIT=0,
                             SND_WND=0, WL1=0, WL2=0, RCV_NXT=0, DUP_COUNT=0, PEER_SCALE=0, WS_OK=0,
                             FIN_SENT=0, EFF_MSS=w["loc_mss"],
                             LOC_MSS=w["loc_mss"], RCV_SCALE=w["rcv_scale"], RCV_WND=w["rcv_wnd"],
                             SYN_WND=w["syn_wnd"], IP_SUM=w["ip_sum"], TCP_SUM=w["tcp_sum"])
            else:
                if nxt_hit:
                    entry["SND_NXT"] = w["nxt_value"]
                    if w["nxt_fin"]:
                        entry["FIN_SENT"] = 1
                if nxt_hit or re_hit:
                    nxt_new = w["nxt_value"] if nxt_hit else old[s]["SND_NXT"]
                    re_new = w["re"] if re_hit else old[s]["RE"]
                    if nxt_new is None or re_new is None:
                        entry["RE"] = entry["CREDIT"] = None
                    elif (re_new - nxt_new) & MASK32 >= 1 << 31:
                        entry["RE"] = nxt_new
                        entry["CREDIT"] = 0
                    else:
                        entry["RE"] = re_new
                        entry["CREDIT"] = (re_new - nxt_new) & MASK32
                        assert entry["CREDIT"] <= self.ring_bytes, "test drove RE beyond the ring"
                if rx_hit and w["una_en"]:
                    entry["SND_UNA"] = w["una"]
                if rx_hit and w["wnd_en"]:
                    entry.update(SND_WND=w["wnd"], WL1=w["wl1"], WL2=w["wl2"])
                if rx_hit and w["rcv_nxt_en"]:
                    entry["RCV_NXT"] = w["rcv_nxt"]
                if rx_hit and w["dup_en"]:
                    entry["DUP_COUNT"] = w["dup"]
                if rx_hit and w["opt_en"]:
                    entry.update(EFF_MSS=w["eff_mss"], PEER_SCALE=w["peer_scale"], WS_OK=w["ws_ok"])
            if w["state_valid"] and w["state_session"] == s:
                entry.update(STATE=w["state"], CLOSING=w["closing"])


def idle_writes():
    """Return a write set with every enable low."""
    return {
        "nxt_valid": 0, "nxt_session": 0, "nxt_value": 0, "nxt_fin": 0,
        "rx_valid": 0, "rx_session": 0, "una_en": 0, "una": 0, "wnd_en": 0, "wnd": 0, "wl1": 0, "wl2": 0,
        "re_en": 0, "re": 0, "rcv_nxt_en": 0, "rcv_nxt": 0, "dup_en": 0, "dup": 0, "opt_en": 0,
        "eff_mss": 0, "peer_scale": 0, "ws_ok": 0,
        "init_valid": 0, "init_session": 0, "isn": 0, "loc_mss": 0, "rcv_scale": 0, "rcv_wnd": 0,
        "syn_wnd": 0, "ip_sum": 0, "tcp_sum": 0,
        "state_valid": 0, "state_session": 0, "state": 0, "closing": 0,
    }


PORTS = {
    "nxt_valid": "nxt_wr_valid", "nxt_session": "nxt_wr_session", "nxt_value": "nxt_wr_value",
    "nxt_fin": "nxt_wr_fin", "rx_valid": "rx_wr_valid", "rx_session": "rx_wr_session",
    "una_en": "rx_wr_una_en", "una": "rx_wr_una", "wnd_en": "rx_wr_wnd_en", "wnd": "rx_wr_wnd",
    "wl1": "rx_wr_wl1", "wl2": "rx_wr_wl2", "re_en": "rx_wr_re_en", "re": "rx_wr_re",
    "rcv_nxt_en": "rx_wr_rcv_nxt_en", "rcv_nxt": "rx_wr_rcv_nxt", "dup_en": "rx_wr_dup_en",
    "dup": "rx_wr_dup", "opt_en": "rx_wr_opt_en", "eff_mss": "rx_wr_eff_mss",
    "peer_scale": "rx_wr_peer_scale", "ws_ok": "rx_wr_ws_ok", "init_valid": "init_valid",
    "init_session": "init_session", "isn": "init_isn", "loc_mss": "init_loc_mss",
    "rcv_scale": "init_rcv_scale", "rcv_wnd": "init_rcv_wnd", "syn_wnd": "init_syn_wnd",
    "ip_sum": "init_ip_sum", "tcp_sum": "init_tcp_sum", "state_valid": "state_wr_valid",
    "state_session": "state_wr_session", "state": "state_wr_state", "closing": "state_wr_closing",
}


class Bench:
    """Drives the write ports, samples the read ports and keeps the model in step."""

    def __init__(self, dut):
        self.dut = dut
        self.sessions = 1 << int(os.environ["ST_SESSION_WIDTH"])
        self.model = SessionTableModel(self.sessions, int(os.environ["ST_RING_WIDTH"]))
        self.checked = 0

    async def start(self):
        start_in_reset(self.dut)
        self.drive(idle_writes())
        await self.reset()

    async def reset(self, cycles=2):
        self.dut.rst.value = 1
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        self.dut.rst.value = 0
        self.model.reset()
        await FallingEdge(self.dut.clk)

    def drive(self, writes):
        for key, port in PORTS.items():
            getattr(self.dut, port).value = writes[key]

    async def cycle(self, writes, readers=None):
        """Drive one cycle of writes, check the read ports before the edge, then update the model."""
        readers = readers or [random.randrange(self.sessions) for _ in READERS]
        self.drive(writes)
        for name, session in zip(READERS, readers):
            getattr(self.dut, f"{name}_rd_session").value = session
        await ReadOnly()
        for name, session in zip(READERS, readers):
            self.check(name, session)
        await RisingEdge(self.dut.clk)
        self.model.apply(writes)
        await FallingEdge(self.dut.clk)

    def check(self, reader, session):
        expected = self.model.entries[session]
        for name in PORT_FIELDS[reader]:
            port = getattr(self.dut, f"{reader}_rd_{name.lower()}")
            width = 1 if name == "WND_ZERO" else FIELDS[name]
            assert len(port) == width, f"{reader}_rd_{name.lower()} is {len(port)} bits, expected {width}"
            value = expected_field(expected, name)
            if value is None:
                continue
            got = int(port.value)
            assert got == value, f"{reader}_rd_{name.lower()} of session {session}: {got:#x}, expected {value:#x}"
            self.checked += 1

    def field(self, session, name):
        assert int(self.dut.ctrl_rd_session.value) == session
        return int(getattr(self.dut, f"ctrl_rd_{name.lower()}").value)

    def open_writes(self, session, isn, rng):
        writes = idle_writes()
        writes.update(init_valid=1, init_session=session, isn=isn, loc_mss=rng.randrange(64, 1461),
                      rcv_scale=rng.randrange(15), rcv_wnd=rng.getrandbits(16), syn_wnd=rng.getrandbits(16),
                      ip_sum=rng.getrandbits(16), tcp_sum=rng.getrandbits(16))
        return writes


# Fail a test that runs past 50,000 cycles
WATCHDOG = {"timeout_time": 50_000 * 3103, "timeout_unit": "ps"}


@cocotb.test(**WATCHDOG)
async def right_edge_floor(dut):
    """A lowered RE followed by an SND.NXT advance leaves RE at SND.NXT with no credit."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(1)
    session = bench.sessions - 1

    # Open, then set SND.UNA and RE
    await bench.cycle(bench.open_writes(session, 999, rng))
    writes = idle_writes()
    writes.update(rx_valid=1, rx_session=session, una_en=1, una=1000, re_en=1, re=2000)
    await bench.cycle(writes)
    assert bench.model.entries[session]["CREDIT"] == 1000

    # Lower RE to SND.NXT
    writes = idle_writes()
    writes.update(rx_valid=1, rx_session=session, re_en=1, re=1000)
    await bench.cycle(writes)

    # Advance SND.NXT past RE
    writes = idle_writes()
    writes.update(nxt_valid=1, nxt_session=session, nxt_value=1064)
    await bench.cycle(writes, readers=[session] * len(READERS))
    await bench.cycle(idle_writes(), readers=[session] * len(READERS))
    re_value = bench.field(session, "RE")
    credit = bench.field(session, "CREDIT")
    dut._log.info("sequential case: RE %d, credit %d", re_value, credit)
    assert re_value == 1064 and credit == 0, f"RE {re_value}, credit {credit}, expected 1064 and 0"

    # Repeat in one cycle
    await bench.cycle(bench.open_writes(session, 999, rng))
    writes = idle_writes()
    writes.update(rx_valid=1, rx_session=session, una_en=1, una=1000, re_en=1, re=2000)
    await bench.cycle(writes)
    writes = idle_writes()
    writes.update(rx_valid=1, rx_session=session, re_en=1, re=1000, nxt_valid=1, nxt_session=session,
                  nxt_value=1064)
    await bench.cycle(writes)
    await bench.cycle(idle_writes(), readers=[session] * len(READERS))
    re_value = bench.field(session, "RE")
    credit = bench.field(session, "CREDIT")
    dut._log.info("same-cycle case: RE %d, credit %d", re_value, credit)
    assert re_value == 1064 and credit == 0, f"RE {re_value}, credit {credit}, expected 1064 and 0"

    # Raise RE and SND.NXT together
    writes = idle_writes()
    writes.update(rx_valid=1, rx_session=session, re_en=1, re=1300, nxt_valid=1, nxt_session=session,
                  nxt_value=1100)
    await bench.cycle(writes)
    await bench.cycle(idle_writes(), readers=[session] * len(READERS))
    assert bench.field(session, "RE") == 1300 and bench.field(session, "CREDIT") == 200
    assert bench.checked > 0


@cocotb.test(**WATCHDOG)
async def read_ports_see_previous_edge(dut):
    """The read ports show a write from the next cycle on, never in its own cycle."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(3)
    session = bench.sessions - 1
    on_session = [session] * len(READERS)

    # Read in the open cycle
    await bench.cycle(bench.open_writes(session, 0xFFFFFFF0, rng), readers=on_session)
    await bench.cycle(idle_writes(), readers=on_session)
    assert int(dut.tmr_rd_snd_nxt.value) == 0xFFFFFFF1 and int(dut.rtx_rd_snd_una.value) == 0xFFFFFFF0

    # Start with a zero window
    assert int(dut.tmr_rd_wnd_zero.value) == 1 and int(dut.rtx_rd_snd_wnd.value) == 0

    # Check each write around its edge
    steps = [
        dict(rx_valid=1, rx_session=session, re_en=1, re=0x00000100, rcv_nxt_en=1, rcv_nxt=0x12345678),
        dict(nxt_valid=1, nxt_session=session, nxt_value=0x00000040, nxt_fin=1),
        dict(rx_valid=1, rx_session=session, una_en=1, una=0x00000040, opt_en=1, eff_mss=536, peer_scale=7,
             ws_ok=1),
        dict(state_valid=1, state_session=session, state=3, closing=1),
        dict(rx_valid=1, rx_session=session, wnd_en=1, wnd=0x00000100, wl1=0x11, wl2=0x22),
    ]
    for step in steps:
        writes = idle_writes()
        writes.update(step)
        before = dict(bench.model.entries[session])
        await bench.cycle(writes, readers=on_session)
        await bench.cycle(idle_writes(), readers=on_session)
        changed = [name for name in FIELDS if bench.model.entries[session][name] != before[name]]
        dut._log.info("write %s changed %s", sorted(step), changed)
        assert changed, "step changed nothing in the model"
    assert int(dut.tmr_rd_credit.value) == 0x100 - 0x40
    assert int(dut.tmr_rd_fin_sent.value) == 1 and int(dut.rtx_rd_fin_sent.value) == 1
    assert int(dut.rtx_rd_eff_mss.value) == 536 and int(dut.rtx_rd_ws_ok.value) == 1
    assert int(dut.tmr_rd_wnd_zero.value) == 0 and int(dut.rtx_rd_snd_wnd.value) == 0x100
    assert bench.checked > 0


def random_writes(bench, rng, opened):
    """Draw one cycle of writes that keeps to the writers' contracts."""
    model = bench.model
    ring = model.ring_bytes
    hot = rng.sample(range(bench.sessions), min(2, bench.sessions))
    pick = (lambda: rng.choice(hot)) if rng.random() < 0.6 else (lambda: rng.randrange(bench.sessions))
    writes = idle_writes()

    # Advance SND.NXT from launch
    if rng.random() < 0.4:
        session = pick()
        if session in opened:
            fin = rng.random() < 0.05
            step = 1 if fin else rng.randrange(1, 257)
            writes.update(nxt_valid=1, nxt_session=session, nxt_fin=int(fin),
                          nxt_value=(model.entries[session]["SND_NXT"] + step) & MASK32)

    # Write parser groups
    if rng.random() < 0.5:
        session = pick()
        if session in opened:
            entry = model.entries[session]
            una = entry["SND_UNA"]
            outstanding = (entry["SND_NXT"] - una) & MASK32
            new_una = (una + rng.randrange(outstanding + 1)) & MASK32
            writes.update(rx_valid=1, rx_session=session)
            if rng.random() < 0.5:
                writes.update(una_en=1, una=new_una)
            if rng.random() < 0.5:
                base = new_una if writes["una_en"] else una
                window = rng.choice([0, rng.randrange(1 << 16), rng.randrange(1 << 30)])
                ring_edge = ((base & ~3) + ring) & MASK32
                window_edge = (base + window) & MASK32
                edge = window_edge if ((window_edge - ring_edge) & MASK32) >= 1 << 31 else ring_edge
                writes.update(re_en=1, re=edge)
            if rng.random() < 0.4:
                writes.update(wnd_en=1, wnd=rng.getrandbits(32), wl1=rng.getrandbits(32), wl2=rng.getrandbits(32))
            if rng.random() < 0.3:
                writes.update(rcv_nxt_en=1, rcv_nxt=rng.getrandbits(32))
            if rng.random() < 0.3:
                writes.update(dup_en=1, dup=rng.randrange(4))
            if rng.random() < 0.2:
                writes.update(opt_en=1, eff_mss=rng.randrange(64, 1461), peer_scale=rng.randrange(15),
                              ws_ok=rng.randrange(2))

    # Open or change a state
    if rng.random() < 0.05:
        session = rng.randrange(bench.sessions)
        busy = {writes["nxt_session"] if writes["nxt_valid"] else None,
                writes["rx_session"] if writes["rx_valid"] else None}
        if session not in busy:
            isn = rng.choice([rng.getrandbits(32), MASK32 - rng.randrange(600), MASK32])
            writes.update(bench.open_writes(session, isn, rng))
            opened.add(session)
    if rng.random() < 0.2:
        writes.update(state_valid=1, state_session=pick(), state=rng.randrange(9), closing=rng.randrange(2))
    return writes


@cocotb.test(**WATCHDOG)
async def random_writes_all_ports(dut):
    """Random same-cycle writes on every port, checked on all six read ports, with a reset mid-run."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(7)
    random.seed(8)
    opened = set()
    floors = 0
    combined = 0

    # Open every session
    for session in range(bench.sessions):
        isn = MASK32 - rng.randrange(300) if session % 3 == 0 else rng.getrandbits(32)
        await bench.cycle(bench.open_writes(session, isn, rng))
        opened.add(session)

    for step in range(6000):
        writes = random_writes(bench, rng, opened)
        if writes["nxt_valid"] and writes["rx_valid"] and writes["re_en"] and writes["nxt_session"] == writes["rx_session"]:
            combined += 1
        await bench.cycle(writes)
        if writes["nxt_valid"] and bench.model.entries[writes["nxt_session"]]["CREDIT"] == 0:
            floors += 1

        # Reset mid-traffic and write at once
        if step == 3000:
            await bench.reset(cycles=1)
            opened.clear()
            await bench.cycle(bench.open_writes(0, 12345, rng), readers=[1 % bench.sessions] * len(READERS))
            opened.add(0)
            for session in range(bench.sessions):
                await bench.cycle(idle_writes(), readers=[session] * len(READERS))
            for session in range(1, bench.sessions):
                await bench.cycle(bench.open_writes(session, rng.getrandbits(32), rng))
                opened.add(session)
        if step % 1000 == 999:
            dut._log.info("step %d: %d field checks, %d floored, %d combined writes",
                          step + 1, bench.checked, floors, combined)
    assert floors > 20, "too few credit floors"
    assert combined > 20, "too few same-cycle RE and SND.NXT writes"
    assert bench.checked > 100000, "too few field checks"


@pytest.mark.parametrize("build", ["large", "small"])
def test_session_table_runner(build):
    from sim import DV, LARGE, RTL, SMALL, run

    params = LARGE if build == "large" else SMALL
    run(
        top="coa_session_table",
        sources=[RTL / "coa_session_table.v", DV / "checkers" / "coa_session_table_checker.sv"],
        test_module="test_session_table",
        build_name=f"core/session_table_{build}",
        parameters={"SESSION_WIDTH": params["SESSION_WIDTH"], "RING_WIDTH": params["RING_WIDTH"]},
        extra_env={"ST_SESSION_WIDTH": str(params["SESSION_WIDTH"]), "ST_RING_WIDTH": str(params["RING_WIDTH"])},
    )
