# Exact-cycle stimulus at the top level

from .mac import pad_frame


def connection(env, session=0):
    return env.peer.connection(env.sessions[session].remote_port)


class Schedule:
    """Actions run in the cycle loop at exact cycles; a frame sent in cycle c starts in cycle c + 1."""

    def __init__(self, env):
        self.env = env
        self.items = {}
        self.watchers = []

    def at(self, cycle, action):
        if cycle <= self.env.cycle:
            raise AssertionError(f"cycle {cycle} for a scheduled action has passed (now {self.env.cycle})")
        self.items.setdefault(cycle, []).append(action)
        self._attach()

    def watch(self, watcher):
        """Call watcher(cycle) every cycle until it returns True."""
        self.watchers.append(watcher)
        self._attach()

    def _attach(self):
        if self._tick not in self.env.monitors:
            self.env.monitors.append(self._tick)
        # End an idle fast-forward, which does not call the monitors
        self.env.wake.set()

    def _tick(self, cycle):
        for due in sorted(c for c in self.items if c <= cycle):
            if due < cycle:
                raise AssertionError(f"an action scheduled for cycle {due} ran in cycle {cycle}")
            for action in self.items.pop(due):
                action(cycle)
        self.watchers = [w for w in self.watchers if not w(cycle)]
        if not self.items and not self.watchers:
            # Rebind the list so the loop that calls this monitor is not disturbed
            self.env.monitors = [f for f in self.env.monitors if f != self._tick]


def peer_frame(env, conn, flags, seq=None, ack=None, window=None, payload=b""):
    """Build a frame of the peer on one connection from its own state."""
    return env.peer.frame(conn, flags, seq=seq, ack=ack, window=window, payload=payload)


def inject(env, frame, note=""):
    """Queue a peer frame on the receive port past the link faults, with no idle cycles before it."""
    return env.rx.send(pad_frame(frame), gap=0, note=note)
