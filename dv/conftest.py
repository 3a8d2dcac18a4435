# Test order for parallel runs

import re
from collections import OrderedDict

# Simulations of a minute or more start first, so that no worker is left alone on one at the end
SLOW = (
    "test_loss",
    "test_connection_loss",
    "test_retransmit",
    "test_timers",
    "random",
    "all_sessions_line_rate",
    "verdict_mix",
    "line_rate",
    "test_tx_arbiter",
    "test_rx_parser",
    "test_ctrl",
    "test_template_store",
    "test_timer_wheel",
)


def model(item):
    """Name the simulation model an item builds, so that items of one model can be spread out."""
    size = re.search(r"\[(large|small)", item.nodeid)
    if item.nodeid.startswith("dv/tests/test_top.py"):
        return f"top-{size.group(1)}"
    if item.nodeid.startswith("dv/system/") and size:
        return f"system-{size.group(1)}"
    if item.nodeid.startswith("dv/risk/test_risk_gate.py"):
        return f"risk-{size.group(1)}"
    if item.nodeid.startswith("dv/units/"):
        return f"{item.nodeid.split('::')[0]}-{size.group(1) if size else ''}"
    return "python"


def pytest_collection_modifyitems(config, items):
    # Take the large build first, then every other model in turn, with the slow items at the front
    groups = OrderedDict()
    for item in sorted(items, key=lambda i: (model(i) == "python", not model(i).endswith("large"),
                                             not any(name in i.nodeid for name in SLOW))):
        groups.setdefault(model(item), []).append(item)
    ordered = []
    while any(groups.values()):
        for queue in groups.values():
            if queue:
                ordered.append(queue.pop(0))
    items[:] = ordered
