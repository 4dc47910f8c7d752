from collections import deque

from edac_model import Request


class HostItem:
    """A host request queued at the request driver."""

    __slots__ = ("request", "delay", "not_before", "offered", "taken", "expect", "label")

    def __init__(self, request, delay=0, not_before=None, label=None):
        self.request = request
        self.delay = delay     # idle cycles before it is offered
        self.not_before = not_before  # first edge it may be offered for
        self.offered = None    # edge for which valid was first driven
        self.taken = None      # edge at which it transferred
        self.expect = None     # the model's Expect once taken
        self.label = label

    def __repr__(self):
        return f"HostItem({self.label or ''} {self.request}, taken {self.taken})"


class RequestDriver:
    """Offers queued requests on the request port with random gaps between them.

    `gap` is the chance of an idle cycle before each request. A request once offered is held
    until it is taken.
    """

    def __init__(self, rng):
        self.rng = rng
        self.queue = deque()
        self.item = None
        self.wait = 0
        self.gap = 0.0
        self.paused = False

    @property
    def busy(self):
        return self.item is not None or bool(self.queue)

    def reset(self, keep_queue=False):
        if not keep_queue:
            self.queue.clear()
        self.item = None
        self.wait = 0

    def offer(self, edge):
        """The item to offer for rising edge `edge`, or None."""
        if self.item is None:
            if self.paused or not self.queue:
                return None
            self.item = self.queue.popleft()
            self.wait = self.item.delay
            while self.gap and self.rng.random() < self.gap:
                self.wait += 1
        if self.wait:
            self.wait -= 1
            return None
        if self.item.not_before is not None and edge < self.item.not_before:
            return None
        if self.item.offered is None:
            self.item.offered = edge
        return self.item

    def taken(self, edge):
        item, self.item = self.item, None
        item.taken = edge
        return item


class ResponseSink:
    """Drives rsp_ready: high with probability `ready_prob` in each cycle, or by `ready_fn(edge)`."""

    def __init__(self, rng):
        self.rng = rng
        self.ready_prob = 1.0
        self.ready_fn = None

    def ready(self, edge):
        if self.ready_fn is not None:
            return bool(self.ready_fn(edge))
        return self.ready_prob >= 1.0 or self.rng.random() < self.ready_prob


def random_request(rng, config, addr=None, reads=0.4, partials=0.3, past=0.0):
    """A random read, full write or partial write (and, with `past`, a request past the memory)."""
    if addr is None:
        addr = rng.randrange(config.words, 1 << 16) if rng.random() < past else rng.randrange(config.words)
    pick = rng.random()
    if pick < reads:
        return Request(False, addr, rng.getrandbits(32), rng.getrandbits(4))
    if pick < reads + partials:
        return Request(True, addr, rng.getrandbits(32), rng.choice([0, *range(1, 15)]))
    return Request(True, addr, rng.getrandbits(32), 0xF)
