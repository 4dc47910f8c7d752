from collections import Counter

from .wwk_model import EEP, format_chars, is_end, normalize

MAX_HYPOTHESES = 256  # explanations kept open while identical packets leave the match undecided


class Expectation:
    """One expected packet. Never changed once it is queued, because queues are shared."""

    __slots__ = ("seq", "packet", "may_truncate", "may_cut", "may_vanish", "banned", "allowed")

    def __init__(self, seq, packet, may_truncate=False, may_cut=False, may_vanish=False,
                 banned=frozenset()):
        self.seq = seq
        self.packet = packet
        self.may_truncate = may_truncate
        self.may_cut = may_cut
        self.may_vanish = may_vanish
        self.banned = banned  # ports ruled out by a younger packet of the same input
        self.allowed = packet.ports - banned

    def replace(self, flags=None, banned=None):
        return Expectation(self.seq, self.packet, *(flags or self.flags()),
                           banned=self.banned if banned is None else banned)

    @property
    def optional(self):
        return self.may_cut or self.may_vanish

    @property
    def freedom(self):
        return self.may_truncate + self.may_cut + self.may_vanish

    def flags(self):
        return (self.may_truncate, self.may_cut, self.may_vanish)

    def same_traffic(self, other):
        return self.allowed == other.allowed and self.packet.chars == other.packet.chars

    def fit(self, chars, cut):
        want = self.packet.chars
        if cut:
            if self.may_cut and len(chars) < len(want) and want[:len(chars)] == chars:
                return "cut"
            return None
        if chars == want:
            return "exact"
        body = len(chars) - 1
        if self.may_truncate and chars[-1] == EEP and body < len(want) and want[:body] == chars[:-1]:
            return "truncated"
        return None

    def __repr__(self):
        ports = ",".join(str(port) for port in sorted(self.allowed))
        flags = "".join(name for name, on in zip("TCV", self.flags()) if on)
        flags = f" [{flags}]" if flags else ""
        return (f"#{self.seq} from {self.packet.src} to {{{ports}}}{flags}: "
                f"{format_chars(self.packet.chars)} ({len(self.packet.chars)} chars)")


class _Candidate:
    __slots__ = ("key", "src", "start", "flags", "kind")

    def __init__(self, key, src, start, flags, kind):
        self.key = key
        self.src = src
        self.start = start
        self.flags = flags
        self.kind = kind


class _Queue:
    """Packets that one input still owes, oldest first. Shared between explanations, so
    every change makes a new queue."""

    __slots__ = ("entries", "_runs", "_key", "_hash")

    def __init__(self, entries=()):
        self.entries = list(entries)
        self._runs = None
        self._key = None
        self._hash = None

    def key(self):
        if self._key is None:
            self._key = tuple((entry.seq, entry.flags(), entry.banned) for entry in self.entries)
            self._hash = hash(self._key)
        return self._key

    def __eq__(self, other):
        return self.key() == other.key()

    def __hash__(self):
        self.key()
        return self._hash

    def runs(self):
        # Runs of identical packets, which are interchangeable.
        if self._runs is None:
            self._runs = []
            start = 0
            while start < len(self.entries):
                end = start + 1
                while end < len(self.entries) and self.entries[end].same_traffic(self.entries[start]):
                    end += 1
                self._runs.append((start, end))
                start = end
        return self._runs

    def added(self, entry):
        return _Queue(self.entries + [entry])

    def candidates(self, src, port, chars, cut):
        found = []
        older = 0
        for start, end in self.runs():
            entry = self.entries[start]
            if port not in entry.allowed:
                continue
            choices = {}
            for member in self.entries[start:end]:
                kind = member.fit(chars, cut)
                if kind and member.flags() not in choices:
                    choices[member.flags()] = (kind, member.freedom)
            for flags, (kind, freedom) in choices.items():
                key = (older, len(entry.allowed), freedom, entry.seq)
                found.append(_Candidate(key, src, start, flags, kind))

            # A packet that must leave and can only leave here blocks every younger packet
            # of its input on this port.
            if entry.allowed == {port} and any(not member.optional for member in self.entries[start:end]):
                break
            older += end - start
        return found

    def take(self, port, candidate):
        """The queue after the candidate left on `port`, the packet taken and the number of
        optional packets that can no longer leave anywhere."""
        entries = list(self.entries)
        start = candidate.start
        end = next(end for run_start, end in self.runs() if run_start == start)
        oldest = entries[start]

        # The oldest slot of the run leaves with the flags of the member chosen, and that
        # member keeps the oldest slot's flags.
        for position in range(start, end):
            if entries[position].flags() == candidate.flags:
                if position != start:
                    entries[position] = entries[position].replace(flags=oldest.flags())
                break

        # Packets of one input reach one output in order, so an older packet that is
        # still due can no longer use this port.
        for position in range(start):
            entry = entries[position]
            if port in entry.allowed:
                entries[position] = entry.replace(banned=entry.banned | {port})
        del entries[start]

        kept = [entry for entry in entries if entry.allowed or not entry.optional]
        return _Queue(kept), oldest.packet, len(entries) - len(kept)


class _State:
    """One explanation of the traffic so far."""

    __slots__ = ("queues", "stats", "guesses", "last")

    def __init__(self):
        self.queues = {}
        self.stats = Counter()
        self.guesses = 0  # choices made against the preferred candidate
        self.last = None  # packet matched by the latest observation

    def branch(self):
        other = _State()
        other.queues = dict(self.queues)
        other.stats = Counter(self.stats)
        other.guesses = self.guesses
        return other

    def apply(self, port, candidate):
        queue, self.last, vanished = self.queues[candidate.src].take(port, candidate)
        self.queues[candidate.src] = queue
        self.stats[candidate.kind] += 1
        self.stats["vanished"] += vanished

    def outstanding(self):
        return sorted((entry for queue in self.queues.values() for entry in queue.entries),
                      key=lambda entry: entry.seq)

    def missing(self):
        return [entry for entry in self.outstanding() if not entry.optional]

    def signature(self):
        return tuple((src, queue) for src, queue in sorted(self.queues.items()) if queue.entries)


class Scoreboard:
    """Matches packets seen on the tx side against the packets the model expects.

    A packet may leave only on a port of its mask and must fit its expected characters,
    packets of one input on one port keep their order, and every packet is matched once.
    Identical packets from different inputs can leave the match undecided. Every
    explanation that is still consistent is then followed, up to MAX_HYPOTHESES, and an
    observation fails only when no explanation accepts it."""

    def __init__(self, log=None):
        self._log = log
        self._states = [_State()]
        self._seq = 0
        self._counts = Counter()
        self._pruned = False

    @property
    def stats(self):
        counts = Counter(self._counts)
        counts.update(self._states[0].stats)
        return counts

    # EXPECTATIONS

    def expect(self, pkt, may_truncate=False, may_cut=False, may_vanish=False):
        if not pkt.ports:
            raise ValueError(f"{pkt} has no output port")
        if not pkt.chars or not is_end(pkt.chars[-1]):
            raise ValueError(f"{pkt} does not end with an end marker")
        entry = Expectation(self._seq, pkt, bool(may_truncate), bool(may_cut), bool(may_vanish))
        self._seq += 1
        grown = {}
        for state in self._states:
            queue = state.queues.get(pkt.src) or _Queue()
            if id(queue) not in grown:
                grown[id(queue)] = (queue, queue.added(entry))
            state.queues[pkt.src] = grown[id(queue)][1]
        self._counts["expected"] += 1
        self._note(f"expect {entry}")

    def expect_all(self, packets, **flags):
        for pkt in packets:
            self.expect(pkt, **flags)

    def outstanding(self):
        return self._states[0].outstanding()

    def report(self):
        lines = [f"{key}: {value}" for key, value in sorted(self.stats.items())]
        lines += [f"outstanding {entry}" for entry in self.outstanding()]
        return "\n".join(lines)

    # OBSERVATIONS

    def observe(self, port, chars, cut=False):
        chars = [normalize(char) for char in chars]
        self._check_shape(port, chars, cut)
        self._counts["observed"] += 1
        if cut and not chars:
            self._counts["empty cut"] += 1
            self._note(f"port {port}: cut before any character")
            return None

        known = {}
        following = []
        for state in self._states:
            candidates = []
            for src, queue in state.queues.items():
                if id(queue) not in known:
                    known[id(queue)] = (queue, queue.candidates(src, port, chars, cut))
                candidates += known[id(queue)][1]
            candidates.sort(key=lambda candidate: candidate.key)
            for rank, candidate in enumerate(candidates[1:], start=1):
                other = state.branch()
                other.guesses += rank
                other.apply(port, candidate)
                following.append(other)
            if candidates:
                state.apply(port, candidates[0])
                following.append(state)
        if not following:
            raise AssertionError(self._mismatch(port, chars, cut))

        if len(following) > 1:
            following = self._merge(following)
            self._counts["undecided"] += len(following) > 1
        self._states = following
        self._note(f"port {port}: {format_chars(chars)} matched, {len(following)} explanations")
        return following[0].last

    def _merge(self, states):
        states.sort(key=lambda state: state.guesses)
        unique = {}
        for state in states:
            unique.setdefault(state.signature(), state)
        states = list(unique.values())
        if len(states) > MAX_HYPOTHESES:
            self._pruned = True
            states = states[:MAX_HYPOTHESES]
        return states

    def check_done(self):
        complete = [state for state in self._states if not state.missing()]
        if not complete:
            missing = self._states[0].missing()
            lines = [f"{len(missing)} expected packets never left the router:"]
            lines += [f"  {entry}" for entry in missing[:10]]
            if len(missing) > 10:
                lines.append(f"  and {len(missing) - 10} more")
            raise AssertionError("\n".join(lines) + self._pruned_note())
        self._states = complete[:1]
        stats = dict(self.stats)
        stats["unmatched_optional"] = len(self.outstanding())
        return stats

    # CHECKS AND MESSAGES

    @staticmethod
    def _check_shape(port, chars, cut):
        ends = [position for position, char in enumerate(chars) if is_end(char)]
        if cut and ends:
            raise ValueError(f"port {port}: a cut packet carries an end marker at {ends[0]}")
        if not cut and ends != [len(chars) - 1]:
            raise ValueError(f"port {port}: a packet must hold exactly one end marker, at its end")

    def _pruned_note(self):
        if not self._pruned:
            return ""
        return (f"\n  (over {MAX_HYPOTHESES} explanations were open at one point and the least"
                " likely were dropped, so this mismatch may be false)")

    def _mismatch(self, port, chars, cut):
        state = "cut " if cut else ""
        lines = [f"port {port}: unexpected {state}packet {format_chars(chars)} ({len(chars)} chars)"]
        here = [entry for entry in self.outstanding() if port in entry.packet.ports]
        if not here:
            lines.append(f"  no outstanding packet may leave on port {port}")
        for entry in sorted(here, key=lambda entry: self._distance(entry, chars))[:4]:
            note = ""
            if entry.fit(chars, cut) and port in entry.banned:
                note = " (fits, but a younger packet of its input already left on this port)"
            elif entry.fit(chars, cut):
                note = " (fits, but an older packet of its input is due on this port first)"
            lines.append(f"  candidate {entry}{note}")
        return "\n".join(lines) + self._pruned_note()

    @staticmethod
    def _distance(entry, chars):
        want = entry.packet.chars
        common = next((index for index, (a, b) in enumerate(zip(want, chars)) if a != b),
                      min(len(want), len(chars)))
        return (-common, abs(len(want) - len(chars)), entry.seq)

    def _note(self, message):
        if self._log is None:
            return
        if hasattr(self._log, "debug"):
            self._log.debug(message)
        else:
            self._log(message)
