# Launch testbench environment and scoreboard

import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from clock_reset import start_in_reset
from launch_model import (
    ABORTED, CLOSE_WAIT, COMMITTED, ESTABLISHED, FORCED_COUNT, FORCED_DEADLINE, FORCED_OVERLAP,
    FORCED_PAD, FORCED_RANGE, FORCED_RESET, FORCED_UNDECIDED, MASK32, REFUSED_CLOSING,
    REFUSED_CREDIT, REFUSED_MSS, REFUSED_STATE, REFUSED_TEMPLATE, Session, build_frame, frame_beats,
    split_beats)


def value(signal):
    return int(signal.value)


class OrderScript:
    """A trigger with its late fields and decision, timed from the handshake."""

    def __init__(self, session, template, earliest=0, fields=(), decision=None, resets=(), gap=None,
                 setup=None, cancel_if_refused=False, stalls=()):
        self.session = session
        self.template = template
        self.earliest = earliest
        self.fields = list(fields)
        self.decision = decision
        self.resets = list(resets)
        self.stalls = list(stalls)
        self.handshake = None
        self.setup = setup
        self.cancel_if_refused = cancel_if_refused
        self.cancelled = False
        self.gap = gap or 0
        if gap is not None:
            self.earliest = None


class HeldWrite:
    """A host write to one template, landed by the template store's hold rule.

    The write is pending from the cycle after arrival. In a cycle where it meets an order in use
    or a trigger handshake on its template it waits and raises the hold from the next cycle, and
    it notes the orders in use then. With the hold up it waits only for those orders and for
    handshakes. It lands in the first cycle it is not held and its memory port is free.
    """

    def __init__(self, arrive, session, template, kind, rewrite):
        self.arrive = arrive
        self.session = session
        self.template = template
        self.kind = kind
        self.rewrite = rewrite
        self.met = None
        self.mask = set()
        self.landed = None


class Env:
    """Drives coa_launch with memory, session-table, strategy and MAC models."""

    def __init__(self, dut, seed, ready_percent=100):
        self.dut = dut
        self.rng = random.Random(seed)
        self.ready_percent = ready_percent
        self.session_count = 1 << len(dut.s_trig_session)
        self.sessions = {s: Session(s, self.rng) for s in range(self.session_count)}
        self.templates = {}
        self.scripts = []
        self.events = {}
        self.fin_requests = []
        self.cycle = 0
        self.records = []
        self.snapshots = {}
        self.pending_reads = (None, None, None)
        self.reset_until = -1
        self.log = dut._log
        self.writes = []
        self.hold = None
        self.write_log = []
        self.actions = {}
        self.last_fire = None

    def template(self, session, index):
        return self.templates[(session, index)]

    def add(self, script):
        self.scripts.append(script)
        return script

    async def start(self):
        dut = self.dut
        start_in_reset(dut, 10, "ns")
        for name in ("s_trig_valid", "s_field_valid", "s_decision_commit", "s_decision_abort",
                     "s_fin_req_valid", "reset_valid"):
            getattr(dut, name).value = 0
        dut.s_trig_session.value = 0
        dut.s_trig_template.value = 0
        dut.s_field_offset.value = 0
        dut.s_field_data.value = 0
        dut.s_fin_req_session.value = 0
        dut.reset_session.value = 0
        dut.m_order_tready.value = 1
        dut.desc_rd_data.value = 0
        dut.desc_rd_valid.value = 0
        dut.hdr_rd_data.value = 0
        dut.msg_rd_data.value = 0
        for port in self.sessions[0].entry():
            getattr(dut, port).value = 0
        dut.hold_valid.value = 0
        dut.hold_addr.value = 0
        dut.rst.value = 1
        for _ in range(4):
            await RisingEdge(dut.clk)
        dut.rst.value = 0
        self.cycle = 0

    # Show a session on the table read port
    def show_entry(self, session):
        for port, field in self.sessions[session].entry().items():
            getattr(self.dut, port).value = field

    # Serve the memories and the session table
    def serve(self):
        dut = self.dut
        desc, hdr, msg = self.pending_reads
        if desc is not None:
            session, index = desc
            template = self.templates.get((session, index))
            if template is None:
                dut.desc_rd_data.value = self.rng.getrandbits(35)
                dut.desc_rd_valid.value = 0
            else:
                dut.desc_rd_data.value = template.desc_word()
                dut.desc_rd_valid.value = template.valid
        else:
            dut.desc_rd_data.value = self.rng.getrandbits(35)
            dut.desc_rd_valid.value = self.rng.getrandbits(1)
        if hdr is not None:
            session, word = hdr
            data = self.sessions[session].header[4 * word:4 * word + 4] if word < 14 else bytes(4)
            dut.hdr_rd_data.value = int.from_bytes(data, "little")
        else:
            dut.hdr_rd_data.value = self.rng.getrandbits(32)
        if msg is not None:
            session, index, word = msg
            template = self.templates.get((session, index))
            dut.msg_rd_data.value = template.word(word) if template else self.rng.getrandbits(32)
        else:
            dut.msg_rd_data.value = self.rng.getrandbits(32)
        self.show_entry(value(dut.st_rd_session))

    # Drive the strategy, control and MAC inputs
    def drive(self):
        dut = self.dut
        action = self.actions.pop(self.cycle, None)
        if action is not None:
            action()
        self.cancel_refused()
        ready = value(dut.s_trig_ready)
        dut.s_trig_valid.value = 0
        fire = None
        waiting = [s for s in self.scripts if s.handshake is None]
        if waiting and waiting[0].earliest is None:
            done = [s.handshake for s in self.scripts if s.handshake is not None]
            waiting[0].earliest = (done[-1] if done else 0) + waiting[0].gap + 1
        if waiting and self.cycle >= waiting[0].earliest:
            script = waiting[0]
            if script.setup is not None:
                script.setup(self.sessions[script.session])
                script.setup = None
                self.show_entry(value(dut.st_rd_session))
            dut.s_trig_valid.value = 1
            dut.s_trig_session.value = script.session
            dut.s_trig_template.value = script.template
            if ready:
                fire = script
                script.handshake = self.cycle
                script.snapshot = self.templates.get((script.session, script.template))
                script.scheduled = []
                for rel, offset, data in script.fields:
                    self.events.setdefault(self.cycle + rel, {})["field"] = (offset, data)
                    script.scheduled.append((self.cycle + rel, "field"))
                if script.decision is not None:
                    rel, kind = script.decision
                    self.events.setdefault(self.cycle + rel, {})["decision"] = kind
                    script.scheduled.append((self.cycle + rel, "decision"))
                for rel, session in script.resets:
                    self.events.setdefault(self.cycle + rel, {})["reset"] = session
                    script.scheduled.append((self.cycle + rel, "reset"))
                for rel in script.stalls:
                    self.events.setdefault(self.cycle + rel, {})["stall"] = True
                self.last_fire = script
                self.snapshots[self.cycle + 2] = None
        event = self.events.pop(self.cycle, {})
        field = event.get("field")
        dut.s_field_valid.value = field is not None
        if field is not None:
            dut.s_field_offset.value = field[0]
            dut.s_field_data.value = field[1]
        else:
            dut.s_field_offset.value = self.rng.getrandbits(9)
            dut.s_field_data.value = self.rng.getrandbits(32)
        decision = event.get("decision")
        dut.s_decision_commit.value = decision in ("commit", "both")
        dut.s_decision_abort.value = decision in ("abort", "both")
        reset = event.get("reset")
        dut.reset_valid.value = reset is not None
        dut.reset_session.value = reset if reset is not None else 0
        if self.fin_requests and self.cycle >= self.fin_requests[0][0]:
            dut.s_fin_req_valid.value = 1
            dut.s_fin_req_session.value = self.fin_requests[0][1]
            if value(dut.s_fin_req_ready):
                self.fin_requests.pop(0)
        else:
            dut.s_fin_req_valid.value = 0
        ready = self.rng.randrange(100) < self.ready_percent
        dut.m_order_tready.value = ready and not event.get("stall")
        dut.rst.value = int(self.cycle < self.reset_until)
        tw = len(dut.s_trig_template)
        if self.hold is not None:
            dut.hold_valid.value = 1
            dut.hold_addr.value = (self.hold.session << tw) | self.hold.template
        else:
            dut.hold_valid.value = 0
            dut.hold_addr.value = self.rng.getrandbits(len(dut.hold_addr))
        return fire

    # Drop the strategy events of a refused trigger
    def cancel_refused(self):
        script = self.last_fire
        if script is None or not script.cancel_if_refused or self.cycle != script.handshake + 1:
            return
        held = self.hold is not None and (self.hold.session, self.hold.template) == (
            script.session, script.template)
        invalid = script.snapshot is not None and not script.snapshot.valid
        if held or invalid:
            for cycle, key in script.scheduled:
                if cycle > script.handshake + 2:
                    self.events.get(cycle, {}).pop(key, None)
            script.cancelled = True

    # Land or hold the host write
    def step_write(self, rec):
        if not self.writes:
            return
        write = self.writes[0]
        if self.cycle <= write.arrive:
            return
        tw = len(self.dut.s_trig_template)
        slot = (write.session << tw) | write.template
        width = tw + len(self.dut.s_trig_session)
        uses = {u for u in range(2) if (rec["use_valid"] >> u) & 1
                and (rec["use_addr"] >> (u * width)) & ((1 << width) - 1) == slot}
        trigger = rec["desc_rd_en"] and rec["desc_rd_addr"] == slot
        port_busy = rec["msg_rd_en"] if write.kind == "word" else rec["desc_rd_en"]
        if write.met is None:
            blocked = bool(uses) or trigger
            if blocked:
                write.met = self.cycle
                write.mask = uses
        else:
            write.mask &= uses
            blocked = bool(write.mask) or trigger
        if write.met is not None and not blocked and not port_busy:
            write.landed = self.cycle
        elif write.met is None and not port_busy:
            write.landed = self.cycle
        if write.landed is not None:
            self.templates[(write.session, write.template)] = write.rewrite(
                self.templates[(write.session, write.template)])
            self.write_log.append(write)
            self.writes.pop(0)
            self.hold = None
        elif write.met is not None:
            self.hold = write

    def sample(self, fire):
        dut = self.dut
        rec = dict(cycle=self.cycle, fire=fire)
        for name in ("rst", "s_trig_valid", "s_trig_ready", "s_field_valid", "s_field_offset", "s_field_data",
                     "s_decision_commit", "s_decision_abort", "reset_valid", "reset_session",
                     "m_order_tvalid", "m_order_tready", "m_order_tdata", "m_order_tkeep",
                     "m_order_tlast", "m_order_tuser", "m_result_valid", "m_result_code",
                     "m_result_session", "m_result_seq", "m_result_length", "m_result_order_forced",
                     "nxt_wr_valid",
                     "nxt_wr_session", "nxt_wr_value", "nxt_wr_fin", "tap_valid", "tap_session",
                     "tap_seq", "tap_data", "tap_keep", "tap_first", "tap_last", "tap_commit",
                     "field_drop", "decision_drop", "fin_done_valid", "fin_done_session",
                     "s_fin_req_valid", "s_fin_req_ready", "s_fin_req_session", "order_wait", "order_checked",
                     "desc_rd_en", "desc_rd_addr", "hdr_rd_en", "hdr_rd_addr", "msg_rd_en",
                     "msg_rd_addr", "use_valid", "use_addr", "hold_valid", "hold_addr",
                     "ack_sent_valid", "ack_sent_session", "ack_sent_value"):
            rec[name] = value(getattr(dut, name))
        self.records.append(rec)
        return rec

    def read_requests(self, rec):
        tw = len(self.dut.s_trig_template)
        desc = hdr = msg = None
        if rec["desc_rd_en"]:
            desc = (rec["desc_rd_addr"] >> tw, rec["desc_rd_addr"] & ((1 << tw) - 1))
        if rec["hdr_rd_en"]:
            hdr = (rec["hdr_rd_addr"] >> 4, rec["hdr_rd_addr"] & 0xF)
        if rec["msg_rd_en"]:
            address = rec["msg_rd_addr"]
            msg = (address >> (tw + 6), (address >> 6) & ((1 << tw) - 1), address & 0x3F)
        self.pending_reads = (desc, hdr, msg)

    async def run(self, cycles):
        dut = self.dut
        for _ in range(cycles):
            await Timer(1, unit="ns")
            self.serve()
            if self.cycle in self.snapshots:
                self.snapshots[self.cycle] = {s: self.sessions[s].snapshot() for s in self.sessions}
            fire = self.drive()
            await ReadOnly()
            rec = self.sample(fire)
            self.step_write(rec)
            await RisingEdge(dut.clk)
            self.read_requests(rec)
            if rec["nxt_wr_valid"]:
                session = self.sessions[rec["nxt_wr_session"]]
                if rec["nxt_wr_fin"]:
                    assert rec["nxt_wr_value"] == (session.snd_nxt + 1) & MASK32, "FIN value"
                session.write_nxt(rec["nxt_wr_value"], rec["nxt_wr_fin"])
            self.cycle += 1
            if self.cycle % 500 == 0:
                self.log.info("cycle %d, %d orders triggered", self.cycle,
                              sum(1 for s in self.scripts if s.handshake is not None))

    async def pulse_reset(self, cycles):
        """Assert rst from the next cycle, then start a fresh record."""
        self.reset_until = self.cycle + cycles
        await self.run(cycles + 1)
        self.scripts = [s for s in self.scripts if s.handshake is None]
        self.events = {}
        self.writes = []
        self.hold = None
        self.snapshots = {}
        self.fin_requests = []
        history = self.records
        self.records = []
        return history

    async def run_until_idle(self, limit=5000):
        """Run until every script is triggered and decided and the stream is quiet."""
        quiet = 0
        for _ in range(limit):
            await self.run(1)
            rec = self.records[-1]
            busy = (any(s.handshake is None for s in self.scripts) or self.events or
                    rec["m_order_tvalid"] or rec["m_result_valid"] or not rec["s_trig_ready"] or
                    self.fin_requests)
            quiet = 0 if busy else quiet + 1
            if quiet >= 8:
                return
        raise AssertionError("testbench did not go idle")


class OrderModel:
    def __init__(self, script, handshake):
        self.script = script
        self.handshake = handshake
        self.session = script.session
        self.refused = None
        self.accepted = False
        self.fields = {}
        self.forced = None
        self.pend = None
        self.decision = None
        self.cut_cycle = None
        self.frame = None
        self.early = None
        self.advance_cycle = None


def check_order_stream(records):
    """Check that a beat holds until its transfer, tvalid stays high through a frame and tuser comes with tlast."""
    shown = None
    start = None
    count = 0
    for rec in records:
        cycle = rec["cycle"]
        if rec["rst"]:
            shown = start = None
            count = 0
            continue
        beat = (rec["m_order_tdata"], rec["m_order_tkeep"], rec["m_order_tlast"], rec["m_order_tuser"])
        if shown is not None:
            assert rec["m_order_tvalid"], f"cycle {cycle}: tvalid fell before the transfer of a beat"
            assert beat == shown, f"cycle {cycle}: beat changed before its transfer"
        elif start is not None:
            assert rec["m_order_tvalid"], \
                f"cycle {cycle}: tvalid fell inside the frame started in cycle {start}, after {count} beats"
        if not rec["m_order_tvalid"]:
            continue
        if start is None:
            start = cycle
        if not rec["m_order_tready"]:
            shown = beat
            continue
        shown = None
        count += 1
        if rec["m_order_tlast"]:
            start = None
            count = 0
        else:
            assert not rec["m_order_tuser"], f"cycle {cycle}: tuser on a beat without tlast"


def evaluate(env):
    """Replay the recorded cycles through the specification rules and compare."""
    records = env.records
    log = env.log
    results = []
    drops = {"field": [], "decision": []}

    # Check the stream handshake rules
    check_order_stream(records)

    # Split the stream into beats and frames
    frames = []
    current = []
    shown = None
    for rec in records:
        if rec["m_order_tvalid"]:
            if shown is None:
                shown = dict(first=rec["cycle"], data=rec["m_order_tdata"], keep=rec["m_order_tkeep"],
                             last=rec["m_order_tlast"], user=rec["m_order_tuser"])
            if rec["m_order_tready"]:
                shown["transfer"] = rec["cycle"]
                current.append(shown)
                if shown["last"]:
                    frames.append(current)
                    current = []
                shown = None
    assert shown is None and not current, "stream ended inside a frame"

    orders = []
    open_order = None
    frame_index = 0
    nxt_expected = []
    ack_expected = []
    tap_expected = []
    pushes = []

    def loaded_high(order, cycle):
        if order.frame is None:
            return -1
        high = -1
        for k, beat in enumerate(order.frame):
            if beat["first"] <= cycle:
                high = k
        return high

    def force(order, code, cycle):
        order.forced = (code, cycle)
        pushes.append((cycle, order.handshake, 0, code, order))
        if order.cut_cycle is None:
            order.cut_cycle = cycle

    def field_checks(order, offset, cycle, template, loaded):
        if offset < 54 or offset + 4 > 54 + template.length:
            return FORCED_RANGE
        if template.pad_mode and offset + 4 > template.pad_offset:
            return FORCED_PAD
        if loaded is not None:
            k = offset // 4
            if loaded >= k - 4 or (not template.pad_mode and loaded >= 8):
                return FORCED_DEADLINE
        for held in order.fields:
            if held != offset and abs(held - offset) < 4:
                return FORCED_OVERLAP
        if offset not in order.fields and len(order.fields) >= 8:
            return FORCED_COUNT
        return None

    last_cycle = records[-1]["cycle"]
    by_cycle = {rec["cycle"]: rec for rec in records}
    for cycle in range(records[0]["cycle"], last_cycle + 1):
        rec = by_cycle[cycle]

        # New order
        if rec["fire"] is not None:
            assert open_order is None, f"cycle {cycle}: trigger taken with an open order"
            order = OrderModel(rec["fire"], cycle)
            orders.append(order)
            open_order = order

        # Launch check in cycle 2
        for order in orders:
            if order.handshake + 2 != cycle:
                continue
            resets = [c for c in range(cycle - 2, cycle)
                      if by_cycle.get(c, {}).get("reset_valid") and by_cycle[c]["reset_session"] == order.session]
            snap = env.snapshots[cycle][order.session]
            template = order_template(env, order)
            # An older committed order counts until the edge after its last transfer, where SND.NXT takes it
            inflight = 0
            for other in orders[:orders.index(order)]:
                if (other.accepted and other.session == order.session and other.forced is None
                        and other.decision is not None and other.decision[0] == "commit"
                        and other.frame[-1]["transfer"] >= cycle):
                    inflight += template_length(env, other)
            if resets or snap["state"] not in (ESTABLISHED, CLOSE_WAIT):
                order.refused = REFUSED_STATE
            elif snap["closing"]:
                order.refused = REFUSED_CLOSING
            elif not template.valid or held_in_cycle_1(env, order, by_cycle):
                order.refused = REFUSED_TEMPLATE
            elif template.length > snap["eff_mss"]:
                order.refused = REFUSED_MSS
            elif template.length + inflight > snap["credit"]:
                order.refused = REFUSED_CREDIT
            order.seq = (snap["snd_nxt"] + inflight) & MASK32
            order.ack = snap["rcv_nxt"]
            order.window = snap["window"]
            order.accepted = order.refused is None
            if order.accepted:
                assert frame_index < len(frames), f"order at cycle {cycle} sent no frame"
                order.frame = frames[frame_index]
                frame_index += 1


        # Deferred check of a handshake-cycle field
        for order in orders:
            if cycle - order.handshake == 1 and order.early is not None and order.pend is None:
                template = order_template(env, order)
                early = order.early
                if early < 54 or early + 4 > 54 + template.length:
                    order.pend = FORCED_RANGE
                elif template.pad_mode and early + 4 > template.pad_offset:
                    order.pend = FORCED_PAD
                if order.pend is not None:
                    order.fields.pop(early, None)

        # Pending forced abort at the check
        for order in orders:
            if order.handshake + 2 == cycle and order.accepted and order.pend is not None:
                force(order, order.pend, cycle)

        # Late field
        if rec["s_field_valid"]:
            order = open_order
            offset = rec["s_field_offset"]
            data = rec["s_field_data"]
            if order is None:
                drops["field"].append(cycle + 1)
            elif order.forced is None and order.pend is None:
                template = order_template(env, order)
                age = cycle - order.handshake
                if age == 0:
                    order.fields[offset] = data
                    order.early = offset
                else:
                    loaded = loaded_high(order, cycle) if age >= 2 else None
                    code = field_checks(order, offset, cycle, template, loaded)
                    if code is None:
                        order.fields[offset] = data
                    elif age == 1:
                        order.pend = code
                    elif order.accepted:
                        force(order, code, cycle)

        # Decision
        if rec["s_decision_commit"] or rec["s_decision_abort"]:
            order = open_order
            if order is None:
                drops["decision"].append(cycle + 1)
            else:
                order.decision = ("abort" if rec["s_decision_abort"] else "commit", cycle)
                open_order = None
                if order.decision[0] == "abort" and order.cut_cycle is None:
                    order.cut_cycle = cycle
                if order.accepted and order.frame is not None and order.frame[-1]["transfer"] < cycle:
                    pushes.append((cycle, order.handshake, 1, ABORTED, order))

        # Session reset, sparing an order whose last beat was loaded already
        if rec["reset_valid"]:
            for order in orders:
                if (order.accepted and order.session == rec["reset_session"] and order.forced is None
                        and order.handshake + 2 <= cycle and order.frame[-1]["first"] - 1 >= cycle):
                    force(order, FORCED_RESET, cycle)

        # Refusal in cycle 2
        for order in orders:
            if order.handshake + 2 == cycle and order.refused is not None:
                pushes.append((cycle, order.handshake, 1, order.refused, order))
                if open_order is order:
                    open_order = None

        # Last beat loaded without a decision
        for order in orders:
            if order.accepted and order.forced is None and order.cut_cycle is None:
                template = order_template(env, order)
                if len(order.frame) == frame_beats(template.length):
                    last = order.frame[-1]
                    if last["first"] - 1 == cycle and (order.decision is None or order.decision[1] > cycle):
                        force(order, FORCED_UNDECIDED, cycle)

    # Check every accepted frame
    for order in orders:
        if not order.accepted:
            continue
        template = order_template(env, order)
        session = env.sessions[order.session]
        expected = split_beats(build_frame(session, template, order.seq, order.ack, order.window, order.fields))
        frame = order.frame
        if order.cut_cycle is not None:
            last_index = min(len(expected) - 1, loaded_high(order, order.cut_cycle) + 1)
        else:
            last_index = len(expected) - 1
        poisoned = order.cut_cycle is not None and loaded_high(order, order.cut_cycle) < len(expected) - 1
        assert len(frame) == last_index + 1, \
            f"order at {order.handshake}: {len(frame)} beats, expected {last_index + 1}"
        for k, beat in enumerate(frame):
            data, keep = expected[k]
            if k == len(frame) - 1 and k != len(expected) - 1:
                keep = 0xF
            if beat["data"] != data or beat["keep"] != keep:
                log.error("order at %d session %d template %d fields %s decision %s forced %s beats first %s",
                          order.handshake, order.session, order.script.template,
                          {o: hex(d) for o, d in order.fields.items()}, order.decision, order.forced,
                          [b["first"] for b in frame[:14]])
                log.error("driven fields %s", [(r["cycle"], r["s_field_offset"], hex(r["s_field_data"]))
                                               for r in records if r["s_field_valid"]
                                               and order.handshake <= r["cycle"] <= frame[-1]["transfer"]])
            assert beat["data"] == data and beat["keep"] == keep, \
                f"order at {order.handshake} beat {k}: {beat['data']:08x}/{beat['keep']:x}, expected {data:08x}/{keep:x}"
        assert frame[-1]["user"] == int(poisoned), f"order at {order.handshake}: tuser {frame[-1]['user']}"
        transfer = frame[-1]["transfer"]
        advance = (not poisoned and order.forced is None and order.decision is not None
                   and order.decision[0] == "commit")
        # Write SND.NXT in the transfer cycle and report the acknowledgment in the next
        if advance:
            nxt_expected.append((transfer, order.session, (order.seq + template.length) & MASK32))
            ack_expected.append((transfer + 1, order.session, order.ack))
        order.advance_cycle = transfer if advance else None
        for k, beat in enumerate(frame):
            if k >= 13:
                keep = beat["keep"] & (0xC if k == 13 else 0xF)
                tap_expected.append((beat["transfer"] + 1, order.session, order.seq, beat["data"], keep,
                                     int(k == 13), beat["last"], int(beat["last"] and advance)))
        decided = order.decision[1] if order.decision else None
        assert decided is not None, f"order at {order.handshake} never decided"
        if decided <= transfer:
            code = COMMITTED if advance else ABORTED
            pushes.append((transfer + 1, order.handshake, 1, code, order))

    # Issue results through the queue
    pushes.sort(key=lambda p: (p[0], p[1], p[2]))
    expected_results = []
    next_free = 0
    for cycle, _, kind, code, order in pushes:
        out = max(cycle + 1, next_free)
        next_free = out + 1
        template = order_template(env, order)
        # Mark the results of a forced order
        order_forced = int(kind == 0 or (code == ABORTED and order.forced is not None))
        expected_results.append((out, code, order.session, order.seq, template.length, order_forced))
    observed = [(r["cycle"], r["m_result_code"], r["m_result_session"], r["m_result_seq"], r["m_result_length"],
                 r["m_result_order_forced"]) for r in records if r["m_result_valid"]]
    for index, (want, got) in enumerate(zip(expected_results, observed)):
        assert want == got, f"result {index}: got {got}, expected {want}"
    assert len(expected_results) == len(observed), \
        f"{len(observed)} results, expected {len(expected_results)}"

    observed_nxt = [(r["cycle"], r["nxt_wr_session"], r["nxt_wr_value"])
                    for r in records if r["nxt_wr_valid"] and not r["nxt_wr_fin"]]
    assert observed_nxt == sorted(nxt_expected), f"SND.NXT writes {observed_nxt}, expected {sorted(nxt_expected)}"
    observed_ack = [(r["cycle"], r["ack_sent_session"], r["ack_sent_value"])
                    for r in records if r["ack_sent_valid"]]
    assert observed_ack == sorted(ack_expected), f"ack_sent {observed_ack}, expected {sorted(ack_expected)}"
    observed_tap = [(r["cycle"], r["tap_session"], r["tap_seq"], r["tap_data"], r["tap_keep"], r["tap_first"],
                     r["tap_last"], r["tap_commit"]) for r in records if r["tap_valid"]]
    assert observed_tap == sorted(tap_expected), "tap beats differ"
    assert [r["cycle"] for r in records if r["field_drop"]] == drops["field"], "field drops differ"
    assert [r["cycle"] for r in records if r["decision_drop"]] == drops["decision"], "decision drops differ"
    assert frame_index == len(frames), "more frames than accepted orders"

    # FIN only on a quiet session
    fins = [r for r in records if r["nxt_wr_valid"] and r["nxt_wr_fin"]]
    for rec in fins:
        for order in orders:
            end = order.handshake + 2 if not order.accepted else order.frame[-1]["transfer"] + 1
            busy = order.session == rec["nxt_wr_session"] and order.handshake <= rec["cycle"] - 1 <= end
            assert not busy, f"cycle {rec['cycle']}: FIN with an order of the session in flight"
    assert sum(r["fin_done_valid"] for r in records) == len(fins), "FIN done count"

    # Hold the trigger ready in cycles 1 and 2 of every trigger, and give cycle 3 away on a refusal
    # An accepted order still undecided at the end of cycle 2 is open in cycle 3.
    for order in orders:
        ready = [by_cycle[order.handshake + k]["s_trig_ready"] if order.handshake + k in by_cycle else None
                 for k in (1, 2, 3)]
        assert ready[0] in (0, None) and ready[1] in (0, None), \
            f"trigger at {order.handshake}: s_trig_ready {ready[:2]} in cycles 1 and 2"
        undecided = order.decision is None or order.decision[1] > order.handshake + 2
        if ready[2] is not None and not by_cycle[order.handshake + 3]["rst"]:
            if not order.accepted:
                assert ready[2] == 1, f"refused trigger at {order.handshake}: s_trig_ready low in cycle 3"
            elif undecided:
                assert ready[2] == 0, f"open order at {order.handshake}: s_trig_ready high in cycle 3"

    # Start each order in cycle 3, or in the cycle after the previous frame's last transfer
    previous = None
    for order in orders:
        if not order.accepted:
            continue
        wanted = order.handshake + 3
        if previous is not None:
            wanted = max(wanted, previous.frame[-1]["transfer"] + 1)
        assert order.frame[0]["first"] == wanted, \
            f"order at {order.handshake}: first beat in cycle {order.frame[0]['first']}, expected {wanted}"
        previous = order

    # Order wait to first transfer or refusal, and checked orders from cycle 3
    # A handshake in the cycle after a refusal is not counted in its own cycle.
    turns = {order.handshake + 3 for order in orders if not order.accepted}
    waiting = set()
    checked = set()
    for order in orders:
        end = order.frame[0]["transfer"] if order.accepted else order.handshake + 2
        start = order.handshake + 1 if order.handshake in turns else order.handshake
        waiting.update(range(start, end + 1))
        if order.accepted:
            checked.update(range(order.handshake + 3, end + 1))
    for rec in records:
        assert rec["order_wait"] == int(rec["cycle"] in waiting), f"cycle {rec['cycle']}: order_wait"
        assert rec["order_checked"] == int(rec["cycle"] in checked), f"cycle {rec['cycle']}: order_checked"
    log.info("checked %d orders, %d frames, %d results, %d SND.NXT writes, %d acknowledgments, %d tap beats",
             len(orders), len(frames), len(observed), len(observed_nxt), len(observed_ack), len(observed_tap))
    return orders


def held_in_cycle_1(env, order, by_cycle):
    """A host write held the order's template in the cycle after its handshake."""
    rec = by_cycle.get(order.handshake + 1)
    if rec is None or not rec["hold_valid"]:
        return False
    tw = len(env.dut.s_trig_template)
    return rec["hold_addr"] == (order.session << tw) | order.script.template


def order_template(env, order):
    """The template as the order's handshake found it."""
    snapshot = getattr(order.script, "snapshot", None)
    return snapshot if snapshot is not None else env.template(order.session, order.script.template)


def template_length(env, order):
    return order_template(env, order).length
