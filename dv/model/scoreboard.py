from collections import defaultdict, deque
from dataclasses import dataclass, field

from env.tlp import decode

OKAY, SLVERR, DECERR = 0, 2, 3


class ExactlyOnce:
    """Every expected item observed exactly once; order checked when asked."""

    def __init__(self, name, ordered=False):
        self.name = name
        self.ordered = ordered
        self.expected = deque()
        self.pending = {}
        self.observed = set()
        self.errors = []

    def expect(self, key):
        if key in self.pending or key in self.observed:
            raise ValueError(f"{self.name}: key {key!r} expected twice")
        self.pending[key] = True
        self.expected.append(key)

    def observe(self, key):
        if key in self.observed:
            self.errors.append(f"{self.name}: {key!r} delivered twice")
            return
        if key not in self.pending:
            self.errors.append(f"{self.name}: {key!r} delivered but never sent")
            return
        if self.ordered and self.expected[0] != key:
            self.errors.append(f"{self.name}: {key!r} delivered before {self.expected[0]!r}")
            self.expected.remove(key)
        else:
            self.expected.popleft() if self.ordered else self.expected.remove(key)
        del self.pending[key]
        self.observed.add(key)

    def missing(self):
        return list(self.pending)

    def final_errors(self):
        errors = list(self.errors)
        if self.pending:
            errors.append(f"{self.name}: {len(self.pending)} never delivered, first {next(iter(self.pending))!r}")
        return errors


@dataclass
class AxiRequest:
    kind: str            # read or write
    axi_id: int
    address: int
    beats: int
    accept_cycle: int
    answered_beats: int = 0
    responses: list = field(default_factory=list)
    done_cycle: int = None
    data: list = field(default_factory=list)
    first_cycle: int = None
    beat_cycles: list = field(default_factory=list)


class AxiResponseScoreboard:
    """Every AXI request on the subordinate port gets exactly one response, in order per ID."""

    def __init__(self, name="s_axi"):
        self.name = name
        self.writes = defaultdict(deque)
        self.reads = defaultdict(deque)
        self.completed = []
        self.errors = []

    def aw(self, cycle, axi_id, address, beats):
        self.writes[axi_id].append(AxiRequest("write", axi_id, address, beats, cycle))

    def ar(self, cycle, axi_id, address, beats):
        self.reads[axi_id].append(AxiRequest("read", axi_id, address, beats, cycle))

    def b(self, cycle, axi_id, resp):
        queue = self.writes.get(axi_id)
        if not queue:
            self.errors.append(f"{self.name}: B on ID {axi_id} at cycle {cycle} with no write outstanding")
            return
        request = queue.popleft()
        request.responses.append(resp)
        request.done_cycle = cycle
        self.completed.append(request)

    def r(self, cycle, axi_id, resp, data, last):
        queue = self.reads.get(axi_id)
        if not queue:
            self.errors.append(f"{self.name}: R on ID {axi_id} at cycle {cycle} with no read outstanding")
            return
        request = queue[0]
        request.responses.append(resp)
        request.data.append(data)
        request.answered_beats += 1
        request.beat_cycles.append(cycle)
        if request.first_cycle is None:
            request.first_cycle = cycle
        if request.answered_beats > request.beats:
            self.errors.append(f"{self.name}: read ID {axi_id} got more beats than asked")
        if last != (request.answered_beats == request.beats):
            self.errors.append(f"{self.name}: RLAST wrong on beat {request.answered_beats} of {request.beats} "
                               f"for ID {axi_id}")
        if last or request.answered_beats >= request.beats:
            queue.popleft()
            request.done_cycle = cycle
            self.completed.append(request)

    def outstanding(self):
        return [r for q in list(self.writes.values()) + list(self.reads.values()) for r in q]

    def final_errors(self):
        errors = list(self.errors)
        left = self.outstanding()
        if left:
            errors.append(f"{self.name}: {len(left)} requests never answered, first {left[0].kind} "
                          f"ID {left[0].axi_id} at {left[0].address:x}")
        return errors


class OrderingScoreboard:
    """Inbound ordering: posted writes issued in arrival order, and nothing that
    must follow a posted write is seen on AXI before that write's B."""

    def __init__(self):
        self.posted = []          # dicts in arrival order
        self.by_write = {}
        self.next_issue = 0
        self.errors = []
        self.checked = defaultdict(int)

    def posted_arrival(self, cycle, tlp, makes_write=True):
        header = decode(tlp)
        entry = dict(arrival=cycle, start=header.address, end=header.address + 4 * max(header.payload_dw, 1),
                     writes=makes_write, aw=None, b=None, requester_id=header.requester_id,
                     index=len(self.posted))
        self.posted.append(entry)
        return entry

    def stamp(self, requester_id=None):
        """Posted TLPs arrived so far; a later event must follow all of them.

        With a requester ID (IDO) the event need only follow that requester's writes.
        """
        if requester_id is None:
            return len(self.posted)
        return (len(self.posted), requester_id)

    def arrival_stamp(self, header, ido_enabled):
        """Stamp of a device read or a completion as it arrives.

        IDO counts only when it is enabled and the TLP carries the attribute. A
        read then follows the writes of its Requester ID, a completion those
        whose Requester ID is its Completer ID.
        """
        if not (ido_enabled and header.ido):
            return self.stamp()
        return self.stamp(header.completer_id if header.is_cpl else header.requester_id)

    def host_aw(self, cycle, address, key=None):
        while self.next_issue < len(self.posted) and not self.posted[self.next_issue]["writes"]:
            self.next_issue += 1
        if self.next_issue >= len(self.posted):
            self.errors.append(f"AW at {address:x} cycle {cycle} matches no posted write")
            return None
        entry = self.posted[self.next_issue]
        if not (entry["start"] & ~63) <= address < entry["end"]:
            self.errors.append(f"AW at {address:x} cycle {cycle}, next posted write in arrival order is at "
                               f"{entry['start']:x}")
        entry["aw"] = cycle
        self.next_issue += 1
        if key is not None:
            self.by_write[key] = entry
        return entry

    def host_b(self, cycle, key):
        entry = self.by_write.get(key)
        if entry is not None:
            entry["b"] = cycle

    def _require_b(self, what, cycle, stamp):
        self.checked[what] += 1
        count, requester = stamp if isinstance(stamp, tuple) else (stamp, None)
        for index, entry in enumerate(self.posted[:count]):
            if requester is not None and entry["requester_id"] != requester:
                continue
            if entry["writes"] and (entry["b"] is None or entry["b"] > cycle):
                self.errors.append(f"{what} at cycle {cycle} passed posted write {index} to "
                                   f"{entry['start']:x} (B at {entry['b']})")
                return False
        return True

    def completion_to_r(self, cycle, stamp, relaxed=False):
        if relaxed:
            self.checked["relaxed completion"] += 1
            return True
        return self._require_b("completion R", cycle, stamp)

    def msi_aw(self, cycle, stamp):
        return self._require_b("MSI write", cycle, stamp)

    def device_ar(self, cycle, stamp):
        return self._require_b("device read", cycle, stamp)

    def intx_change(self, cycle, stamp):
        return self._require_b("INTx change", cycle, stamp)


class WriteByteScoreboard:
    """Every byte of every write arrives exactly once with its value, in write order per address."""

    MAX_ERRORS = 50

    def __init__(self, name):
        self.name = name
        self.pending = defaultdict(deque)      # address -> (write, value) in issue order
        self.left = {}                          # write -> bytes not yet delivered
        self.delivered_cycle = {}
        self.errors = []

    def _error(self, text):
        if len(self.errors) < self.MAX_ERRORS:
            self.errors.append(f"{self.name}: {text}")

    def expect(self, write, data):
        """data maps byte address to value for one write; write is any hashable key."""
        if write in self.left:
            raise ValueError(f"{self.name}: write {write!r} expected twice")
        for address, value in data.items():
            self.pending[address].append((write, value))
        self.left[write] = len(data)
        if not data:
            self.delivered_cycle[write] = None

    def observe(self, cycle, data):
        for address, value in data.items():
            queue = self.pending.get(address)
            if not queue:
                self._error(f"byte {address:x} = {value:02x} arrived with no write pending")
                continue
            write, wanted = queue.popleft()
            if not queue:
                del self.pending[address]
            if value != wanted:
                self._error(f"byte {address:x} of write {write!r} is {value:02x}, expected {wanted:02x}")
            self.left[write] -= 1
            if self.left[write] == 0:
                self.delivered_cycle[write] = cycle

    def delivered(self, write):
        return self.left.get(write) == 0

    def final_errors(self):
        errors = list(self.errors)
        missing = [write for write, count in self.left.items() if count]
        if missing:
            errors.append(f"{self.name}: {len(missing)} writes not fully delivered, first {missing[0]!r} "
                          f"missing {self.left[missing[0]]} bytes")
        return errors


class TagScoreboard:
    """Outbound non-posted tags: unique while outstanding, quarantined after a timeout."""

    def __init__(self, ten_bit=False):
        self.ten_bit = ten_bit
        self.outstanding = {}
        self.quarantined = {}
        self.errors = []

    def request(self, cycle, tag):
        if self.ten_bit and (tag >> 8) != 1:
            self.errors.append(f"tag {tag:x} without Tag[9:8] = 01b")
        if tag in self.outstanding:
            self.errors.append(f"tag {tag:x} reused at cycle {cycle} while outstanding since "
                               f"{self.outstanding[tag]}")
        if tag in self.quarantined:
            self.errors.append(f"tag {tag:x} reused at cycle {cycle} while quarantined since "
                               f"{self.quarantined[tag]}")
        self.outstanding[tag] = cycle

    def complete(self, tag):
        """The last completion of the tag arrived, in time or late."""
        self.outstanding.pop(tag, None)
        self.quarantined.pop(tag, None)

    def time_out(self, cycle, tag):
        if self.outstanding.pop(tag, None) is not None:
            self.quarantined[tag] = cycle

    def link_down(self):
        self.outstanding.clear()
        self.quarantined.clear()


class ContainmentChecker:
    """Trigger to disable within 16 cycles, then SLVERR and all-ones for every request."""

    TRIGGER_BUDGET = 16
    ANSWER_MARGIN = 64

    def __init__(self, timeout_cycles):
        self.timeout_cycles = timeout_cycles
        self.detect_cycle = None
        self.disable_cycle = None
        self.errors = []

    def detected(self, cycle):
        self.detect_cycle = cycle

    def disable_seen(self, cycle):
        if self.disable_cycle is None:
            self.disable_cycle = cycle
            if self.detect_cycle is not None and cycle - self.detect_cycle > self.TRIGGER_BUDGET:
                self.errors.append(f"link disable {cycle - self.detect_cycle} cycles after detection, "
                                   f"budget {self.TRIGGER_BUDGET}")

    def check_answers(self, requests, data_bytes=64):
        """requests answered after containment: all SLVERR, all-ones, in time."""
        ones = (1 << (8 * data_bytes)) - 1
        for request in requests:
            deadline = request.accept_cycle + self.timeout_cycles + self.ANSWER_MARGIN
            if request.done_cycle is None:
                self.errors.append(f"{request.kind} ID {request.axi_id} never answered")
                continue
            if request.done_cycle > deadline:
                self.errors.append(f"{request.kind} ID {request.axi_id} answered at {request.done_cycle}, "
                                   f"deadline {deadline}")
            if any(resp != SLVERR for resp in request.responses):
                self.errors.append(f"{request.kind} ID {request.axi_id} responses {request.responses}, "
                                   f"expected SLVERR")
            if request.kind == "read" and any(d != ones for d in request.data):
                self.errors.append(f"read ID {request.axi_id} data not all-ones")
        if self.detect_cycle is not None and self.disable_cycle is None:
            self.errors.append("link disable request never asserted after detection")
        return self.errors
