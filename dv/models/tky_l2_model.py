# L2 and second-requester model

import random
from dataclasses import dataclass, field

from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from tky_ref_model import initial_byte

LINE_BYTES = 64
BEAT_BYTES = 32
REQ_READ_SHARED = 0
REQ_READ_UNIQUE = 1
REQ_UPGRADE = 2
REQ_WRITEBACK = 3
RSP_DATA = 0
RSP_UPG_ACK = 1
RSP_WB_ACK = 2
SNP_SHARED = 0
SNP_INVAL = 1
SRSP_ACK = 0
SRSP_DATA = 1
MESI_I = 0
MESI_S = 1
MESI_E = 2
MESI_M = 3
REQ_NAMES = {0: "ReadShared", 1: "ReadUnique", 2: "Upgrade", 3: "WriteBack"}


def beat_to_bytes(value):
    return [(value >> (8 * i)) & 0xFF for i in range(BEAT_BYTES)]


def bytes_to_beat(data):
    value = 0
    for i, byte in enumerate(data):
        value |= byte << (8 * i)
    return value


@dataclass
class L2Config:
    seed: int = 1
    latency: tuple = (4, 16)
    req_ready: float = 1.0
    srsp_ready: float = 1.0
    gack_ready: float = 1.0
    rsp_gap: float = 0.0
    snp_gap: float = 0.0
    snoop_rate: float = 0.0
    snoop_lines: list = field(default_factory=list)
    ext_write: str = "same"
    ext_new_lines: set = field(default_factory=set)
    ext_read_share: float = 0.5
    error_lines: set = field(default_factory=set)
    error_rate: float = 0.0
    grant_exclusive: float = 0.5
    rsp_accept_bound: int = 8
    gack_bound: int = 64
    hold_lines: set = field(default_factory=set)
    max_snoops: int = 4
    wb_ack_delay: int = 0


@dataclass
class Response:
    op: int
    ident: int
    line: int
    due: int
    state: int = MESI_I
    error: bool = False
    beats: list = field(default_factory=list)


class L2Model:
    """Private L2 with a second requester, driving the L1's five L2 channels."""

    def __init__(self, dut, cfg=None, initial=initial_byte, prefix="", clk=None, rst_n=None,
                 cycle=None, log=None):
        self.dut = dut
        self.cfg = cfg or L2Config()
        self.rng = random.Random(self.cfg.seed)
        self.initial = initial
        self.prefix = prefix
        self.clk = clk if clk is not None else dut.clk
        self.rst_n = rst_n if rst_n is not None else dut.rst_n
        self.own_cycle = 0
        self.cycle = cycle or (lambda: self.own_cycle)
        self.log = log or dut._log
        self.lines = {}
        self.writes = []
        self.on_write = None
        self.errors = []
        self.stats = dict(reads=0, upgrades=0, writebacks=0, stale_writebacks=0, snoops=0,
                          gacks=0, errors_injected=0, ext_writes=0)
        self.released = set()
        self.after_reset = []
        self._reset_state()

    # Signal access

    def _sig(self, name):
        return getattr(self.dut, self.prefix + name)

    def _get(self, name):
        return int(self._sig(name).value)

    def _set(self, name, value):
        self._sig(name).value = value

    # Memory image

    def read_line(self, line):
        data = self.lines.get(line)
        if data is None:
            return bytes(self.initial(line * LINE_BYTES + i) for i in range(LINE_BYTES))
        return bytes(data)

    def write_line(self, line, data):
        self.lines[line] = bytearray(data)

    def read_bytes(self, pa, nbytes):
        return bytes(self.read_line((pa + i) // LINE_BYTES)[(pa + i) % LINE_BYTES] for i in range(nbytes))

    def read_byte(self, pa):
        return self.read_line(pa // LINE_BYTES)[pa % LINE_BYTES]

    def _image_write(self, line, data, source):
        self.lines[line] = bytearray(data)
        self.writes.append((self.cycle(), line, bytes(data), source))
        if self.on_write is not None:
            self.on_write(line, bytes(data), source)

    def _error(self, text):
        message = f"L2 protocol cycle {self.cycle()}: {text}"
        self.errors.append(message)
        self.log.error(message)

    def check(self):
        if self.errors:
            raise AssertionError(self.errors[0])

    # State

    def _reset_state(self):
        self.directory = {}
        self.pending = {}
        self.grants = {}
        self.locked = set()
        self.wb_pending = {}
        self.responses = []
        self.rsp_current = None
        self.rsp_beat = 0
        self.rsp_wait = 0
        self.snoop_queue = []
        self.snoop_offer = None
        self.snoops_out = []
        self.srsp_beats = []
        self.snoop_data_seen = set()
        self.snoop_sent = {}
        self.wb_accepted = {}
        self.wb_first = None
        self.req_hold = None
        self.srsp_hold = None
        self.gack_hold = None
        self.wb_gap_check = False

    def idle(self):
        return not (self.pending or self.grants or self.wb_pending or self.responses
                    or self.rsp_current or self.snoop_queue or self.snoop_offer
                    or self.snoops_out or self.wb_first)

    def release(self, line):
        self.released.add(line)

    def release_all(self):
        self.cfg.hold_lines = set()

    def start(self):
        import cocotb
        return cocotb.start_soon(self._run())

    # Main loop

    async def _run(self):
        while True:
            await FallingEdge(self.clk)
            self.own_cycle += 1
            if not int(self.rst_n.value):
                self._reset_state()
                self._drive_idle()
                continue
            if self.after_reset:
                self.snoop_queue.extend(self.after_reset)
                self.after_reset = []
            self._drive()
            await ReadOnly()
            self._sample()

    def _drive_idle(self):
        for name in ("m_l2_req_ready", "s_l2_rsp_valid", "s_l2_snp_valid", "m_l2_srsp_ready",
                     "m_l2_gack_ready", "s_l2_rsp_last", "s_l2_rsp_error"):
            self._set(name, 0)

    def _drive(self):
        cfg = self.cfg
        now = self.cycle()
        self._set("m_l2_req_ready", int(self.rng.random() < cfg.req_ready))
        self._set("m_l2_srsp_ready", int(self.rng.random() < cfg.srsp_ready))
        self._set("m_l2_gack_ready", int(self.rng.random() < cfg.gack_ready))
        self._order_reads(now)
        self._second_requester()

        # Offer a response beat
        if self.rsp_current is None:
            ready = [r for r in self.responses if r.due <= now]
            if ready and self.rng.random() >= cfg.rsp_gap:
                self.rsp_current = self.rng.choice(ready)
                self.responses.remove(self.rsp_current)
                self.rsp_beat = 0
        rsp = self.rsp_current
        if rsp is None:
            self._set("s_l2_rsp_valid", 0)
        else:
            self._set("s_l2_rsp_valid", 1)
            self._set("s_l2_rsp_op", rsp.op)
            self._set("s_l2_rsp_id", rsp.ident)
            self._set("s_l2_rsp_state", rsp.state)
            self._set("s_l2_rsp_error", int(rsp.error))
            beat = rsp.beats[self.rsp_beat] if rsp.beats else 0
            self._set("s_l2_rsp_data", beat)
            self._set("s_l2_rsp_last", int(self.rsp_beat == max(len(rsp.beats), 1) - 1))

        # Offer a snoop
        if self.snoop_offer is None and self.snoop_queue and self.rng.random() >= cfg.snp_gap:
            for entry in self.snoop_queue:
                line = entry[1]
                if line not in self.locked and all(s[1] != line for s in self.snoops_out):
                    self.snoop_offer = entry
                    self.snoop_queue.remove(entry)
                    break
        if self.snoop_offer is None:
            self._set("s_l2_snp_valid", 0)
        else:
            self._set("s_l2_snp_valid", 1)
            self._set("s_l2_snp_op", self.snoop_offer[0])
            self._set("s_l2_snp_addr", self.snoop_offer[1])

    def snoop_open(self, line):
        """A snoop of line is queued, offered or waiting for its answer."""
        return self._busy_snoop(line)

    def _busy_snoop(self, line):
        if self.snoop_offer is not None and self.snoop_offer[1] == line:
            return True
        if any(s[1] == line for s in self.snoops_out):
            return True
        return any(s[1] == line for s in self.snoop_queue)

    def _order_reads(self, now):
        """Turn due reads into responses; this is the L2's ordering point for the line."""
        for ident, request in list(self.pending.items()):
            op, line, due = request
            if due > now or self._busy_snoop(line):
                continue
            if line in self.cfg.hold_lines and line not in self.released:
                continue
            del self.pending[ident]
            error = line in self.cfg.error_lines or self.rng.random() < self.cfg.error_rate
            if op == REQ_UPGRADE and self.directory.get(line, MESI_I) == MESI_S and not error:
                self.responses.append(Response(RSP_UPG_ACK, ident, line, now, MESI_M))
                self.directory[line] = MESI_M
            else:
                if op == REQ_READ_SHARED:
                    state = MESI_E if self.rng.random() < self.cfg.grant_exclusive else MESI_S
                    if line in self.cfg.snoop_lines:
                        state = MESI_S if self.rng.random() < 0.5 else state
                else:
                    state = MESI_M if self.rng.random() < 0.7 else MESI_E
                data = self.read_line(line)
                beats = [bytes_to_beat(data[:BEAT_BYTES]), bytes_to_beat(data[BEAT_BYTES:])]
                if error:
                    self.stats["errors_injected"] += 1
                    beats = [self.rng.getrandbits(256), self.rng.getrandbits(256)]
                    if self.directory.get(line, MESI_I) != MESI_S:
                        self.directory.pop(line, None)
                else:
                    self.directory[line] = state
                self.responses.append(Response(RSP_DATA, ident, line, now, state, error, beats))
            self.locked.add(line)
            self.grants[ident] = [line, None]

    def _second_requester(self):
        cfg = self.cfg
        if cfg.snoop_rate <= 0 or self.rng.random() >= cfg.snoop_rate:
            return
        if len(self.snoops_out) + len(self.snoop_queue) >= cfg.max_snoops:
            return
        candidates = list(cfg.snoop_lines) or [ln for ln, st in self.directory.items() if st != MESI_I]
        if not candidates:
            return
        line = self.rng.choice(candidates)
        if line in self.locked or self._busy_snoop(line):
            return
        is_read = self.rng.random() < cfg.ext_read_share
        state = self.directory.get(line, MESI_I)
        self.stats["snoops"] += 1
        if is_read:
            if state in (MESI_E, MESI_M):
                self.snoop_queue.append((SNP_SHARED, line, False))
        elif state != MESI_I:
            self.snoop_queue.append((SNP_INVAL, line, True))
        else:
            self._ext_write(line)

    def _ext_write(self, line, patch=None):
        data = bytearray(self.read_line(line))
        if isinstance(patch, dict):
            for index, byte in patch.items():
                data[index] = byte
        elif callable(patch):
            patch(data)
        elif self.cfg.ext_write == "new" or line in self.cfg.ext_new_lines:
            index = self.rng.randrange(LINE_BYTES)
            data[index] = (data[index] + 1 + self.rng.randrange(255)) & 0xFF
        self.stats["ext_writes"] += 1
        self._image_write(line, data, "ext")

    def ext_store(self, line, patch):
        """Have the second requester write the bytes of patch (offset -> byte) into a line.

        The write goes through a SnoopInvalidate when the L1 may hold the line, else straight
        into the image, and either way it is logged with source "ext".
        """
        if self.directory.get(line, MESI_I) == MESI_I and line not in self.locked and not self._busy_snoop(line):
            self._ext_write(line, dict(patch))
        else:
            self.snoop_queue.append((SNP_INVAL, line, dict(patch)))

    def ext_update(self, line, update):
        """Have the second requester read and write a line in one step, like an AMO at the L2.

        update(data) changes the bytearray in place when the write is performed, after any
        snoop that takes the line from the L1 has been answered.
        """
        if self.directory.get(line, MESI_I) == MESI_I and line not in self.locked and not self._busy_snoop(line):
            self._ext_write(line, update)
        else:
            self.snoop_queue.append((SNP_INVAL, line, update))

    async def flush_l1(self, timeout=5000):
        """Invalidate every line the L1 may hold and wait until the L2 is idle."""
        for line, state in list(self.directory.items()):
            if state != MESI_I and not self._busy_snoop(line):
                self.snoop_queue.append((SNP_INVAL, line, False))
        for _ in range(timeout):
            await RisingEdge(self.clk)
            if self.idle() and all(st == MESI_I for st in self.directory.values()):
                return
            for line, state in list(self.directory.items()):
                if state != MESI_I and not self._busy_snoop(line) and line not in self.locked:
                    self.snoop_queue.append((SNP_INVAL, line, False))
        raise AssertionError("L2 model: flush of the L1 did not finish")

    # Sampling

    def _hold_check(self, name, valid, payload, hold, ready):
        if hold is not None and (not valid or payload != hold):
            self._error(f"{name} dropped or changed before its transfer")
        return payload if valid and not ready else None

    def _sample(self):
        now = self.cycle()
        self._sample_gack(now)
        self._sample_response(now)
        self._sample_request(now)
        self._sample_snoop(now)
        self._sample_snoop_response(now)
        for ident, grant in self.grants.items():
            if grant[1] is not None and now - grant[1] == self.cfg.gack_bound:
                self._error(f"no grant ack for id {ident} line {grant[0]:#x} within {self.cfg.gack_bound} cycles")

    def _sample_request(self, now):
        valid = self._get("m_l2_req_valid")
        ready = self._get("m_l2_req_ready")
        payload = None
        if valid:
            payload = (self._get("m_l2_req_op"), self._get("m_l2_req_id"), self._get("m_l2_req_addr"),
                       self._get("m_l2_req_last"), self._get("m_l2_req_data"))
        self.req_hold = self._hold_check("request", valid, payload, self.req_hold, ready)
        if self.wb_first is not None and not valid:
            self._error("WriteBack beats not back to back")
        if not (valid and ready):
            return
        op, ident, line, last, data = payload
        if self.wb_first is not None:
            first_op, first_id, first_line, first_data = self.wb_first
            if (op, ident, line) != (first_op, first_id, first_line) or not last:
                self._error("second WriteBack beat has another header or no last")
            self.wb_first = None
            self._accept_writeback(first_id, first_line, first_data, data, now)
            return
        if op == REQ_WRITEBACK:
            if last:
                self._error("WriteBack first beat has last set")
            self.wb_first = (op, ident, line, data)
            return
        if not last:
            self._error(f"{REQ_NAMES[op]} without last")
        if any(r[1] == line for r in self.pending.values()) or any(
                g[0] == line and g[1] is None for g in self.grants.values()):
            self._error(f"second request for line {line:#x} while one is outstanding")
        if ident in self.pending or ident in self.grants:
            held = self.pending.get(ident) or self.grants.get(ident)
            self._error(f"request id {ident} reused before its grant ack ({held})")
        if line in self.wb_pending.values():
            self._error(f"{REQ_NAMES[op]} for line {line:#x} while its WriteBack is outstanding")
        if op == REQ_UPGRADE:
            self.stats["upgrades"] += 1

            # Allow an Upgrade while a snoop of the line is answered, because the L1 has already
            # given up ownership when it sends the last beat of its answer
            answering = any(snoop[1] == line for snoop in self.snoops_out)
            if self.directory.get(line, MESI_I) in (MESI_E, MESI_M) and not answering:
                self._error(f"Upgrade for line {line:#x} already owned")
        else:
            self.stats["reads"] += 1
        low, high = self.cfg.latency
        self.pending[ident] = (op, line, now + self.rng.randint(low, high))

    def _accept_writeback(self, ident, line, beat0, beat1, now):
        self.stats["writebacks"] += 1
        if ident in self.wb_pending:
            self._error(f"WriteBack id {ident} reused before its ack")
        self.wb_pending[ident] = line
        data = beat_to_bytes(beat0) + beat_to_bytes(beat1)
        if self.directory.get(line, MESI_I) in (MESI_E, MESI_M):
            self.directory.pop(line, None)
            self.wb_accepted[line] = now
            self._image_write(line, data, "wb")
        else:
            self.stats["stale_writebacks"] += 1
            if line not in self.snoop_data_seen:
                self._error(f"WriteBack of line {line:#x} that the L1 does not own")
            elif bytes(data) != self.read_line(line) and self.cfg.ext_write == "same":
                self.log.warning(f"stale WriteBack of line {line:#x} differs from the snooped data")
            self.snoop_data_seen.discard(line)
        low, high = self.cfg.latency
        due = now + self.rng.randint(low, high) + self.cfg.wb_ack_delay
        self.responses.append(Response(RSP_WB_ACK, ident, line, due))

    def _sample_response(self, now):
        rsp = self.rsp_current
        if rsp is None:
            self.rsp_wait = 0
            return
        if not self._get("s_l2_rsp_ready"):
            self.rsp_wait += 1
            if self.rsp_wait == self.cfg.rsp_accept_bound + 1:
                self._error(f"response waited more than {self.cfg.rsp_accept_bound} cycles for ready")
            return
        self.rsp_wait = 0
        self.rsp_beat += 1
        if self.rsp_beat < max(len(rsp.beats), 1):
            return
        self.rsp_current = None
        if rsp.op == RSP_WB_ACK:
            self.wb_pending.pop(rsp.ident, None)
        else:
            self.grants[rsp.ident][1] = now

    def _sample_snoop(self, now):
        if self.snoop_offer is not None and self._get("s_l2_snp_ready"):
            self.snoops_out.append(self.snoop_offer)
            self.snoop_sent[self.snoop_offer[1]] = now
            self.snoop_offer = None

    def _sample_snoop_response(self, now):
        valid = self._get("m_l2_srsp_valid")
        ready = self._get("m_l2_srsp_ready")
        payload = None
        if valid:
            payload = (self._get("m_l2_srsp_op"), self._get("m_l2_srsp_state"), self._get("m_l2_srsp_addr"),
                       self._get("m_l2_srsp_last"), self._get("m_l2_srsp_data"))
        self.srsp_hold = self._hold_check("snoop response", valid, payload, self.srsp_hold, ready)
        if not (valid and ready):
            return
        op, prior, line, last, data = payload
        if not self.snoops_out:
            self._error("snoop response with no snoop outstanding")
            return
        snoop_op, snoop_line, ext_write = self.snoops_out[0]
        if line != snoop_line:
            self._error(f"snoop response for line {line:#x}, oldest snoop is {snoop_line:#x}")
        self.srsp_beats.append((op, prior, last, data))
        if op == SRSP_DATA and len(self.srsp_beats) == 1:
            if last:
                self._error("AckData with one beat")
                self.srsp_beats = []
            return
        if op == SRSP_ACK and not last:
            self._error("Ack without last")
        self.snoops_out.pop(0)
        beats = self.srsp_beats
        self.srsp_beats = []
        if beats[0][0] != op:
            self._error("snoop response beats disagree on op")
        state = self.directory.get(snoop_line, MESI_I)
        sent = self.snoop_sent.pop(snoop_line, now)

        # A WriteBack that reached the L2 while the snoop was on its way leaves the line in the
        # write-back buffer, which may answer with its data
        crossed = (snoop_line in self.wb_pending.values()
                   or self.wb_accepted.get(snoop_line, -1) >= sent - self.cfg.latency[1] - 2)
        if state == MESI_I and crossed:
            state = MESI_M
        allowed = {MESI_I, state} | ({MESI_M} if state == MESI_E else set())
        if prior not in allowed:
            self._error(f"snoop response prior state {prior} for line {snoop_line:#x}, directory {state}")
        if op == SRSP_DATA:
            if state not in (MESI_E, MESI_M):
                self._error(f"AckData for line {snoop_line:#x} the L1 does not own")
            data_bytes = beat_to_bytes(beats[0][3]) + beat_to_bytes(beats[1][3])
            self.snoop_data_seen.add(snoop_line)
            self._image_write(snoop_line, data_bytes, "snoop")
        elif prior == MESI_M:
            self._error(f"Ack without data for line {snoop_line:#x} held in M")
        if snoop_op == SNP_SHARED and prior != MESI_I:
            self.directory[snoop_line] = MESI_S
        else:
            self.directory.pop(snoop_line, None)
        if ext_write:
            self._ext_write(snoop_line, ext_write)

    def _sample_gack(self, now):
        valid = self._get("m_l2_gack_valid")
        ready = self._get("m_l2_gack_ready")
        payload = self._get("m_l2_gack_id") if valid else None
        self.gack_hold = self._hold_check("grant ack", valid, payload, self.gack_hold, ready)
        if not (valid and ready):
            return
        grant = self.grants.get(payload)
        if grant is None or grant[1] is None:
            self._error(f"grant ack for id {payload} with no grant delivered")
            return
        del self.grants[payload]
        self.locked.discard(grant[0])
        self.stats["gacks"] += 1

    def check_end(self):
        self.check()
        if not self.idle():
            raise AssertionError(
                f"L2 model not idle at end: pending {len(self.pending)} grants {len(self.grants)} "
                f"writebacks {len(self.wb_pending)} responses {len(self.responses)} snoops {len(self.snoops_out)}")
