# Tokay-LSU reference model

from dataclasses import dataclass, field

MASK64 = (1 << 64) - 1
PA_MASK = (1 << 56) - 1
LINE_BYTES = 64
PAGE_4K = 1 << 12
PAGE_2M = 1 << 21
PAGE_1G = 1 << 30

# Encodings shared with the RTL definitions
SIZE_CODE = {1: 0, 2: 1, 4: 2, 8: 3}
SIZE_BYTES = {0: 1, 1: 2, 2: 4, 3: 8}
FAULT_NONE = 0
FAULT_PAGE = 1
FAULT_ACCESS = 2
FAULT_MISALIGN = 3
PRIV_U = 0
PRIV_S = 1
PRIV_M = 3
PTE_V = 1 << 0
PTE_R = 1 << 1
PTE_W = 1 << 2
PTE_X = 1 << 3
PTE_U = 1 << 4
PTE_G = 1 << 5
PTE_A = 1 << 6
PTE_D = 1 << 7
PGSZ_CODE = {PAGE_4K: 0, PAGE_2M: 1, PAGE_1G: 2}
RPL_ORDER = 0
RPL_LDLD = 1
RPL_ADDR = 2
RPL_RECLAIM = 3
RPL_NAMES = {RPL_ORDER: "order", RPL_LDLD: "ldld", RPL_ADDR: "addr", RPL_RECLAIM: "reclaim"}
AMO_FUNCS = ("swap", "add", "xor", "and", "or", "min", "max", "minu", "maxu")


def initial_byte(pa):
    """Return the power-on byte of physical address pa, the same in every model."""
    value = (pa * 0x9E3779B97F4A7C15) & MASK64
    value ^= value >> 29
    return (value >> 17) & 0xFF


def rob_older(a, b):
    """ROB index a is older than b, compared modulo 256 with the wrap bit."""
    return a != b and ((a - b) & 0xFF) >= 128


def perm_bits(text):
    """Build PTE bits 7:0 from letters such as 'rwxugad'; V is set unless 'i' is given."""
    bits = 0 if "i" in text else PTE_V
    for letter, bit in (("r", PTE_R), ("w", PTE_W), ("x", PTE_X), ("u", PTE_U),
                        ("g", PTE_G), ("a", PTE_A), ("d", PTE_D)):
        if letter in text:
            bits |= bit
    return bits


def split_parts(va, size):
    """Split an access at the aligned 8-byte boundary into (va, length) parts."""
    first = min(size, 8 - (va & 7))
    parts = [(va & MASK64, first)]
    if first < size:
        parts.append(((va + first) & MASK64, size - first))
    return parts


def sign_extend(value, nbytes):
    bits = 8 * nbytes
    value &= (1 << bits) - 1
    if value >> (bits - 1):
        value -= 1 << bits
    return value & MASK64


def to_bytes(value, nbytes):
    return [(value >> (8 * i)) & 0xFF for i in range(nbytes)]


def from_bytes(data):
    value = 0
    for i, byte in enumerate(data):
        value |= byte << (8 * i)
    return value


@dataclass
class Mapping:
    va: int
    pa: int
    size: int
    perm: int
    access_fault: bool = False
    refuse_d: bool = False


class PageMap:
    """Leaf mappings of one thread's Sv39 address space."""

    def __init__(self):
        self.leaves = {}

    def map(self, va, pa, size=PAGE_4K, perm="rwad", access_fault=False, refuse_d=False):
        if size not in PGSZ_CODE:
            raise ValueError(f"bad page size {size:#x}")
        if va % size or pa % size:
            raise ValueError("mapping not aligned to its page size")
        if isinstance(perm, str):
            perm = perm_bits(perm)
        probe = self.lookup(va)
        if probe is not None and (probe.va, probe.size) != (va, size):
            raise ValueError(f"mapping at {va:#x} overlaps {probe.va:#x}")
        for key, leaf in self.leaves.items():
            if leaf.va >= va and leaf.va < va + size and (leaf.va, leaf.size) != (va, size):
                raise ValueError(f"mapping at {va:#x} covers {leaf.va:#x}")
        self.leaves[(size, va)] = Mapping(va, pa, size, perm, access_fault, refuse_d)

    def unmap(self, va, size=PAGE_4K):
        self.leaves.pop((size, va), None)

    def lookup(self, va):
        for size in (PAGE_1G, PAGE_2M, PAGE_4K):
            leaf = self.leaves.get((size, va & ~(size - 1) & ((1 << 39) - 1)))
            if leaf is not None:
                return leaf
        return None

    def set_perm(self, va, perm):
        leaf = self.lookup(va)
        leaf.perm = perm_bits(perm) if isinstance(perm, str) else perm


@dataclass
class Context:
    priv: int = PRIV_M
    sv39: bool = False
    asid: int = 0
    sum: bool = False
    mxr: bool = False


@dataclass
class Result:
    fault: int = FAULT_NONE
    value: int = 0

    def __str__(self):
        if self.fault:
            return f"fault {self.fault} at {self.value:#x}"
        return f"data {self.value:#018x}"


@dataclass
class Reservation:
    """LR reservation of one line; live is cleared when a write by another agent may have hit it."""

    line: int
    live: bool = True


@dataclass
class Op:
    kind: str
    tid: int = 0
    va: int = 0
    size: int = 8
    data: int = 0
    signed: bool = False
    amo: str = "swap"
    pc: int = 0
    seq: int = -1
    parts: list = field(default_factory=list)
    fault: Result = None
    committed: bool = False
    result: tuple = None
    discarded: int = 0

    @property
    def is_load(self):
        return self.kind == "load"

    @property
    def is_store_slot(self):
        return self.kind != "load"


def canonical_sv39(va):
    top = va >> 38
    return top == 0 or top == (1 << 26) - 1


def translate(ctx, pages, va, is_store, hw_ad=True):
    """Translate one access part; return (pa, fault) with fault a FAULT_* code."""
    va &= MASK64
    if not ctx.sv39 or ctx.priv == PRIV_M:
        if va >> 56:
            return None, FAULT_ACCESS
        return va & PA_MASK, FAULT_NONE
    if not canonical_sv39(va):
        return None, FAULT_PAGE
    leaf = pages.lookup(va)
    if leaf is None:
        return None, FAULT_PAGE
    if leaf.access_fault:
        return None, FAULT_ACCESS
    perm = leaf.perm
    if not perm & PTE_V or (perm & PTE_W and not perm & PTE_R):
        return None, FAULT_PAGE
    if not perm & (PTE_R | PTE_X):
        return None, FAULT_PAGE
    if is_store:
        allowed = bool(perm & PTE_W)
    else:
        allowed = bool(perm & PTE_R) or (ctx.mxr and bool(perm & PTE_X))
    if perm & PTE_U:
        allowed = allowed and (ctx.priv == PRIV_U or ctx.sum)
    else:
        allowed = allowed and ctx.priv != PRIV_U
    if not allowed:
        return None, FAULT_PAGE
    if not perm & PTE_A and not hw_ad:
        return None, FAULT_PAGE
    if is_store and not perm & PTE_D and (not hw_ad or leaf.refuse_d):
        return None, FAULT_PAGE
    return (leaf.pa + (va - leaf.va)) & PA_MASK, FAULT_NONE


def amo_apply(func, old, operand, nbytes):
    bits = 8 * nbytes
    mask = (1 << bits) - 1
    old &= mask
    operand &= mask

    def signed(x):
        return x - (1 << bits) if x >> (bits - 1) else x

    if func == "swap":
        new = operand
    elif func == "add":
        new = old + operand
    elif func == "xor":
        new = old ^ operand
    elif func == "and":
        new = old & operand
    elif func == "or":
        new = old | operand
    elif func == "min":
        new = old if signed(old) <= signed(operand) else operand
    elif func == "max":
        new = old if signed(old) >= signed(operand) else operand
    elif func == "minu":
        new = min(old, operand)
    elif func == "maxu":
        new = max(old, operand)
    else:
        raise ValueError(func)
    return new & mask


class RefModel:
    """Transaction-level model of the LSU as the core and memory see it."""

    def __init__(self, threads=2, initial=initial_byte, hw_ad=True):
        self.threads = threads
        self.initial = initial
        self.hw_ad = hw_ad
        self.mem = {}
        self.base = {}
        self.history = {}
        self.ctx = [Context() for _ in range(threads)]
        self.pages = [PageMap() for _ in range(threads)]
        self.window = [[] for _ in range(threads)]
        self.next_seq = [0] * threads
        self.reservation = [None] * threads
        self.atomic_stats = dict(sc_success=0, sc_fail=0, sc_spurious_fail=0, sc_doubtful_success=0,
                                 amo_foreign_old=0)
        self.written_index = {}
        self.committed_loads = [0] * threads
        self.committed_stores = [0] * threads
        self.faults_taken = [0] * threads
        self.error_lines = set()
        self.replays = [dict.fromkeys(RPL_NAMES, 0) for _ in range(threads)]
        self.discarded_results = [0] * threads

    # Memory

    def read_byte(self, pa):
        return self.mem.get(pa, self.initial(pa))

    def read(self, pa, nbytes):
        return from_bytes([self.read_byte(pa + i) for i in range(nbytes)])

    def write(self, pa, value, nbytes, writer):
        for i, byte in enumerate(to_bytes(value, nbytes)):
            self.mem[pa + i] = byte
            self.history.setdefault(pa + i, []).append((byte, writer))
        line = pa // LINE_BYTES
        for tid in range(self.threads):
            if writer != tid:
                self._shake_reservation(tid, line)

    def external_write(self, pa, data):
        """A write by another agent; data is a byte list."""
        for i, byte in enumerate(data):
            if self.read_byte(pa + i) != byte:
                self.mem[pa + i] = byte
                self.history.setdefault(pa + i, []).append((byte, "ext"))
        line = pa // LINE_BYTES
        for tid in range(self.threads):
            self._shake_reservation(tid, line)

    def preload(self, pa, data):
        """Set initial memory bytes before any traffic; they count as power-on contents."""
        for i, byte in enumerate(data):
            self.mem[pa + i] = byte
            self.base[pa + i] = byte

    def base_byte(self, pa):
        return self.base.get(pa, self.initial(pa))

    # Program order

    def set_context(self, tid, **fields):
        if self.window[tid]:
            raise AssertionError(f"thread {tid} context changed with ops in flight")
        for name, value in fields.items():
            setattr(self.ctx[tid], name, value)

    def dispatch(self, op):
        """Append op to its thread's program order and translate it."""
        op.seq = self.next_seq[op.tid]
        self.next_seq[op.tid] += 1
        self._translate(op)
        self.window[op.tid].append(op)
        return op

    def readdress(self, op, va):
        """Give a dispatched load the address that its producer computed, before it executes."""
        if op.committed or op.result is not None:
            raise AssertionError(f"thread {op.tid} load seq {op.seq} readdressed after it executed")
        op.va = va & MASK64
        self._translate(op)

    def _translate(self, op):
        op.parts = []
        op.fault = None
        if op.kind in ("amo", "lr", "sc") and op.va % op.size:
            op.fault = Result(FAULT_MISALIGN, op.va & MASK64)
        elif op.kind != "fence":
            # Check LR like a load, because only SC and AMOs need W
            is_store = op.kind not in ("load", "lr")
            for part_va, length in split_parts(op.va, op.size):
                pa, fault = translate(self.ctx[op.tid], self.pages[op.tid], part_va,
                                      is_store, self.hw_ad)
                if not fault and op.kind == "load" and pa // LINE_BYTES in self.error_lines:
                    fault = FAULT_ACCESS
                if fault:
                    op.fault = Result(fault, part_va)
                    op.parts = []
                    break
                op.parts.append((pa, length))

    def flush(self, tid, seq):
        """Remove every uncommitted op of tid at or younger than seq; return them."""
        keep = [op for op in self.window[tid] if op.seq < seq]
        removed = [op for op in self.window[tid] if op.seq >= seq]
        self.window[tid] = keep
        return removed

    def replay(self, tid, seq, cause):
        """Re-execute tid from seq: drop the ops and every result they reported; return them."""
        removed = self.flush(tid, seq)
        self.replays[tid][cause] += 1
        for op in removed:
            if op.result is not None:
                op.result = None
                op.discarded += 1
                self.discarded_results[tid] += 1
        return removed

    def take_result(self, op, fault, value):
        """Record the latest reported outcome of a load; a later one replaces it."""
        if op.result is not None:
            op.discarded += 1
            self.discarded_results[op.tid] += 1
        op.result = (fault, value & MASK64)

    def bytes_of(self, op):
        """Physical bytes that op reads or writes; none for a fault or a fence."""
        return self._pas(op) if op.fault is None else []

    def _pas(self, op):
        pas = []
        for pa, length in op.parts:
            pas.extend(pa + i for i in range(length))
        return pas

    def _run(self, op, overlay, reservation):
        """Execute op against overlay (pa -> byte); return (Result, covered set of own bytes)."""
        if op.fault is not None:
            return op.fault, set(), reservation
        if op.kind == "fence":
            return Result(), set(), reservation
        pas = self._pas(op)

        def get(pa):
            return overlay[pa] if pa in overlay else self.read_byte(pa)

        old = from_bytes([get(pa) for pa in pas])
        if op.kind == "load":
            value = sign_extend(old, op.size) if op.signed else old
            return Result(FAULT_NONE, value), {pa for pa in pas if pa in overlay}, reservation
        if op.kind == "store":
            for pa, byte in zip(pas, to_bytes(op.data, op.size)):
                overlay[pa] = byte
            return Result(), set(), reservation
        if op.kind == "amo":
            new = amo_apply(op.amo, old, op.data, op.size)
            for pa, byte in zip(pas, to_bytes(new, op.size)):
                overlay[pa] = byte
            return Result(FAULT_NONE, sign_extend(old, op.size)), set(), reservation
        if op.kind == "lr":
            return Result(FAULT_NONE, sign_extend(old, op.size)), set(), Reservation(pas[0] // LINE_BYTES)
        if op.kind == "sc":
            if reservation is not None and reservation.live and reservation.line == pas[0] // LINE_BYTES:
                for pa, byte in zip(pas, to_bytes(op.data, op.size)):
                    overlay[pa] = byte
                return Result(FAULT_NONE, 0), set(), None
            return Result(FAULT_NONE, 1), set(), None
        raise ValueError(op.kind)

    def expected(self, op):
        """Result of op given every older op of its thread, committed or not."""
        overlay = {}
        reservation = self.reservation[op.tid]
        for older in self.window[op.tid]:
            if older is op:
                result, _, _ = self._run(op, overlay, reservation)
                return result
            _, _, reservation = self._run(older, overlay, reservation)
        raise AssertionError(f"op seq {op.seq} of thread {op.tid} is not in flight")

    def _own_bytes(self, op):
        """Bytes of op that an older uncommitted op of the same thread writes."""
        own = set()
        for older in self.window[op.tid]:
            if older is op:
                break
            if older.kind in ("store", "amo", "sc") and older.fault is None:
                own.update(self._pas(older))
        return own

    def commit(self, op, observed=None):
        """Retire the oldest op of its thread and apply its effect to memory.

        For an AMO or SC, observed is the value the block reported (old value or SC result).
        The memory effect then follows it, so that writes of other agents that the block
        ordered before the atomic are respected; check_atomic must have accepted it first.
        """
        window = self.window[op.tid]
        if not window or window[0] is not op:
            raise AssertionError(f"thread {op.tid} commit out of program order (seq {op.seq})")
        overlay = {}
        if observed is not None and op.fault is None and op.kind in ("amo", "sc"):
            result, reservation = self._run_observed(op, observed, overlay)
        else:
            result, _, reservation = self._run(op, overlay, self.reservation[op.tid])
        window.pop(0)
        op.committed = True
        if op.fault is not None:
            self.faults_taken[op.tid] += 1
            return result
        self.reservation[op.tid] = reservation
        for pa in sorted(overlay):
            self.write(pa, overlay[pa], 1, op.tid)
        if op.kind == "load":
            self.committed_loads[op.tid] += 1
        elif op.kind in ("store", "amo", "sc"):
            self.committed_stores[op.tid] += 1
        return result

    # Atomics

    def _shake_reservation(self, tid, line):
        reserved = self.reservation[tid]
        if reserved is not None and reserved.line == line:
            reserved.live = False

    def _run_observed(self, op, observed, overlay):
        pas = self._pas(op)
        if op.kind == "sc":
            if observed == 0:
                for pa, byte in zip(pas, to_bytes(op.data, op.size)):
                    overlay[pa] = byte
            return Result(FAULT_NONE, observed), None
        new = amo_apply(op.amo, observed, op.data, op.size)
        for pa, byte in zip(pas, to_bytes(new, op.size)):
            overlay[pa] = byte
        return Result(FAULT_NONE, sign_extend(observed, op.size)), self.reservation[op.tid]

    def check_atomic(self, op, fault, value):
        """Check the completion of an AMO, LR or SC of the oldest op of its thread; return an error or None.

        An AMO or LR must return the current value, or, on bytes that another agent wrote, a
        value the bytes held. An SC may report success only with a reservation of its line
        that no SC has used since its LR; it may always fail (the caller checks the cases in
        which it must succeed).
        """
        value &= MASK64
        if op.fault is not None or fault:
            want = op.fault or Result()
            if want.fault != fault or (fault and want.value != value):
                return f"{op.kind} seq {op.seq} va {op.va:#x}: expected {want}, seen {Result(fault, value)}"
            return None
        if op.kind == "sc":
            reserved = self._reservation_before(op)
            line = self._pas(op)[0] // LINE_BYTES
            if value not in (0, 1):
                return f"sc seq {op.seq} va {op.va:#x}: result {value:#x} is neither 0 nor 1"
            if value == 0 and (reserved is None or reserved.line != line):
                return f"sc seq {op.seq} va {op.va:#x}: succeeded without a reservation of its line"
            if value == 0:
                self.atomic_stats["sc_success"] += 1
                self.atomic_stats["sc_doubtful_success"] += not reserved.live
            else:
                self.atomic_stats["sc_fail"] += 1
                self.atomic_stats["sc_spurious_fail"] += reserved is not None and reserved.live \
                    and reserved.line == line
            return None
        pas = self._pas(op)
        raw = value & ((1 << (8 * op.size)) - 1)
        if sign_extend(raw, op.size) != value:
            return f"{op.kind} seq {op.seq}: value {value:#018x} is not sign-extended from {op.size} bytes"
        own = self._own_bytes(op)
        seen = to_bytes(raw, op.size)
        foreign_used = False
        for index, pa in enumerate(pas):
            if seen[index] == self.read_byte(pa) and pa not in own:
                continue
            if pa in own:
                return f"{op.kind} seq {op.seq} va {op.va:#x}: an older own store is still uncommitted"
            writers = {writer for _, writer in self.history.get(pa, [])} - {op.tid}
            allowed = {self.base_byte(pa)} | {byte for byte, _ in self.history.get(pa, [])}
            if not writers or seen[index] not in allowed:
                return (f"{op.kind} seq {op.seq} va {op.va:#x} pa {pas[0]:#x}: old value {raw:#x}, "
                        f"memory holds {self.read(pas[0], op.size):#x}")
            foreign_used = True
        self.atomic_stats["amo_foreign_old"] += foreign_used
        return None

    def _reservation_before(self, op):
        reservation = self.reservation[op.tid]
        for older in self.window[op.tid]:
            if older is op:
                return reservation
            _, _, reservation = self._run(older, {}, reservation)
        raise AssertionError(f"op seq {op.seq} of thread {op.tid} is not in flight")

    # Checks

    def check_load(self, op, fault, value):
        """Compare a reported load outcome with the model; return an error string or None."""
        expected = self.expected(op)
        if expected.fault or fault:
            if expected.fault != fault or expected.value != (value & MASK64):
                return f"load seq {op.seq} va {op.va:#x}: expected {expected}, seen {Result(fault, value)}"
            return None
        if expected.value == value & MASK64:
            return None
        own = self._own_bytes(op)
        pas = self._pas(op)
        seen = to_bytes(value, op.size)
        for index, pa in enumerate(pas):
            want = to_bytes(expected.value, op.size)[index]
            if seen[index] == want:
                continue
            writers = {writer for _, writer in self.history.get(pa, [])}
            foreign = writers - {op.tid}
            if pa in own or not foreign:
                return (f"load seq {op.seq} va {op.va:#x} pa {pas[0]:#x}: expected {expected}, "
                        f"seen data {value & MASK64:#018x}")
            allowed = {self.base_byte(pa)} | {byte for byte, _ in self.history[pa]}
            if seen[index] not in allowed:
                return f"load seq {op.seq} byte {pa:#x}: value {seen[index]:#04x} never held"
        raw = from_bytes(seen)
        ext = sign_extend(raw, op.size) if op.signed else raw
        if ext != value & MASK64:
            return f"load seq {op.seq}: bad extension {value & MASK64:#018x}"
        return None

    def check_line_write(self, line, data):
        """Check a line written to memory below the L1; return a list of error strings."""
        errors = []
        for index, byte in enumerate(data):
            pa = line * LINE_BYTES + index
            history = self.history.get(pa)
            versions = [self.base_byte(pa)] + [value for value, _ in (history or [])]
            writers = {writer for _, writer in (history or [])}
            if len(writers) > 1:
                if byte not in versions:
                    errors.append(f"line {line:#x} byte {index}: {byte:#04x} was never stored")
                continue
            start = self.written_index.get(pa, 0)
            for position in range(start, len(versions)):
                if versions[position] == byte:
                    self.written_index[pa] = position
                    break
            else:
                if byte in versions:
                    errors.append(f"line {line:#x} byte {index}: {byte:#04x} is older than a value already written")
                else:
                    errors.append(f"line {line:#x} byte {index}: {byte:#04x} was never stored")
        return errors

    def touched_bytes(self):
        return sorted(self.history)

    def check_final(self, read_byte):
        """Compare the final memory image (read_byte(pa)) with the model; return errors."""
        errors = []
        for pa in self.touched_bytes():
            seen = read_byte(pa)
            writers = {writer for _, writer in self.history[pa]}
            if len(writers) > 1:
                continue
            if seen != self.read_byte(pa):
                errors.append(f"byte {pa:#x}: memory {seen:#04x}, model {self.read_byte(pa):#04x}")
        return errors


# Event counters

EVENT_NAMES = ("load completed", "store committed", "load miss", "store ownership", "order replay",
               "load-load replay", "forward", "DTLB miss", "address replay", "reclaim replay", "early load",
               "held load", "predicted launch", "address mispredict", "snoop", "AMO", "SC failure",
               "reclaim request", "no load credit", "no store credit")
EVT_LOAD_DONE = 0
EVT_STORE_CMT = 1
EVT_LOAD_MISS = 2
EVT_STORE_MISS = 3
EVT_RPL_ORDER = 4
EVT_RPL_LDLD = 5
EVT_FWD = 6
EVT_DTLB_MISS = 7
EVT_LOAD_EARLY = 10
EVT_SNOOP = 14
EVT_AMO = 15
EVT_SC_FAIL = 16
EVT_LQ_NO_CREDIT = 18
EVT_SQ_NO_CREDIT = 19


class EventModel:
    """Expected event counts of accesses that a test performs one at a time.

    Lines are tracked as the L1 would hold them when the L2 grants ReadShared in S and
    ReadUnique in M, with no eviction. DTLB entries are tracked per thread and page, with
    no capacity limit, so a test must touch fewer pages than the DTLB holds. A load marked
    early enters a load pipe once, while an older store of its thread has no address, and
    hits. A load counts as held only when its prediction names an older in-flight store of
    its set or makes it wait for every older store, so a load run again after its order
    replay, whose store joined no set, is not held. Events that the stimulus cannot raise
    (address replays, predictions, reclaim) stay at zero; credit cycles are counted by the
    testbench at the ports.
    """

    def __init__(self, threads):
        self.threads = threads
        self.counts = [[0] * len(EVENT_NAMES) for _ in range(threads)]
        self.lines = {}
        self.dtlb = set()

    def _translate(self, tid, va, translated):
        if translated and (tid, va >> 12) not in self.dtlb:
            self.dtlb.add((tid, va >> 12))
            self.counts[tid][EVT_DTLB_MISS] += 1

    def load(self, tid, va, pa, translated=True, forwarded=False, early=False):
        self._translate(tid, va, translated)
        if early:
            self.counts[tid][EVT_LOAD_EARLY] += 1
        if forwarded:
            self.counts[tid][EVT_FWD] += 1
        elif pa // LINE_BYTES not in self.lines:
            self.lines[pa // LINE_BYTES] = "S"
            self.counts[tid][EVT_LOAD_MISS] += 1
        self.counts[tid][EVT_LOAD_DONE] += 1

    def store(self, tid, va, pa, translated=True):
        self._translate(tid, va, translated)
        self.counts[tid][EVT_STORE_CMT] += 1
        if self.lines.get(pa // LINE_BYTES) != "M":
            self.lines[pa // LINE_BYTES] = "M"
            self.counts[tid][EVT_STORE_MISS] += 1

    def snoop(self, line, invalidate=False):
        for tid in range(self.threads):
            self.counts[tid][EVT_SNOOP] += 1
        if invalidate:
            self.lines.pop(line, None)
        elif line in self.lines:
            self.lines[line] = "S"

    def amo(self, tid):
        self.counts[tid][EVT_AMO] += 1

    def order_replay(self, tid):
        self.counts[tid][EVT_RPL_ORDER] += 1

    def ldld_replay(self, tid):
        self.counts[tid][EVT_RPL_LDLD] += 1

    def sc(self, tid, failed):
        self.counts[tid][EVT_SC_FAIL] += int(failed)


# RVWMO check of small shared-memory tests

@dataclass
class MemEvent:
    kind: str
    hart: object
    address: int = 0
    value: int = 0
    index: int = 0
    written: int = None
    aq: bool = False
    rl: bool = False
    depends: int = None

    @property
    def reads(self):
        return self.kind in ("load", "amo")

    @property
    def writes(self):
        return self.kind in ("store", "amo")

    @property
    def stored(self):
        return self.written if self.kind == "amo" else self.value


class Litmus:
    """Events of one shared-memory test and the RVWMO check of its observed outcome.

    Accesses are aligned words of one size, stores write values unique per address, and
    FENCE orders everything (RW,RW). An AMO reads and writes in one event, which follows the
    write it read from directly in coherence order; its acquire bit orders it before every
    later event of its hart and its release bit after every earlier one. A hart whose ops
    are all ordered, such as the L2's second requester, is added with order_hart.
    """

    def __init__(self, initial):
        self.initial = dict(initial)
        self.events = []
        self.ordered = set()

    def load(self, hart, address, value, aq=False, depends=None):
        """Add a load and return its event number; depends is the load whose value formed its address."""
        return self._add(MemEvent("load", hart, address, value, aq=aq, depends=depends))

    def store(self, hart, address, value, rl=False):
        self._add(MemEvent("store", hart, address, value, rl=rl))

    def fence(self, hart):
        self._add(MemEvent("fence", hart))

    def amo(self, hart, address, old, new, aq=False, rl=False):
        self._add(MemEvent("amo", hart, address, old, written=new, aq=aq, rl=rl))

    def order_hart(self, hart):
        self.ordered.add(hart)

    def _add(self, event):
        event.index = len(self.events)
        self.events.append(event)
        return event.index

    def _program(self, hart):
        return [e for e in self.events if e.hart == hart]

    def _ppo(self):
        """Preserved program order edges that do not depend on reads-from, and the same-address
        load pairs whose order depends on it (rule 2, loads reading different writes)."""
        edges = set()
        load_pairs = []
        harts = []
        for event in self.events:
            if event.hart not in harts:
                harts.append(event.hart)
        for hart in harts:
            program = self._program(hart)
            for i, a in enumerate(program):
                if a.kind == "fence":
                    continue
                for j in range(i + 1, len(program)):
                    b = program[j]
                    if b.kind == "fence":
                        continue
                    between = program[i + 1:j]
                    if hart in self.ordered or any(e.kind == "fence" for e in between):
                        edges.add((a.index, b.index))
                    elif b.depends == a.index:
                        edges.add((a.index, b.index))
                    elif a.aq or b.rl:
                        edges.add((a.index, b.index))
                    elif a.address == b.address and b.writes:
                        edges.add((a.index, b.index))
                    elif a.address == b.address and a.kind == b.kind == "load":
                        if not any(e.writes and e.address == a.address for e in between):
                            load_pairs.append((a.index, b.index))
        return edges, load_pairs

    def _po_loc(self):
        edges = set()
        for a in self.events:
            for b in self.events:
                if (a.hart == b.hart and a.index < b.index and a.kind != "fence" and b.kind != "fence"
                        and a.address == b.address):
                    edges.add((a.index, b.index))
        return edges

    def _coherence_orders(self):
        """Every per-address store order that keeps each hart's own stores in program order."""
        addresses = sorted({e.address for e in self.events if e.kind != "fence"})
        per_address = []
        for address in addresses:
            chains = {}
            for e in self.events:
                if e.writes and e.address == address:
                    chains.setdefault(e.hart, []).append(e.index)
            per_address.append((address, list(_merges(list(chains.values())))))
        return per_address

    def check(self, limit=200000):
        """Return None when some RVWMO execution gives the observed values, else a reason."""
        init_base = len(self.events)
        addresses = sorted({e.address for e in self.events if e.kind != "fence"})
        init_node = {address: init_base + k for k, address in enumerate(addresses)}
        writer = {}
        for e in self.events:
            if not e.writes:
                continue
            key = (e.address, e.stored)
            if key in writer or e.stored == self.initial.get(e.address):
                raise ValueError(f"store value {e.stored:#x} to {e.address:#x} is not unique")
            writer[key] = e.index
        rf = {}
        for e in self.events:
            if not e.reads:
                continue
            if (e.address, e.value) in writer:
                rf[e.index] = writer[(e.address, e.value)]
            elif self.initial.get(e.address) == e.value:
                rf[e.index] = init_node[e.address]
            else:
                return f"load {e.index} of hart {e.hart} read {e.value:#x} from {e.address:#x}, never written"
        hart_of = {e.index: e.hart for e in self.events}
        fixed, load_pairs = self._ppo()
        for a, b in load_pairs:
            if rf[a] != rf[b]:
                fixed.add((a, b))

        # Order an AMO before a later load of its hart that reads its write
        for r, w in rf.items():
            if w < init_base and self.events[w].kind == "amo" and hart_of[w] == hart_of[r] and w < r:
                fixed.add((w, r))
        po_loc = self._po_loc()
        rf_edges = {(w, r) for r, w in rf.items()}
        rfe = {(w, r) for w, r in rf_edges if hart_of.get(w) != hart_of[r]}
        orders = self._coherence_orders()
        count = 0
        for choice in _product([options for _, options in orders]):
            count += 1
            if count > limit:
                raise ValueError("too many coherence orders to check")
            co = set()
            atomic = True
            for (address, _), chain in zip(orders, choice):
                full = [init_node[address]] + list(chain)
                for k, node in enumerate(full):
                    for later in full[k + 1:]:
                        co.add((node, later))
                    if k and self.events[node].kind == "amo" and rf[node] != full[k - 1]:
                        atomic = False
            if not atomic:
                continue
            fr = {(r, b) for r, w in rf.items() for a, b in co if a == w and b != r}
            if _cyclic(co | rf_edges | fr | po_loc):
                continue
            if _cyclic(co | rfe | fr | fixed):
                continue
            return None
        return "no RVWMO execution gives these values"


def _merges(chains):
    chains = [c for c in chains if c]
    if not chains:
        yield []
        return
    for k, chain in enumerate(chains):
        rest = chains[:k] + [chain[1:]] + chains[k + 1:]
        for tail in _merges(rest):
            yield [chain[0]] + tail


def _product(lists):
    if not lists:
        yield []
        return
    for head in lists[0]:
        for tail in _product(lists[1:]):
            yield [head] + tail


def _cyclic(edges):
    graph = {}
    for a, b in edges:
        graph.setdefault(a, []).append(b)
    state = {}
    for start in graph:
        if state.get(start):
            continue
        stack = [(start, iter(graph.get(start, ())))]
        state[start] = 1
        while stack:
            node, children = stack[-1]
            for child in children:
                mark = state.get(child)
                if mark == 1:
                    return True
                if mark is None:
                    state[child] = 1
                    stack.append((child, iter(graph.get(child, ()))))
                    break
            else:
                state[node] = 2
                stack.pop()
    return False


# Load-address predictor, stepped once per cycle with the port events of that cycle

LAP_SETS = 8
LAP_SLOTS = 4
LAP_INIT = 0
LAP_TRANSIENT = 1
LAP_STEADY = 2
LAP_STRIDE_BITS = 16


@dataclass
class LapEntry:
    valid: bool = False
    tag: int = 0
    last: int = 0
    stride: int = 0
    state: int = LAP_INIT
    spec: int = 0
    synced: bool = False
    pending: bool = False
    youngest: object = None


@dataclass(eq=False)
class LapRecord:
    lq: int
    tid: int
    seq: int
    size: int
    entry: int
    tag: int
    trainable: bool = True
    tracked: bool = False
    predicted: int = None
    next: object = None
    marked: bool = False
    prediction: int = None
    arrive: int = None
    issue: int = None
    address: int = None


def lap_set(pc):
    return ((pc >> 1) & 7) ^ ((pc >> 4) & 7)


def lap_tag(pc):
    return (pc >> 4) & 0xFFF


def fits_stride(value):
    return -(1 << (LAP_STRIDE_BITS - 1)) <= value < (1 << (LAP_STRIDE_BITS - 1))


class ContextSlots:
    """Per-thread map of (privilege, ASID) to one of four slots. A new context takes the lowest slot unused
    since reset, or else the least recently selected one, whose partitions are flushed first."""

    def __init__(self, threads):
        self.slots = [[None] * LAP_SLOTS for _ in range(threads)]
        self.order = [list(range(LAP_SLOTS)) for _ in range(threads)]
        self.current = [None] * threads

    def select(self, tid, priv, asid):
        """Make (priv, asid) current; return (slot, flushed) with flushed True for a newly taken slot."""
        key = (priv, asid)
        flushed = False
        if key in self.slots[tid]:
            slot = self.slots[tid].index(key)
        elif None in self.slots[tid]:
            slot = self.slots[tid].index(None)
            self.slots[tid][slot] = key
        else:
            slot = self.order[tid][0]
            self.slots[tid][slot] = key
            flushed = True
        self.order[tid].remove(slot)
        self.order[tid].append(slot)
        self.current[tid] = slot
        return slot, flushed

    def reset(self):
        for tid in range(len(self.slots)):
            self.slots[tid] = [None] * LAP_SLOTS
            self.order[tid] = list(range(LAP_SLOTS))
            self.current[tid] = None


class LapModel:
    """Stride predictor with a speculative next address per entry, repaired after flushes."""

    def __init__(self, threads=2):
        self.threads = threads
        self.entries = [LapEntry() for _ in range(64)]
        self.records = {}
        self.trainings = []
        self.training_now = []
        self.verifications = []
        self.counts = dict(dispatched=0, predicted=0, mismatched=0, repaired=0)

    def reset(self):
        self.__init__(self.threads)

    @staticmethod
    def entry_number(tid, slot, pc):
        return 32 * tid + 8 * slot + lap_set(pc)

    def _instances(self, number):
        """Records of an entry: those in the LQ and those committed and waiting to train."""
        waiting = self.training_now + self.trainings
        return [r for r in list(self.records.values()) + waiting if r.entry == number]

    def _untrack(self, number, keep=None):
        for record in self._instances(number):
            if record is not keep:
                record.tracked = False

    def step(self, now, dispatches=(), commits=(), issues=(), flushes=(), partition_flushes=()):
        """Apply the port events of one cycle.

        dispatches: (lq, tid, seq, pc, size, slot) in slot order; commits: (lq, address) in slot
        order, which train in the next cycle; issues: (lq, address), compared in the next cycle;
        flushes: (tid, seq); partition_flushes: (tid, slot).
        """
        start = [LapEntry(**vars(e)) for e in self.entries]
        marked_at_start = {r.tid for r in self.records.values() if r.marked}
        trainings, self.trainings = self.trainings, []
        self.training_now = trainings
        verifications, self.verifications = self.verifications, []

        # Find the entries that a training of this cycle allocates, restrides or corrects
        conflict = {32 * t + 8 * s + k for t, s in partition_flushes for k in range(LAP_SETS)}
        conflict |= {n for n, e in enumerate(start) if e.pending}
        scratch = [LapEntry(**vars(e)) for e in start]
        corrected = set()
        for record in trainings:
            if record.trainable:
                conflict |= self._train(scratch, record, marked_at_start, dry=True, corrected=corrected)
        flushed = set(partition_flushes)
        advances = {}

        # Dispatches, slot 0 first, read the entry as it stood at the start of the cycle
        cancels = []
        for lq, tid, seq, pc, size, slot in dispatches:
            number = self.entry_number(tid, slot, pc)
            record = LapRecord(lq, tid, seq, size, number, lap_tag(pc))
            self.records[lq] = record
            self.counts["dispatched"] += 1
            before = start[number]
            if not (before.valid and before.tag == record.tag):
                continue
            if before.pending:
                cancels.append(number)
            if number in corrected and (tid, slot) not in flushed:
                advances[number] = advances.get(number, 0) + before.stride
            if number in conflict:
                continue
            entry = self.entries[number]
            record.tracked = True
            record.predicted = entry.spec
            entry.spec = (entry.spec + entry.stride) & MASK64
            if entry.youngest is not None:
                entry.youngest.next = record
            entry.youngest = record
            if before.state == LAP_STEADY and before.synced:
                record.prediction = record.predicted
                record.arrive = now + 1
                self.counts["predicted"] += 1

        for record in trainings:
            if record.trainable:
                self._train(self.entries, record, marked_at_start, dry=False)

        # A dispatch that met a correction is not tracked but still moves the corrected address on
        for number, stride in advances.items():
            self.entries[number].spec = (self.entries[number].spec + stride) & MASK64

        # Compare last cycle's issued addresses with the predictions
        for record in verifications:
            if self.records.get(record.lq) is not record or record.address == record.prediction:
                continue
            self.counts["mismatched"] += 1
            if record.tracked:
                self.entries[record.entry].state = LAP_INIT

        # Repair one marked record, the lowest LQ index first
        marked = sorted(lq for lq, r in self.records.items() if r.marked)
        if marked:
            record = self.records[marked[0]]
            record.marked = False
            record.next = None
            entry = self.entries[record.entry]
            if record.tracked and entry.pending:
                entry.spec = (record.predicted + entry.stride) & MASK64
                entry.synced = True
                entry.pending = False
                entry.youngest = record
                self.counts["repaired"] += 1

        # A dispatch to a pending entry cancels its repair
        for number in cancels:
            entry = self.entries[number]
            entry.pending = False
            entry.synced = False
            self._untrack(number)

        # End the repairs of a thread that started the cycle with no marked record
        for tid in range(self.threads):
            if tid in marked_at_start:
                continue
            for number in range(32 * tid, 32 * tid + 32):
                if start[number].pending:
                    self.entries[number].pending = False
                    self.entries[number].synced = False

        for tid, seq in flushes:
            self._flush(tid, seq)
        for tid, slot in partition_flushes:
            for k in range(LAP_SETS):
                number = 32 * tid + 8 * slot + k
                self.entries[number].valid = False
                for record in self._instances(number):
                    record.trainable = False
                    record.tracked = False

        # Queue this cycle's commits and issues for the next cycle
        for lq, address in commits:
            record = self.records.pop(lq, None)
            if record is not None:
                record.marked = False
                record.address = address & MASK64
                self.trainings.append(record)
        for lq, address in issues:
            record = self.records.get(lq)
            if record is None:
                continue
            record.issue = now
            record.address = address & MASK64
            if record.prediction is not None and record.arrive < now:
                self.verifications.append(record)

    def _train(self, table, record, marked_at_start, dry, corrected=None):
        """Apply one training to table; return the entry numbers it allocates, restrides or corrects, and
        add the corrected ones to corrected."""
        number = record.entry
        entry = table[number]
        address = record.address
        if not entry.valid or entry.tag != record.tag:
            table[number] = LapEntry(valid=True, tag=record.tag, last=address, spec=address)
            if not dry:
                self._untrack(number)
            return {number}
        changed = set()
        delta = ((address - entry.last + (1 << 63)) & MASK64) - (1 << 63)
        entry.last = address
        if fits_stride(delta) and delta == entry.stride:
            entry.state = min(entry.state + 1, LAP_STEADY)
            if record.tracked and record.tid not in marked_at_start:
                entry.synced = True
                if address != record.predicted:
                    entry.spec = (entry.spec + address - record.predicted) & MASK64
                    changed.add(number)
                    if corrected is not None:
                        corrected.add(number)
                    if not dry:
                        self._untrack(number, keep=record)
                        entry.youngest = None
        else:
            entry.stride = delta if fits_stride(delta) else 0
            entry.state = LAP_INIT
            entry.synced = False
            entry.pending = False
            changed.add(number)
            if not dry:
                self._untrack(number, keep=record)
                entry.youngest = None
        if not dry and entry.youngest is record:
            entry.youngest = None
        return changed

    def _flush(self, tid, seq):
        removed = [r for r in self.records.values() if r.tid == tid and r.seq >= seq]
        for number in range(32 * tid, 32 * tid + 32):
            entry = self.entries[number]
            if entry.youngest is None or not any(entry.youngest is r for r in removed):
                continue
            entry.youngest = None
            if entry.synced:
                entry.pending = True
                entry.synced = False
            else:
                for record in self._instances(number):
                    if not any(record is r for r in removed):
                        record.tracked = False
        for record in self.records.values():
            if record.tracked and record.next is not None and any(record.next is r for r in removed):
                if not any(record is r for r in removed):
                    record.marked = True
        for record in removed:
            del self.records[record.lq]

    def armed(self, record):
        """A prediction is armed for a launch when it arrives before the issue and stays in one word."""
        if record.prediction is None:
            return False
        if (record.prediction & 7) + record.size > 8:
            return False
        return record.issue is None or record.issue > record.arrive
