# Control, counter and status test bench

import sys
from pathlib import Path

from cocotb.triggers import ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parent))

from rx_bench import Bench, BenchError, Trigger, m  # noqa: E402

STATE_NAMES = {m.CLOSED: "CLOSED", m.SYN_SENT: "SYN_SENT", m.ESTABLISHED: "ESTABLISHED",
               m.FIN_WAIT_1: "FIN_WAIT_1", m.FIN_WAIT_2: "FIN_WAIT_2", m.CLOSING: "CLOSING",
               m.TIME_WAIT: "TIME_WAIT", m.CLOSE_WAIT: "CLOSE_WAIT", m.LAST_ACK: "LAST_ACK"}
CYCLES_PER_US = 322.265625
WATCHDOG_CYCLES = 300_000


def message(length, salt=0):
    return bytes((i * 11 + salt) & 0xFF for i in range(length))


class CtrlBench(Bench):
    """Bench with exact-cycle receive frames, an irq monitor and the control model checks."""

    def __init__(self, dut, seed=1, **kwargs):
        super().__init__(dut, seed=seed, **kwargs)
        self.rx_at = {}
        self.trigger_cycles = {}
        self.irq_log = {}
        self.faults = []
        self.watchdog = WATCHDOG_CYCLES

    # Cycle hooks

    def _drive(self):
        for frame, user in self.rx_at.pop(self.cycle, []):
            self.rx.send(frame, user=user, gap=0)
        self.triggers += self.trigger_cycles.pop(self.cycle, [])
        if self.cycle > self.watchdog:
            raise BenchError(f"watchdog: test still running after {self.watchdog} cycles")
        super()._drive()

    def _sample(self):
        super()._sample()
        self.irq_log[self.cycle] = int(self.dut.irq.value)

    def send_at(self, cycle, frame, user=False):
        """Start a receive frame in exactly cycle (the source must be idle then)."""
        self.rx_at.setdefault(cycle, []).append((frame, user))

    def trigger_at(self, cycle, session, template, decisions=None, fields=None):
        """Present a trigger from exactly cycle (no other trigger may be queued then)."""
        trigger = Trigger(session, template, decisions or {}, fields or {})
        self.trigger_cycles.setdefault(cycle, []).append(trigger)
        return trigger

    async def irq_now(self):
        await RisingEdge(self.dut.clk)
        await ReadOnly()
        return int(self.dut.irq.value)

    # Setup

    async def prepare(self, delack=0):
        """Configure the globals, take ACKs at once and clear every status and counter the tests check."""
        await self.configure()
        await self.write_checked(m.REG_DELACK_TIME, delack)
        for session in range(self.build.sessions):
            await self.clear_session_status(session)
        await self.write_checked(m.REG_ERROR_STATUS, m.ERROR_MASK)
        for reason in m.DROP_REASONS:
            await self.write_checked(m.REG_DROP_COUNT + 4 * (reason - 1), 0)
        for addr in (m.REG_FIELD_DROPS, m.REG_DECISION_DROPS):
            await self.write_checked(addr, 0)
        self.log.info("cycle %d: globals set, status and counters cleared", self.cycle)

    async def clear_session_status(self, session, counters=True):
        await self.write_checked(m.SESSION_BASE + 64 * session + m.SESSION_EVENTS, m.EVENT_MASK)
        if counters:
            for counter in range(m.COUNTERS):
                await self.write_checked(m.COUNTER_BASE + 64 * session + 4 * counter, 0)

    # Commands and states

    async def command_checked(self, code, session, expect=None):
        """Issue a command, compare its result with the model (and expect) and return it."""
        value = (code << 28) | session
        rst = None
        if code == m.CMD_ABORT and session < self.build.sessions and \
                self.model.sessions[session].state != m.CLOSED:
            rst = self.model.rst_abort_frame(session)
        expected = self.model.command(value)
        result = await self.command(value)
        self.log.info("cycle %d: command %d on session %d answered %d (model %d)", self.cycle, code,
                      session, result, expected)
        if result != expected or (expect is not None and result != expect):
            raise BenchError(f"command {code} session {session}: result {result}, model {expected},"
                             f" test {expect}")
        return result, rst

    async def close(self, session, expect_fin=True):
        """Close a session; with expect_fin, check the FIN frame the model predicts."""
        result, _ = await self.command_checked(m.CMD_CLOSE, session)
        if result == m.CMD_DONE and expect_fin:
            if not self.model.fin_due(session):
                raise BenchError(f"session {session}: the model holds the FIN back")
            fin = self.model.send_fin(session)
            await self.expect_frame(fin, "FIN")
        return result

    async def abort(self, session):
        result, rst = await self.command_checked(m.CMD_ABORT, session)
        if rst is not None:
            await self.expect_frame(rst, "RST")
        return result

    async def expect_state(self, session, state, what=""):
        if self.model.sessions[session].state != state:
            raise BenchError(f"model session {session} is {STATE_NAMES[self.model.sessions[session].state]},"
                             f" the test expected {STATE_NAMES[state]} ({what})")
        value = await self.expect_read(m.SESSION_BASE + 64 * session, f"state {what}")
        self.log.info("cycle %d: session %d in %s%s (%s)", self.cycle, session, STATE_NAMES[state],
                      " closing" if value & 0x10 else "", what)

    async def establish_new_connection(self, session, peer, isn, peer_isn, what="new connection"):
        """Answer a reopened session's SYN from its new peer, check the session, run an order on it and have
        the peer acknowledge the order."""
        self.peers[session] = peer
        await self.peer_send(session, m.SYN | m.ACK, seq=peer_isn, ack=m.seq_add(isn, 1), window=8000,
                             options=m.options_syn(1460, None), note=f"SYN-ACK of the {what}")
        peer.seq = m.seq_add(peer_isn, 1)
        await self.expect_state(session, m.ESTABLISHED, what)
        await self.check_session(session)
        await self.run_order(session, 0)
        await self.peer_send(session, m.ACK, note=f"ACK of the order on the {what}")
        await self.check_session(session)

    async def wait_state(self, session, state, timeout):
        """Poll SESSION_STATE until it shows state; return the cycle of the read that saw it."""
        start = self.cycle
        while True:
            value = (await self.read(m.SESSION_BASE + 64 * session))[1] & 0xF
            if value == state:
                return self.cycle
            if self.cycle - start > timeout:
                raise BenchError(f"session {session} still in state {value} after {timeout} cycles,"
                                 f" expected {STATE_NAMES[state]}")

    # Orders with their results counted

    async def run_order(self, session, template, commit_cycle=8):
        code, order = await super().run_order(session, template, commit_cycle)
        if code is not None:
            seq, length = self.model.launch_check(session, template)[1:]
            self.model.count_results([(code, session, seq, length)])
        else:
            self.model.count_results(order.results())
        return code, order

    async def run_unfinished_order(self, session, template, kind, settle=True):
        """Run an order that ends aborted: "abort" (strategy), "range" (bad field) or "undecided"."""
        code, order = self.model.accept_order(session, template)
        if code is not None:
            raise BenchError(f"model refuses the order with {code}")
        beats = (m.HEADER_BYTES + order.length + 3) // 4
        if kind == "abort":
            trigger = self.trigger(session, template, decisions={6: "abort"})
            order.decide(False)
        elif kind == "range":
            trigger = self.trigger(session, template, fields={1: (50, 0x01020304)}, decisions={9: "commit"})
            order.apply_field(50, 0x01020304, -1)
            order.decide(True)
        else:
            trigger = self.trigger(session, template, decisions={beats + 30: "commit"})
            order.last_beat_loaded()
            order.decide(True)
        expected = order.results()
        results = await self.wait_results(len(expected), timeout=beats + 400)
        if settle:
            await self.settle()
        if [r.key() for r in results] != expected:
            raise BenchError(f"{kind} order at cycle {trigger.cycle}: results {[r.key() for r in results]},"
                             f" expected {expected}")
        passed = self.new_frames()
        if passed:
            raise BenchError(f"{kind} order passed a frame to the MAC")
        self.model.order_end(order)
        self.model.count_results(expected)
        self.log.info("cycle %d: %s order gave %s", self.cycle, kind, [r[0] for r in expected])
        return order

    # Status checks

    async def check_counters(self, session, what=""):
        """Read the 13 counters of a session and compare every known one with the model."""
        faults = []
        for counter in range(m.COUNTERS):
            addr = m.COUNTER_BASE + 64 * session + 4 * counter
            resp, value = await self.read(addr)
            expected = self.model.counter(session, counter)
            if resp != m.OKAY or (expected is not None and value != expected):
                faults.append(f"{m.COUNTER_NAMES[counter]} {value} ({resp}), expected {expected}")
        if faults:
            raise BenchError(f"cycle {self.cycle}: session {session} counters {what}: " + "; ".join(faults))
        known = {m.COUNTER_NAMES[c]: self.model.counter(session, c) for c in range(m.COUNTERS)
                 if self.model.counter(session, c)}
        self.log.info("cycle %d: session %d counters match %s", self.cycle, session, known)

    async def check_drop_counts(self, what=""):
        faults = []
        for reason in m.DROP_REASONS:
            resp, value = await self.read(m.REG_DROP_COUNT + 4 * (reason - 1))
            if value != self.model.drop_counts[reason]:
                faults.append(f"reason {reason}: {value}, expected {self.model.drop_counts[reason]}")
        for addr, name in ((m.REG_FIELD_DROPS, "FIELD_DROPS"), (m.REG_DECISION_DROPS, "DECISION_DROPS")):
            value = (await self.read(addr))[1]
            expected = self.model.read(addr)[1]
            if value != expected:
                faults.append(f"{name}: {value}, expected {expected}")
        if faults:
            raise BenchError(f"cycle {self.cycle}: drop counters {what}: " + "; ".join(faults))
        self.log.info("cycle %d: drop counts match %s", self.cycle,
                      {r: n for r, n in self.model.drop_counts.items() if n})

    async def check_status(self, sessions=(), what=""):
        """Compare ERROR_STATUS, IRQ_STATUS, EVENT_SESSIONS, the sessions' events and errors and irq."""
        for addr in (m.REG_ERROR_STATUS, m.REG_IRQ_STATUS, m.REG_EVENT_SESSIONS_LO, m.REG_EVENT_SESSIONS_HI):
            await self.expect_read(addr, what)
        for session in sessions:
            base = m.SESSION_BASE + 64 * session
            await self.expect_read(base + m.SESSION_EVENTS, f"session {session} events {what}")
            await self.expect_read(base + m.SESSION_LAST_ERROR, f"session {session} last error {what}")
        await self.cycles(4)
        expected = self.model.irq()
        irq = await self.irq_now()
        if expected is not None and irq != expected:
            raise BenchError(f"cycle {self.cycle}: irq {irq}, expected {expected} ({what})")
        self.log.info("cycle %d: status matches: ERROR_STATUS 0x%02x, irq %d (%s)", self.cycle,
                      self.model.error_status, irq, what)

    # Peer segments

    def peer_ack(self, session, **kwargs):
        """A bare ACK of everything the engine sent, at the peer's sequence number."""
        return self.peer_frame(session, m.ACK, **kwargs)

    async def peer_fin(self, session, payload=b"", ack=None, note="FIN"):
        peer = self.peers[session]
        outcome = await self.peer_send(session, m.ACK | m.FIN, payload=payload, ack=ack, note=note)
        peer.seq = m.seq_add(peer.seq, len(payload) + 1)
        return outcome
