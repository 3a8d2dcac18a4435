# Launch reference model

import re
import struct
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
MASK32 = 0xFFFFFFFF


def read_defs():
    """Return the numeric localparams of rtl/coa_defs.vh."""
    text = (ROOT / "rtl" / "coa_defs.vh").read_text()
    defs = {}
    for name, value in re.findall(r"localparam\s+(?:\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);", text):
        value = value.strip()
        match = re.fullmatch(r"\d+'[hH]([0-9a-fA-F]+)", value)
        if match:
            defs[name] = int(match.group(1), 16)
            continue
        match = re.fullmatch(r"\d+'[dD](\d+)", value)
        if match:
            defs[name] = int(match.group(1))
            continue
        if value.isdigit():
            defs[name] = int(value)
    return defs


DEFS = read_defs()
COMMITTED = DEFS["RESULT_COMMITTED"]
ABORTED = DEFS["RESULT_ABORTED"]
REFUSED_STATE = DEFS["RESULT_REFUSED_STATE"]
REFUSED_CLOSING = DEFS["RESULT_REFUSED_CLOSING"]
REFUSED_TEMPLATE = DEFS["RESULT_REFUSED_TEMPLATE"]
REFUSED_MSS = DEFS["RESULT_REFUSED_MSS"]
REFUSED_CREDIT = DEFS["RESULT_REFUSED_CREDIT"]
FORCED_DEADLINE = DEFS["RESULT_FORCED_DEADLINE"]
FORCED_RANGE = DEFS["RESULT_FORCED_RANGE"]
FORCED_OVERLAP = DEFS["RESULT_FORCED_OVERLAP"]
FORCED_PAD = DEFS["RESULT_FORCED_PAD"]
FORCED_COUNT = DEFS["RESULT_FORCED_COUNT"]
FORCED_UNDECIDED = DEFS["RESULT_FORCED_UNDECIDED"]
FORCED_RESET = DEFS["RESULT_FORCED_RESET"]
ESTABLISHED = DEFS["STATE_ESTABLISHED"]
CLOSE_WAIT = DEFS["STATE_CLOSE_WAIT"]


def ones_sum(data):
    """Folded ones'-complement sum of big-endian 16-bit words, odd byte padded."""
    if len(data) % 2:
        data = bytes(data) + b"\x00"
    total = sum(struct.unpack(f">{len(data) // 2}H", bytes(data)))
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return total


def frame_beats(length):
    return (54 + length + 3) // 4


class Session:
    """One session table entry and the header template it was opened with."""

    def __init__(self, index, rng):
        self.index = index
        self.state = ESTABLISHED
        self.closing = 0
        self.eff_mss = 1460
        self.loc_mss = 1460
        self.snd_nxt = rng.getrandbits(32)
        self.re = (self.snd_nxt + 4000) & MASK32
        self.rcv_nxt = rng.getrandbits(32)
        self.ws_ok = rng.getrandbits(1)
        self.rcv_wnd = rng.getrandbits(16)
        self.syn_wnd = rng.getrandbits(16)
        self.fin_sent = 0
        self.local_mac = bytes([0x02, 0, 0, 0, 0, 0x10 + index])
        self.remote_mac = bytes([0x02, 0x11, 0x22, 0x33, 0x44, index])
        self.local_ip = bytes([10, 0, 0, 1])
        self.remote_ip = bytes([10, 0, 1, index])
        self.local_port = 40000 + index
        self.remote_port = 9000 + index
        header = bytearray()
        header += self.remote_mac + self.local_mac + b"\x08\x00"
        header += bytes([0x45, 0x00, 0, 0, 0, 0, 0x40, 0x00, 64, 6, 0, 0])
        header += self.local_ip + self.remote_ip
        header += struct.pack(">HH", self.local_port, self.remote_port)
        header += bytes(16)
        self.header = bytes(header)
        self.ip_sum = ones_sum(bytes([0x45, 0x00, 0x40, 0x00, 0x40, 0x06]) + self.local_ip + self.remote_ip)
        self.tcp_sum = ones_sum(self.local_ip + self.remote_ip + b"\x00\x06" +
                                struct.pack(">HH", self.local_port, self.remote_port))

    @property
    def credit(self):
        return (self.re - self.snd_nxt) & MASK32

    def set_credit(self, credit):
        self.re = (self.snd_nxt + credit) & MASK32

    def write_nxt(self, value, fin):
        """Session table rule for an SND.NXT write."""
        self.snd_nxt = value
        if (self.re - value) & 0x80000000:
            self.re = value
        if fin:
            self.fin_sent = 1

    def entry(self):
        """Return the session table fields that launch reads, by port name."""
        fields = {
            "st_state": (self.state, DEFS["ENTRY_STATE_W"]),
            "st_closing": (self.closing, 1),
            "st_credit": (self.credit, DEFS["ENTRY_CREDIT_W"]),
            "st_eff_mss": (self.eff_mss, DEFS["ENTRY_MSS_W"]),
            "st_snd_nxt": (self.snd_nxt, 32),
            "st_rcv_nxt": (self.rcv_nxt, 32),
            "st_ws_ok": (self.ws_ok, 1),
            "st_rcv_wnd": (self.rcv_wnd, 16),
            "st_syn_wnd": (self.syn_wnd, 16),
            "st_ip_sum": (self.ip_sum, 16),
            "st_tcp_sum": (self.tcp_sum, 16),
        }
        return {port: field & ((1 << width) - 1) for port, (field, width) in fields.items()}

    def snapshot(self):
        return dict(state=self.state, closing=self.closing, eff_mss=self.eff_mss,
                    snd_nxt=self.snd_nxt, credit=self.credit, rcv_nxt=self.rcv_nxt,
                    window=self.rcv_wnd if self.ws_ok else self.syn_wnd)


class Template:
    """A message template and its descriptor."""

    def __init__(self, message, length, pad_mode=0, pad_offset=0, valid=1):
        self.message = bytes(message) + bytes(256 - len(message))
        self.length = length
        self.pad_mode = pad_mode
        self.pad_offset = pad_offset
        self.valid = valid
        self.sum = ones_sum(self.message[:length])

    def desc_word(self):
        return ((self.length & 0x1FF) | (self.pad_mode << 9) | ((self.pad_offset & 0x1FF) << 10) |
                (self.sum << 19))

    def word(self, index):
        return int.from_bytes(self.message[4 * index:4 * index + 4], "little")


def build_frame(session, template, seq, ack, window, fields):
    """Expected frame bytes of an order with its accepted late fields."""
    length = template.length
    header = bytearray(session.header[:54])
    header[16:18] = struct.pack(">H", 40 + length)
    header[24:26] = struct.pack(">H", ~ones_sum(header[14:34]) & 0xFFFF)
    header[38:42] = struct.pack(">I", seq)
    header[42:46] = struct.pack(">I", ack)
    header[46] = 0x50
    header[47] = 0x18
    header[48:50] = struct.pack(">H", window)
    message = bytearray(template.message[:length])
    field_bytes = bytearray(length)
    for offset, data in fields.items():
        if offset < 54 or offset + 4 > 54 + length:
            continue
        for i in range(4):
            message[offset - 54 + i] = (data >> (8 * i)) & 0xFF
            field_bytes[offset - 54 + i] = (data >> (8 * i)) & 0xFF
    pseudo = session.local_ip + session.remote_ip + b"\x00\x06" + struct.pack(">H", 20 + length)
    if template.pad_mode:
        summed = bytes(header[34:54]) + template.message[:length]
        pad = ~ones_sum(field_bytes) & 0xFFFF
        message[template.pad_offset - 54:template.pad_offset - 52] = struct.pack(">H", pad)
    else:
        summed = bytes(header[34:54]) + bytes(message)
    header[50:52] = struct.pack(">H", ~ones_sum(pseudo + summed) & 0xFFFF)
    frame = bytes(header) + bytes(message)
    assert ones_sum(frame[14:34]) == 0xFFFF, "model IPv4 checksum"
    assert ones_sum(pseudo + frame[34:]) == 0xFFFF, "model TCP checksum"
    return frame


def split_beats(frame):
    beats = []
    for k in range(0, len(frame), 4):
        chunk = frame[k:k + 4]
        keep = (1 << len(chunk)) - 1
        beats.append((int.from_bytes(chunk + bytes(4 - len(chunk)), "little"), keep))
    return beats
