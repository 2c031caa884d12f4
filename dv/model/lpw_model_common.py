import copy
from collections import deque

WORD_MASK = (1 << 64) - 1
COUNTER_MASK = 0xFFFFFFFF
SEQ_MASK = 0xFFFF
SNAPSHOT_SEQ_MASK = 0xFFFF

ADDR_ID = 0x000
ADDR_CONTROL = 0x004
ADDR_STATUS = 0x008
ADDR_APPLY_EVENT = 0x00C

APPLY = 1
CLEAR = 2
SNAPSHOT = 4

SNAPSHOT_MODES = ("snap", "clear", "zero", "hold")


class AmbiguousAccess(Exception):
    """the outcome of an access depends on timing that the stimulus does not fix"""


def beat_words(data):
    return [word for word in (data & WORD_MASK, data >> 64) if word & 0xFFFF]


def beat_cycles(beats):
    """cycle of every beat in its event's timeline, which no backpressure moves"""
    cycles = []
    cycle = 0
    for number, (idle, _, _) in enumerate(beats):
        if number > 0:
            cycle += idle + 1
        cycles.append(cycle)
    return cycles


def ingest_particles(beats, split_word, close):
    """particles of one event's beats in arrival order, its close and its discarded beats"""
    particles = []
    discarded = []
    closed = False
    last_cycle = 0
    for number, (cycle, (_, last, data)) in enumerate(zip(beat_cycles(beats), beats)):
        last_cycle = cycle
        words = beat_words(data)
        if cycle > close:
            discarded.append((number, len(words)))
        else:
            for word in words:
                fields = split_word(word)
                fields["arrival"] = len(particles)
                particles.append(fields)
        if last:
            closed = number == len(beats) - 1
            break
    return {"particles": particles, "discarded": discarded, "closed": closed,
            "last_cycle": last_cycle, "overlong": last_cycle > close}


def check_close(parsed, beats, complete, close):
    """False for an event cut off by a reset, after checking that its beats allow it"""
    if not complete:
        if parsed["last_cycle"] > close or any(last for _, last, _ in beats):
            raise ValueError("an event cut off by a reset must end before its forced close")
        return False
    if not parsed["closed"]:
        raise ValueError("an event must end with its one tlast beat")
    return True


def output_beats(words, tuser):
    return [(words[i] | words[i + 1] << 64, tuser) for i in range(0, len(words), 2)]


def egress(starts, beats, ready, claim_time, first_out_time, limit=1000000):
    """handshake cycles of every event's beats for a consumer ready where ready(cycle) holds,
    with None for an event dropped at its claim, given the clk cycle of each event's cycle 0"""
    order = sorted(range(len(starts)), key=lambda i: starts[i])
    claims = deque((starts[i] + claim_time, i) for i in order)
    result = [None] * len(starts)
    queue = deque()
    presented = None
    last_taken = -1
    if not claims:
        return result
    cycle = claims[0][0]
    while claims or queue:
        if cycle > limit:
            raise ValueError("the output did not drain by cycle %d" % limit)
        if queue:
            head = queue[0]
            if presented is None:
                presented = max(starts[head] + first_out_time, last_taken + 1)
            if cycle >= presented and ready(cycle):
                result[head].append(cycle)
                if len(result[head]) == beats:
                    queue.popleft()
                    last_taken = cycle
                    presented = None
        # a slot freed by a last beat taken in the claim cycle is free for the claim
        if claims and claims[0][0] == cycle:
            _, event = claims.popleft()
            if len(queue) < 2:
                queue.append(event)
                result[event] = []
        cycle += 1
    return result


class RegisterBlock:
    """shadowed configuration, apply and counter registers of a block model

    A subclass gives its register map as class attributes and its staged register fields
    through _staged_read and _staged_write."""

    default_config = None
    counter_names = ()
    counter_at = {}
    staged_addresses = ()
    read_only = ()
    id_value = 0
    snapshot_seq_address = None

    def reset_core(self):
        self.seq = 0
        self.staged = self.default_config()
        self.active = self.default_config()
        self.pending = False
        self.apply_seq = 0
        self.applied = False
        self.counters = dict.fromkeys(self.counter_names, 0)
        self.counters_known = True
        self.counter_regs = dict.fromkeys(self.counter_names, 0)
        self.counter_regs_known = True
        self.snapshot_seq = 0
        self.drained = True

    def reset_apb(self):
        pass

    def drain(self):
        self.drained = True

    def count(self, name, amount=1):
        self.counters[name] = (self.counters[name] + amount) & COUNTER_MASK

    def snapshot_in_traffic(self, mode):
        """a snapshot or clear whose edge the stimulus does not fix"""
        if mode not in SNAPSHOT_MODES:
            raise ValueError("unknown snapshot mode " + mode)
        if mode in ("snap", "clear"):
            self.counter_regs_known = False
            self.snapshot_seq = (self.snapshot_seq + 1) & SNAPSHOT_SEQ_MASK
        if mode in ("clear", "zero"):
            self.counters_known = False

    def _require_drained(self, what):
        if not self.drained:
            raise AmbiguousAccess(what + " while events may still be in progress")

    def _kind(self, address):
        if address & 3:
            return None
        if address == ADDR_CONTROL:
            return "control"
        if address in self.staged_addresses:
            return "staged"
        if address in self.read_only:
            return "ro"
        if address in self.counter_at:
            return "counter"
        return None

    def _staged_refused(self, address, data):
        return False

    # APB accesses

    def apb_write(self, address, data):
        """returns pslverr"""
        data &= 0xFFFFFFFF
        kind = self._kind(address)
        if kind in (None, "ro", "counter"):
            return 1
        if kind == "control":
            if data & APPLY and self.pending:
                return 1
            if data & SNAPSHOT:
                self._require_drained("a counter snapshot")
                self.counter_regs = dict(self.counters)
                self.counter_regs_known = self.counters_known
                self.snapshot_seq = (self.snapshot_seq + 1) & SNAPSHOT_SEQ_MASK
            if data & CLEAR:
                self._require_drained("a counter clear")
                self.counters = dict.fromkeys(self.counter_names, 0)
                self.counters_known = True
            if data & APPLY:
                self.pending = True
            return 0
        if self.pending or self._staged_refused(address, data):
            return 1
        self._staged_write(address, data)
        return 0

    def apb_read(self, address):
        """returns (prdata, pslverr)"""
        kind = self._kind(address)
        if kind is None or kind == "control":
            return 0, 1
        if kind == "staged":
            return self._staged_read(address), 0
        if address == ADDR_ID:
            return self.id_value, 0
        if address == ADDR_STATUS:
            return int(self.pending), 0
        if address == ADDR_APPLY_EVENT:
            return self.apply_seq | int(self.applied) << 16, 0
        if address == self.snapshot_seq_address:
            return self.snapshot_seq, 0
        if kind == "ro":
            return self._status_read(address), 0
        if not self.counter_regs_known:
            raise AmbiguousAccess("counter registers read after a snapshot in traffic")
        return self.counter_regs[self.counter_at[address]], 0

    # events

    def _start_event(self):
        """the event's sequence number and configuration, taking a pending apply"""
        seq = self.seq
        self.seq = (self.seq + 1) & SEQ_MASK
        self.drained = False
        if self.pending:
            self.active = copy.deepcopy(self.staged)
            self.pending = False
            self.apply_seq = seq
            self.applied = True
        return seq, copy.deepcopy(self.active)
