# Packet capture and tshark checks

import shutil
import subprocess
from decimal import Decimal
from pathlib import Path

from .mac import CLOCK_PERIOD_PS

TSHARK_FIELDS = [
    "frame.number",
    "ip.src",
    "tcp.srcport",
    "ip.dst",
    "tcp.dstport",
    "tcp.seq_raw",
    "tcp.ack_raw",
    "tcp.len",
    "tcp.flags",
    "tcp.window_size",
    "ip.checksum.status",
    "tcp.checksum.status",
    "_ws.expert.severity",
    "_ws.expert.message",
]

# Expert messages that are normal in these tests unless the caller forbids them
ALLOWED_WARNINGS = (
    "Connection reset (RST)",
)

# Analysis warnings that loss, reordering and duplication on the link cause by themselves
LOSS_WARNINGS = ALLOWED_WARNINGS + (
    "Previous segment(s) not captured",
    "ACKed segment that wasn't captured",
    "This frame is a (suspected) out-of-order segment",
)

# Analysis warnings of a receiver that closes or fills its window on purpose
WINDOW_WARNINGS = ALLOWED_WARNINGS + (
    "TCP Zero Window segment",
    "TCP window specified by the receiver is now completely full",
)

GOOD = "1"


class TsharkError(AssertionError):
    """tshark found a checksum error, data outside the window or an unexpected warning."""


class Capture:
    """Frames on the link in time order, each with its cycle and direction ("tx" from the engine)."""

    def __init__(self):
        self.records = []

    def add(self, cycle, direction, frame):
        self.records.append((cycle, direction, bytes(frame)))

    def __len__(self):
        return len(self.records)

    def write(self, path):
        """Write a nanosecond pcap with link timestamps from the cycle count; return its path."""
        from scapy.layers.l2 import Ether
        from scapy.utils import PcapWriter

        path = Path(path)
        path.parent.mkdir(parents=True, exist_ok=True)
        writer = PcapWriter(str(path), linktype=1, nano=True, sync=True)
        for cycle, _, frame in sorted(self.records, key=lambda r: r[0]):
            packet = Ether(frame)
            packet.time = Decimal(cycle * CLOCK_PERIOD_PS) / Decimal(10**12)
            writer.write(packet)
        writer.close()
        return path

    def read_back(self, path):
        """Parse the pcap with scapy and check every frame came back byte-exact."""
        from scapy.layers.inet import TCP  # noqa: F401 (binds IPv4 and TCP to Ethernet)
        from scapy.utils import rdpcap

        packets = rdpcap(str(path))
        ordered = sorted(self.records, key=lambda r: r[0])
        if len(packets) != len(ordered):
            raise TsharkError(f"{path}: scapy read {len(packets)} frames, {len(ordered)} were written")
        for index, (packet, record) in enumerate(zip(packets, ordered)):
            if bytes(packet) != record[2]:
                raise TsharkError(f"{path}: frame {index + 1} differs after read-back")
            if "TCP" not in packet:
                raise TsharkError(f"{path}: scapy finds no TCP in frame {index + 1}")
        return packets


def tshark_rows(path):
    """Run tshark with checksum validation and TCP analysis and return one dict per frame."""
    tshark = shutil.which("tshark")
    if tshark is None:
        raise TsharkError("tshark is not installed")
    # Dissect no protocol above TCP, so order payloads are never taken for an application protocol
    command = [tshark, "-r", str(path), "-n", "--only-protocols", "frame,eth,ethertype,ip,tcp,data",
               "-o", "ip.check_checksum:TRUE",
               "-o", "tcp.check_checksum:TRUE",
               "-o", "tcp.analyze_sequence_numbers:TRUE",
               "-o", "tcp.relative_sequence_numbers:FALSE",
               "-T", "fields", "-E", "separator=\t", "-E", "occurrence=a", "-E", "aggregator=|"]
    for name in TSHARK_FIELDS:
        command += ["-e", name]
    result = subprocess.run(command, capture_output=True, text=True, timeout=300)
    if result.returncode != 0:
        raise TsharkError(f"tshark failed: {result.stderr.strip()}")
    rows = []
    for line in result.stdout.splitlines():
        values = line.split("\t")
        values += [""] * (len(TSHARK_FIELDS) - len(values))
        rows.append(dict(zip(TSHARK_FIELDS, values)))
    return rows


def check(path, allowed=ALLOWED_WARNINGS, log=None):
    """Check a pcap with tshark; raise TsharkError listing every offending line.

    Fails on a bad or unverified IPv4 or TCP checksum, an expert entry of severity warning or error
    other than those in allowed, and TCP data beyond the highest right edge (ACK + calculated window)
    that the other side had advertised. Returns the rows.
    """
    rows = tshark_rows(path)
    problems = []
    edges = {}
    for row in rows:
        number = row["frame.number"]
        text = "\t".join(row[name] for name in TSHARK_FIELDS)
        if row["ip.checksum.status"] != GOOD or row["tcp.checksum.status"] != GOOD:
            problems.append(f"checksum: {text}")
        severities = row["_ws.expert.severity"].split("|") if row["_ws.expert.severity"] else []
        messages = row["_ws.expert.message"].split("|") if row["_ws.expert.message"] else []
        for severity, message in zip(severities, messages):
            # Severity values: 0x00600000 warning, 0x00800000 error
            level = int(severity, 0)
            if level >= 0x00600000 and not any(message.startswith(a) for a in allowed):
                problems.append(f"expert: frame {number}: {message}")

        # Track the receiver's right edge per direction
        if not row["tcp.seq_raw"]:
            continue
        source = (row["ip.src"], row["tcp.srcport"])
        dest = (row["ip.dst"], row["tcp.dstport"])
        flags = int(row["tcp.flags"], 16)
        seq = int(row["tcp.seq_raw"])
        length = int(row["tcp.len"] or 0)
        if flags & 0x02:
            edges.pop((source, dest), None)
        if flags & 0x10 and row["tcp.window_size"]:
            edge = (int(row["tcp.ack_raw"]) + int(row["tcp.window_size"])) & 0xFFFFFFFF
            old = edges.get((dest, source))
            if old is None or ((edge - old) & 0xFFFFFFFF) < 0x80000000:
                edges[(dest, source)] = edge
        edge = edges.get((source, dest))
        if length and edge is not None:
            beyond = (seq + length - edge) & 0xFFFFFFFF
            if 0 < beyond < 0x80000000:
                problems.append(f"window: frame {number}: data to {seq + length:#x} beyond right edge {edge:#x}: {text}")
    if log:
        log(f"tshark: {len(rows)} frames in {path}, {len(problems)} problems")
    if problems:
        raise TsharkError(f"tshark on {path}:\n" + "\n".join(problems[:50]))
    return rows


def write_and_check(capture, path, allowed=ALLOWED_WARNINGS, log=None):
    """Write the capture, read it back with scapy and check it with tshark."""
    path = capture.write(path)
    capture.read_back(path)
    return check(path, allowed=allowed, log=log)
