# Register map tests

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parent))

import ctrl_bench  # noqa: E402
from ctrl_bench import CtrlBench  # noqa: E402
from rx_bench import BenchError, m  # noqa: E402

# ISNs 2 KiB below the wrap
WRAP_ISN = 0xFFFFF800
WRAP_PEER_ISN = 0x01000000

GLOBAL_REGISTERS = (m.REG_ID, m.REG_BUILD, m.REG_LOCAL_MAC_LO, m.REG_LOCAL_MAC_HI, m.REG_LOCAL_IP,
                    m.REG_BG_CAP, m.REG_TICK_INCREMENT, m.REG_TICK_MODULUS, m.REG_RTO_MIN, m.REG_RTO_MAX,
                    m.REG_RTO_INITIAL, m.REG_RETRY_LIMIT, m.REG_DELACK_TIME, m.REG_KEEPALIVE_IDLE,
                    m.REG_KEEPALIVE_INTERVAL, m.REG_KEEPALIVE_COUNT, m.REG_TIME_WAIT_TIME,
                    m.REG_ERROR_STATUS, m.REG_ERROR_ENABLE, m.REG_EVENT_ENABLE, m.REG_IRQ_STATUS,
                    m.REG_EVENT_SESSIONS_LO, m.REG_EVENT_SESSIONS_HI, m.REG_FIELD_DROPS,
                    m.REG_DECISION_DROPS, *(m.REG_DROP_COUNT + 4 * i for i in range(12)),
                    m.REG_OPEN_REMOTE_MAC_LO, m.REG_OPEN_REMOTE_MAC_HI, m.REG_OPEN_REMOTE_IP,
                    m.REG_OPEN_PORTS, m.REG_OPEN_MSS, m.REG_OPEN_RCV_WINDOW, m.REG_OPEN_RCV_SCALE,
                    m.REG_OPEN_ISN, m.REG_COMMAND_STATUS)

# Reserved in both builds
RESERVED = (0x008, 0x00C, 0x01C, 0x054, 0x07C, 0x098, 0x0A0, 0x0BC, 0x0F8, 0x0FC, 0x120,
            0x13C, 0x148, 0x1000, 0xFFFC, m.SESSION_BASE + 0x24, m.SESSION_BASE + 0x3C,
            m.SESSION_BASE + 64 + 0x28, m.COUNTER_BASE + 0x34, m.COUNTER_BASE + 0x38,
            m.COUNTER_BASE + 0x3C, 0x30000, m.DESC_BASE + 64 * 256, 0x80000, 0xFFFFC)

# Write only legal values, because the tick must stay below its modulus
TICK_REGISTERS = (m.REG_TICK_INCREMENT, m.REG_TICK_MODULUS)


def message(length, salt=0):
    return bytes((i * 13 + salt) & 0xFF for i in range(length))


async def started(dut, seed, raw_axil=False):
    bench = CtrlBench(dut, seed=seed)
    await bench.start(raw_axil=raw_axil)
    return bench


@cocotb.test()
async def test_register_reset_values(dut):
    """Every global register and each session's state read their reset values; ID and BUILD are right."""
    bench = await started(dut, 31)
    for addr in GLOBAL_REGISTERS:
        value = await bench.expect_read(addr, "after reset")
        dut._log.info("0x%06x = 0x%08x", addr, value)
    for session in (0, bench.build.sessions - 1):
        await bench.expect_read(m.SESSION_BASE + m.SESSION_STRIDE * session, "state after reset")
    dut._log.info("BUILD 0x%08x for %d sessions", bench.model.build.build_register, bench.build.sessions)
    bench.finish()


@cocotb.test()
async def test_register_read_write(dut):
    """RW registers keep their fields, BG_CAP is clamped, RO registers ignore writes."""
    bench = await started(dut, 32)
    patterns = (0xFFFFFFFF, 0x00000000, 0xA5A55A5A, 0x12345678)
    registers = [addr for addr in m.RW_MASKS if addr not in TICK_REGISTERS]
    faults = []
    for pattern in patterns:
        for addr in registers:
            await bench.write_checked(addr, pattern)
        for addr in registers:
            _, expected, _ = bench.model.read(addr)
            value = (await bench.read(addr))[1]
            if value != expected:
                faults.append(f"0x{addr:06x} reads 0x{value:08x} after 0x{pattern:08x}, expected 0x{expected:08x}")
        dut._log.info("RW registers checked with pattern 0x%08x", pattern)
    if faults:
        raise BenchError(f"{len(faults)} register faults: " + "; ".join(faults))
    for increment, modulus in ((1, 2), (1000, 0xFFFF), (64, 20625)):
        await bench.write_checked(m.REG_TICK_MODULUS, modulus)
        await bench.write_checked(m.REG_TICK_INCREMENT, increment)
        for addr in TICK_REGISTERS:
            await bench.expect_read(addr, f"tick {increment}/{modulus}")
    await bench.write_checked(m.REG_ERROR_ENABLE, 0)
    await bench.write_checked(m.REG_EVENT_ENABLE, 0)
    for value in (10, 63, 64, 700, 1518, 1519, 2000, 2047):
        await bench.write_checked(m.REG_BG_CAP, value)
        read = await bench.expect_read(m.REG_BG_CAP, f"after writing {value}")
        dut._log.info("BG_CAP written %d reads %d", value, read)

    # Write the RO registers
    read_only = (m.REG_ID, m.REG_BUILD, m.REG_COMMAND_STATUS, m.REG_IRQ_STATUS, m.REG_EVENT_SESSIONS_LO,
                 m.REG_EVENT_SESSIONS_HI, m.SESSION_BASE, m.SESSION_BASE + m.SESSION_SND_NXT,
                 m.SESSION_BASE + m.SESSION_LAST_ERROR, m.DESC_BASE + 4, m.RING_BASE)
    for addr in read_only:
        before = (await bench.read(addr))[1]
        resp = await bench.write(addr, 0x5A5A5A5A)
        after = (await bench.read(addr))[1]
        dut._log.info("RO 0x%06x: write answered %d, 0x%08x before and 0x%08x after", addr, resp,
                      before, after)
        if before != after:
            raise BenchError(f"RO register 0x{addr:06x} changed from 0x{before:08x} to 0x{after:08x}")
    bench.finish()


@cocotb.test()
async def test_register_reserved(dut):
    """Reserved addresses answer OKAY, read zero and keep nothing."""
    bench = await started(dut, 33)
    for addr in RESERVED:
        await bench.write_checked(addr, 0xFFFFFFFF)
        await bench.expect_read(addr, "reserved")
    dut._log.info("%d reserved addresses read zero", len(RESERVED))
    for addr in GLOBAL_REGISTERS:
        await bench.expect_read(addr, "after reserved writes")
    bench.finish()


@cocotb.test()
async def test_register_slverr(dut):
    """Partial strobes and addresses the build does not have answer SLVERR and change nothing."""
    bench = await started(dut, 34)
    await bench.write_checked(m.REG_LOCAL_IP, 0x0A0B0C0D)
    await bench.write_checked(m.DESC_BASE, m.descriptor_word(20))
    await bench.write_checked(m.TEMPLATE_BASE, 0x11111111)
    for strobe in (0x1, 0x3, 0x6, 0xC, 0x7, 0xE, 0x8):
        for addr in (m.REG_LOCAL_IP, m.REG_OPEN_ISN, m.DESC_BASE, m.TEMPLATE_BASE, m.REG_RTO_MIN,
                     m.REG_ERROR_ENABLE, m.COUNTER_BASE, m.REG_DROP_COUNT):
            expected = bench.model.write(addr, 0xFFFFFFFF, strobe)
            resp = await bench.write(addr, 0xFFFFFFFF, strobe)
            if resp != expected:
                raise BenchError(f"strobe {strobe:x} at 0x{addr:06x}: response {resp}, expected {expected}")
        dut._log.info("strobe %x answered SLVERR", strobe)
    for addr in (m.REG_LOCAL_IP, m.REG_OPEN_ISN, m.DESC_BASE, m.TEMPLATE_BASE, m.REG_RTO_MIN,
                 m.REG_ERROR_ENABLE, m.REG_DROP_COUNT):
        await bench.expect_read(addr, "after partial writes")

    # Write beyond the build
    build = bench.build
    absent = []
    if build.templates < 32:
        absent += [m.DESC_BASE + 8 * build.templates, m.TEMPLATE_BASE + 256 * build.templates,
                   m.TEMPLATE_BASE + 256 * 31 + 0xFC]
    if build.sessions < 64:
        absent += [m.DESC_BASE + 256 * build.sessions, m.TEMPLATE_BASE + 8192 * build.sessions,
                   m.SESSION_BASE + 64 * build.sessions, m.SESSION_BASE + 64 * build.sessions + 0x1C,
                   m.COUNTER_BASE + 64 * build.sessions, m.COUNTER_BASE + 64 * 63 + 0x30]
    for addr in absent:
        await bench.write_checked(addr, 0xFFFFFFFF)
        dut._log.info("absent 0x%06x answered SLVERR", addr)
    for addr in (m.DESC_BASE, m.TEMPLATE_BASE):
        await bench.expect_read(addr, "after writes to absent slots")
    if not absent:
        dut._log.info("this build has every session and template; only strobes checked")
    bench.finish()


@cocotb.test()
async def test_descriptor_rules(dut):
    """Invalid descriptors never become valid; valid ones carry the template sum."""
    bench = await started(dut, 35)
    template = message(256, 5)
    for j in range(64):
        await bench.write_checked(m.TEMPLATE_BASE + 4 * j, int.from_bytes(template[4 * j:4 * j + 4], "little"))
    cases = ((0, 0, 0), (257, 0, 0), (511, 0, 0), (64, 1, 55), (64, 1, 52), (64, 1, 118),
             (64, 1, 300), (1, 0, 0), (5, 0, 0), (256, 0, 0), (64, 1, 54), (64, 1, 116),
             (256, 1, 308), (255, 1, 306))
    desc = m.DESC_BASE
    for length, pad_mode, pad_offset in cases:
        await bench.write_checked(desc, m.descriptor_word(length, pad_mode, pad_offset))
        await bench.cycles(400)
        status = await bench.expect_read(desc + 4, f"length {length} pad {pad_mode}/{pad_offset}")
        await bench.expect_read(desc, "descriptor fields")
        dut._log.info("length %d pad mode %d offset %d: status 0x%08x", length, pad_mode, pad_offset,
                      status)
    bench.finish()


@cocotb.test()
async def test_template_write_during_sum(dut):
    """A template write during the sum leaves the descriptor invalid and a trigger on it is refused."""
    bench = await started(dut, 36)
    await bench.configure()
    await bench.open_session(0)
    await bench.load_template(0, 1, message(256, 9))
    desc = m.DESC_BASE + 8
    base = m.TEMPLATE_BASE + 256
    await bench.write_checked(desc, m.descriptor_word(256))
    await bench.write_checked(base + 4 * 60, 0xCAFEF00D)
    await bench.cycles(600)
    status = await bench.expect_read(desc + 4, "after a write during the sum")
    dut._log.info("DESC_STATUS after the interrupted sum: 0x%08x", status)

    bench.trigger(0, 1)
    results = await bench.wait_results(1)
    code, seq, length = bench.model.launch_check(0, 1)
    if [r.key() for r in results] != [(code, 0, seq, length)]:
        raise BenchError(f"results {[r.key() for r in results]}, expected {(code, 0, seq, length)}")
    dut._log.info("trigger on the invalid template refused with code %d", code)

    # Rewrite the descriptor
    await bench.write_checked(desc, m.descriptor_word(256))
    await bench.cycles(600)
    await bench.expect_read(desc + 4, "after rewriting the descriptor")
    bench.finish()


@cocotb.test()
async def test_template_write_held_by_order(dut):
    """A host write to a template that an in-flight order uses is held until its last beat."""
    bench = await started(dut, 37)
    await bench.configure()
    await bench.open_session(0, peer_window=4000)
    original = message(64, 2)
    await bench.load_template(0, 3, original)
    code, order = bench.model.accept_order(0, 3)
    if code is not None:
        raise BenchError(f"model refused the order with {code}")
    trigger = bench.trigger(0, 3, decisions={20: "commit"})
    await bench.wait_until(lambda: trigger.cycle >= 0, 100, "trigger handshake")
    order.decide(True)

    # Access the template in flight
    read_value = (await bench.read(m.TEMPLATE_BASE + 256 * 3 + 8))[1]
    read_cycle = bench.cycle
    resp = await bench.write(m.TEMPLATE_BASE + 256 * 3 + 8, 0x01020304)
    write_cycle = bench.cycle
    results = await bench.wait_results(1, timeout=400)
    await bench.settle()
    frames = bench.new_frames()
    if not frames or frames[0].data != order.frame():
        raise BenchError("order frame differs from the template as it was at the trigger")
    end = frames[0].end_cycle
    dut._log.info("trigger %d, read done %d, write response by %d, last beat %d", trigger.cycle,
                  read_cycle, write_cycle, end)
    if read_value != int.from_bytes(original[8:12], "little"):
        raise BenchError(f"template read during the order returned 0x{read_value:08x}")
    if read_cycle >= end:
        raise BenchError("template read was held until the order ended")
    if write_cycle <= end:
        raise BenchError(f"template write answered by cycle {write_cycle}, before the last beat {end}")
    if resp != m.OKAY or [r.key() for r in results] != order.results():
        raise BenchError(f"write response {resp}, results {[r.key() for r in results]}")
    bench.model.order_end(order)
    bench.model.write(m.TEMPLATE_BASE + 256 * 3 + 8, 0x01020304)
    await bench.expect_read(m.TEMPLATE_BASE + 256 * 3 + 8, "after the held write")
    await bench.expect_read(m.DESC_BASE + 8 * 3 + 4, "valid cleared by the held write")
    await bench.check_session(0)
    bench.finish()


@cocotb.test()
async def test_open_refusals(dut):
    """A second open of a session that is not CLOSED is refused, as are bad parameters."""
    bench = await started(dut, 38)
    await bench.configure()
    await bench.start_open(0, isn=0x100)
    await bench.expect_frame(bench.model.syn_frame(0), "SYN")
    await bench.start_open(0, isn=0x200, expect=m.CMD_NOT_CLOSED)
    dut._log.info("second open in SYN_SENT refused")
    await bench.check_session(0, (m.SESSION_STATE, m.SESSION_SND_UNA, m.SESSION_SND_NXT))

    # Complete the handshake and retry
    await bench.peer_send(0, m.SYN | m.ACK, seq=777, ack=0x101, window=2000)
    bench.peers[0].seq = 778
    await bench.start_open(0, isn=0x300, expect=m.CMD_NOT_CLOSED)
    dut._log.info("second open in ESTABLISHED refused")
    await bench.settle()
    if bench.new_frames():
        raise BenchError("a refused open sent a frame")
    await bench.check_session(0)

    # Refuse bad parameters
    for mss, scale in ((63, 0), (1461, 0), (536, 15)):
        await bench.start_open(1, isn=1, mss=mss, scale=scale, expect=m.CMD_BAD_PARAMETER)
        dut._log.info("open with MSS %d scale %d refused as a bad parameter", mss, scale)
    if bench.build.sessions < 64:
        await bench.start_open(bench.build.sessions, isn=1, expect=m.CMD_BAD_PARAMETER)
    await bench.expect_read(m.SESSION_BASE + m.SESSION_STRIDE, "session 1 still CLOSED")
    bench.finish()


@cocotb.test()
async def test_drop_counters(dut):
    """Fields and decisions with no open order are counted, both in one cycle included."""
    bench = await started(dut, 39)
    start = bench.cycle + 10
    plan = {0: {"field": (60, 1)}, 3: {"decision": "commit"}, 5: {"field": (64, 2), "decision": "abort"},
            6: {"field": (64, 3)}}
    for offset, strobe in plan.items():
        bench.strobes[start + offset] = strobe
        if "field" in strobe:
            bench.model.drop_field()
        if "decision" in strobe:
            bench.model.drop_decision()
    await bench.cycles(30)
    await bench.expect_read(m.REG_FIELD_DROPS, "FIELD_DROPS")
    await bench.expect_read(m.REG_DECISION_DROPS, "DECISION_DROPS")
    dut._log.info("drop counters read %d and %d", bench.model.field_drops, bench.model.decision_drops)
    bench.finish()


@cocotb.test()
async def test_write_in_trigger_cycle_held(dut):
    """Template and descriptor writes that meet an order on its template, from the handshake on, are held."""
    bench = await started(dut, 40, raw_axil=True)
    await bench.configure()
    await bench.open_session(0, peer_window=4000)
    original = message(64, 4)
    await bench.load_template(0, 5, original)
    code, order = bench.model.accept_order(0, 5)
    order.decide(True)

    # Trigger and write together
    start = bench.cycle + 2
    bench.strobes.clear()
    write = bench.raw_request("write", m.TEMPLATE_BASE + 256 * 5 + 12, 0xA1B2C3D4, start=start)
    await bench.wait_until(lambda: bench.cycle >= start, 10, "the start cycle")
    trigger = bench.trigger(0, 5, decisions={15: "commit"})
    await write["event"].wait()
    results = await bench.wait_results(1, timeout=400)
    await bench.settle()
    frames = bench.new_frames()
    dut._log.info("trigger handshake %d, AW %d, W %d, B %d, last beat %s", trigger.cycle,
                  write.get("aw_cycle"), write.get("w_cycle"), write.get("b_cycle"),
                  frames[0].end_cycle if frames else None)
    if not frames:
        raise BenchError("no order frame")
    bench.compare_frames(frames, [order.frame()])
    if [r.key() for r in results] != order.results():
        raise BenchError(f"results {[r.key() for r in results]}, expected {order.results()}")
    taken = max(write["aw_cycle"], write["w_cycle"])
    dut._log.info("the write was taken %d cycle(s) after the handshake", taken - trigger.cycle)
    if write["b_cycle"] <= frames[0].end_cycle:
        raise BenchError(f"write response in cycle {write['b_cycle']}, before the last beat")
    bench.model.order_end(order)
    bench.model.write(m.TEMPLATE_BASE + 256 * 5 + 12, 0xA1B2C3D4)

    # Hold a descriptor write
    await bench.write_checked(m.DESC_BASE + 8 * 5, m.descriptor_word(64))
    await bench.cycles(200)
    await bench.expect_read(m.DESC_BASE + 8 * 5 + 4, "descriptor valid again")
    code, order = bench.model.accept_order(0, 5)
    order.decide(True)
    trigger = bench.trigger(0, 5, decisions={15: "commit"})
    await bench.wait_until(lambda: trigger.cycle >= 0, 50, "the second trigger")
    write = bench.raw_request("write", m.DESC_BASE + 8 * 5, m.descriptor_word(60), start=bench.cycle)
    await write["event"].wait()
    results = await bench.wait_results(1, timeout=400)
    await bench.settle()
    frames = bench.new_frames()
    bench.compare_frames(frames, [order.frame()])
    dut._log.info("descriptor write B in cycle %d, last beat %d", write["b_cycle"], frames[0].end_cycle)
    if write["b_cycle"] <= frames[0].end_cycle:
        raise BenchError("descriptor write answered before the order's last beat")
    bench.model.order_end(order)
    bench.model.write(m.DESC_BASE + 8 * 5, m.descriptor_word(60))
    await bench.cycles(200)
    await bench.expect_read(m.DESC_BASE + 8 * 5, "descriptor after the held write")
    await bench.expect_read(m.DESC_BASE + 8 * 5 + 4, "status after the held write")
    bench.finish()


@cocotb.test()
async def test_two_descriptor_writes(dut):
    """A descriptor write during another template's sum waits, and both sums come out right."""
    bench = await started(dut, 41)
    for template, salt in ((0, 1), (1, 2)):
        base = m.TEMPLATE_BASE + 256 * template
        data = message(256, salt)
        for j in range(64):
            await bench.write_checked(base + 4 * j, int.from_bytes(data[4 * j:4 * j + 4], "little"))
    await bench.write_checked(m.DESC_BASE, m.descriptor_word(256))
    await bench.write_checked(m.DESC_BASE + 8, m.descriptor_word(255, 1, 306))
    await bench.cycles(600)
    for template in (0, 1):
        status = await bench.expect_read(m.DESC_BASE + 8 * template + 4, f"template {template} status")
        dut._log.info("template %d: DESC_STATUS 0x%08x", template, status)
    bench.finish()


@cocotb.test()
async def test_abort_command(dut):
    """A host abort sends RST with ACK at SND.NXT and closes the session; the result is reported."""
    bench = await started(dut, 42)
    await bench.configure()
    await bench.open_session(0, peer_window=4000)
    await bench.load_template(0, 0, message(20, 9))
    await bench.run_order(0, 0)
    expected = bench.model.rst_abort_frame(0)
    result = await bench.command((m.CMD_ABORT << 28) | 0)
    dut._log.info("abort command result %d", result)
    if result == m.CMD_UNSUPPORTED:
        dut._log.info("abort is not supported in this build; checking that it had no effect")
        await bench.settle()
        if bench.new_frames():
            raise BenchError("an unsupported abort sent a frame")
        await bench.check_session(0)
        bench.finish()
        return
    if result != m.CMD_DONE:
        raise BenchError(f"abort of an ESTABLISHED session answered {result}")
    await bench.expect_frame(expected, "RST")
    bench.model.session_reset(0)
    await bench.expect_read(m.SESSION_BASE, "state after abort")
    result = await bench.command((m.CMD_ABORT << 28) | 0)
    if result != m.CMD_NOT_OPEN:
        raise BenchError(f"abort of a CLOSED session answered {result}")
    bench.finish()


@cocotb.test()
async def test_register_port_handshakes(dut):
    """Address and data on different cycles, held responses, and a read and write of one register together."""
    bench = await started(dut, 43, raw_axil=True)
    values = {}
    for index, (lag, wait) in enumerate(((3, 0), (-3, 0), (1, 4), (-1, 2), (0, 5), (6, 1))):
        addr = (m.REG_LOCAL_IP, m.REG_OPEN_ISN, m.REG_OPEN_REMOTE_IP)[index % 3]
        value = 0x01010101 * (index + 1)
        op = bench.raw_request("write", addr, value, start=bench.cycle, lag=lag, resp_wait=wait)
        await op["event"].wait()
        bench.model.write(addr, value)
        values[addr] = value
        dut._log.info("write lag %d, response held %d: AW %d W %d B %d resp %d", lag, wait,
                      op["aw_cycle"], op["w_cycle"], op["b_cycle"], op["resp"])
        if op["resp"] != m.OKAY:
            raise BenchError(f"write with lag {lag} answered {op['resp']}")
        read = bench.raw_request("read", addr, start=bench.cycle, resp_wait=wait)
        await read["event"].wait()
        if read["data"] != value or read["resp"] != m.OKAY:
            raise BenchError(f"read back 0x{read['data']:08x} ({read['resp']}), expected 0x{value:08x}")

    # Read and write together
    start = bench.cycle + 2
    write = bench.raw_request("write", m.REG_LOCAL_IP, 0x5A5A0001, start=start)
    read = bench.raw_request("read", m.REG_LOCAL_IP, start=start)
    await write["event"].wait()
    await read["event"].wait()
    dut._log.info("same-cycle read and write of LOCAL_IP: AR %d, AW %d, read 0x%08x", read["ar_cycle"],
                  write["aw_cycle"], read["data"])
    if read["data"] not in (values[m.REG_LOCAL_IP], 0x5A5A0001):
        raise BenchError(f"same-cycle read returned 0x{read['data']:08x}")
    bench.model.write(m.REG_LOCAL_IP, 0x5A5A0001)
    await bench.expect_read(m.REG_LOCAL_IP, "after the same-cycle write")
    bench.finish()


@cocotb.test()
async def test_time_now(dut):
    """TIME_NOW counts microseconds at TICK_INCREMENT / TICK_MODULUS per cycle."""
    bench = await started(dut, 44)
    faults = []
    # Keep the modulus from shrinking, because the phase may then sit above it for a while
    for increment, modulus in ((64, 20625), (1031, 20625), (20000, 20625), (128, 41250)):
        await bench.write_checked(m.REG_TICK_MODULUS, modulus)
        await bench.write_checked(m.REG_TICK_INCREMENT, increment)
        await bench.cycles(10)
        first = (await bench.read(m.REG_TIME_NOW))[1]
        start = bench.cycle
        await bench.cycles(3000)
        second = (await bench.read(m.REG_TIME_NOW))[1]
        cycles = bench.cycle - start
        expected = cycles * increment / modulus
        delta = (second - first) & m.MASK32
        dut._log.info("tick %d/%d: TIME_NOW advanced %d in %d cycles, expected %.1f", increment, modulus,
                      delta, cycles, expected)
        if abs(delta - expected) > 2:
            faults.append(f"tick {increment}/{modulus}: {delta} us in {cycles} cycles, expected {expected:.1f}")
    await bench.write_checked(m.REG_TICK_INCREMENT, 64)
    await bench.write_checked(m.REG_TICK_MODULUS, 20625)
    if faults:
        raise BenchError("; ".join(faults))
    bench.finish()


@cocotb.test()
async def test_counter_and_status_registers(dut):
    """Counter words clear on any write, unused words are reserved, status bits clear only by 1."""
    bench = await started(dut, 45)
    last = bench.build.sessions - 1
    for session in (0, last):
        for counter in range(m.COUNTERS):
            addr = m.COUNTER_BASE + 64 * session + 4 * counter
            await bench.write_checked(addr, 0xFFFFFFFF)
            await bench.expect_read(addr, f"counter {m.COUNTER_NAMES[counter]} after a write")
        await bench.write_checked(m.SESSION_BASE + 64 * session + m.SESSION_EVENTS, 0xFFFFFFFF)
        await bench.expect_read(m.SESSION_BASE + 64 * session + m.SESSION_EVENTS, "events cleared")
    dut._log.info("counters of sessions 0 and %d clear on a write", last)

    # Count refusals and clear
    for _ in range(3):
        bench.trigger(last, 0)
    await bench.wait_results(3)
    code, seq, length = bench.model.launch_check(last, 0)
    for _ in range(3):
        bench.model.count_results([(code, last, seq, length)])
    await bench.cycles(20)
    await bench.expect_read(m.COUNTER_BASE + 64 * last + 4 * m.ORDERS_REFUSED, "three refusals")
    await bench.write_checked(m.COUNTER_BASE + 64 * last + 4 * m.ORDERS_REFUSED, 0)
    await bench.expect_read(m.COUNTER_BASE + 64 * last + 4 * m.ORDERS_REFUSED, "cleared with 0")

    # Clear error bits
    bench.strobes[bench.cycle + 3] = {"field": (60, 1)}
    bench.model.drop_field()
    await bench.cycles(10)
    for value in (0, m.ERROR_MASK & ~m.ERROR_STRATEGY_DROP, m.ERROR_STRATEGY_DROP):
        await bench.write_checked(m.REG_ERROR_STATUS, value)
        await bench.expect_read(m.REG_ERROR_STATUS, f"after writing 0x{value:02x}")
    await bench.expect_read(m.REG_FIELD_DROPS, "one field drop")
    await bench.write_checked(m.REG_FIELD_DROPS, 0x1234)
    await bench.expect_read(m.REG_FIELD_DROPS, "cleared")
    bench.finish()


@cocotb.test()
async def test_template_write_not_starved(dut):
    """A host write waits only for the orders in flight on its template, and later triggers are refused."""
    bench = await started(dut, 72, raw_axil=True)
    await bench.prepare()
    await bench.open_session(0, isn=WRAP_ISN, peer_isn=WRAP_PEER_ISN, peer_window=60000)
    await bench.load_template(0, 1, ctrl_bench.message(256, 2))
    triggers = [bench.trigger(0, 1, decisions={1: "commit"}) for _ in range(12)]
    await bench.wait_until(lambda: triggers[2].cycle >= 0, 2000, "three orders")

    # Write while triggers come
    write = bench.raw_request("write", m.TEMPLATE_BASE + 256 + 40, 0x5A5A5A5A, start=bench.cycle + 1)
    await write["event"].wait()
    await bench.wait_until(lambda: all(t.cycle >= 0 for t in triggers), 20000, "every trigger")
    await bench.settle()
    results = bench.new_results()
    frames = bench.new_frames()
    handshake = max(write["aw_cycle"], write["w_cycle"])
    accepted = [t for t in triggers if t.cycle < handshake + 3]
    refused = [t for t in triggers if t.cycle >= handshake + 3]
    dut._log.info("write handshake in cycle %d, response in %d; %d orders before it waits, %d triggers after",
                  handshake, write["b_cycle"], len(accepted), len(refused))

    # Predict the results
    expected = []
    for _ in accepted:
        code, order = bench.model.accept_order(0, 1)
        order.decide(True)
        expected += order.results()
        bench.model.order_end(order)
    bench.model.write(m.TEMPLATE_BASE + 256 + 40, 0x5A5A5A5A)
    for _ in refused:
        code, seq, length = bench.model.launch_check(0, 1)
        expected.append((code, 0, seq, length))
    bench.model.count_results(expected)
    # Refusals come in cycle 3 of their trigger, ahead of the final results of older orders
    got = [r.key() for r in results]
    faults = []
    if sorted(got) != sorted(expected):
        faults.append(f"results {[r[0] for r in got]}, expected {[r[0] for r in expected]} in some order")
    last_end = max((f.end_cycle for f in frames), default=handshake)
    if write["b_cycle"] > last_end + 6:
        faults.append(f"write answered in cycle {write['b_cycle']}, last order frame ended in {last_end}")
    if len(frames) != len(accepted) or not refused:
        faults.append(f"{len(frames)} frames for {len(accepted)} accepted orders, {len(refused)} refused")
    dut._log.info("write answered %d cycles after the last order frame", write["b_cycle"] - last_end)
    await bench.expect_read(m.TEMPLATE_BASE + 256 + 40, "the written word")
    await bench.expect_read(m.DESC_BASE + 8 + 4, "valid cleared")
    await bench.check_counters(0, "after the write")
    if faults:
        raise BenchError("; ".join(faults))
    bench.finish("template_write")
