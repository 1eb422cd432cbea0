"""Cycle model of the load-address predictor, written from the interface guide."""

MASK64 = (1 << 64) - 1
INIT, TRANSIENT, STEADY = 0, 1, 2
STRIDE_BITS = 16
SETS = 32
SLOTS = 4
ENTRIES_PER_THREAD = SETS * SLOTS
PICKS = 2


def lap_set(pc):
    return ((pc >> 1) & 31) ^ ((pc >> 6) & 31)


def lap_tag(pc):
    return (pc >> 6) & 0xFFF


def entry_number(tid, slot, pc):
    return ENTRIES_PER_THREAD * tid + SETS * slot + lap_set(pc)


def partition_of(number):
    return number // SETS


def fits_stride(value):
    return -(1 << (STRIDE_BITS - 1)) <= value < (1 << (STRIDE_BITS - 1))


def signed64(value):
    value &= MASK64
    return value - (1 << 64) if value >> 63 else value


class LapEntry:
    def __init__(self):
        self.valid = False
        self.tag = 0
        self.last = 0
        self.stride = 0
        self.state = INIT
        self.synced = False
        self.count = 0


class LapRecord:
    def __init__(self, lq, tid, seq, size, entry, tag):
        self.lq = lq
        self.tid = tid
        self.seq = seq
        self.size = size
        self.entry = entry
        self.tag = tag
        self.trainable = True
        self.counted = False
        self.recount = False
        self.prediction = None
        self.arrive = None
        self.issue = None
        self.address = None


class LapModel:
    """Stride table with an in-flight count per entry, recounted after every flush."""

    def __init__(self, threads=2):
        self.threads = threads
        self.entries = [LapEntry() for _ in range(ENTRIES_PER_THREAD * 2)]
        self.records = {}
        self.lookups = []
        self.trainings = []
        self.verifications = []
        self.counts = dict(dispatched=0, predicted=0, mismatched=0, repaired=0)

    def reset(self):
        self.__init__(self.threads)

    def armed(self, record):
        """A prediction is armed for a launch when it arrives before the issue and stays in one word."""
        if record.prediction is None:
            return False
        if (record.prediction & 7) + record.size > 8:
            return False
        return record.issue is None or record.issue > record.arrive

    def step(self, now, dispatches=(), commits=(), issues=(), flushes=(), partition_flushes=(),
             mismatches=None, ctx_ready=None):
        """Apply the port events of one cycle and return the lookups that reach the outputs after it.

        dispatches: (lq, tid, seq, pc, size, slot) in slot order; commits: (lq, address) in slot order;
        issues: (lq, address); flushes: (tid, seq), removing that op and younger ones; partition_flushes:
        (tid, slot). mismatches: LQ indices reported by address verification in this cycle, or None to
        derive them from the issues of the previous cycle. ctx_ready: per thread, low while the thread's
        current slot waits for its flush. Each result is (counted, predicted, lq, address).
        """
        ready = ctx_ready if ctx_ready is not None else [True] * self.threads
        issued = {lq for lq, _ in issues}
        flushed_parts = set(partition_flushes)
        start = {n: (e.valid, e.tag, e.last, e.stride, e.state, e.synced, e.count)
                 for n, e in enumerate(self.entries)}
        counted_at_start = {lq for lq, r in self.records.items() if r.counted}
        repairing = {r.tid for r in self.records.values() if r.recount}
        killed = set()
        for tid, seq in flushes:
            killed |= {lq for lq, r in self.records.items() if r.tid == tid and r.seq >= seq}

        # Look up last cycle's dispatches in the table as it stands at the start of this cycle
        outputs = []
        counted_now = []
        for k, (record, ctx_ok, step, issued_early) in enumerate(self.lookups):
            valid, tag, last, stride, state, synced, count = start[record.entry]
            counted = (ctx_ok and valid and tag == record.tag and record.lq not in killed
                       and (record.tid, (record.entry % ENTRIES_PER_THREAD) // SETS) not in flushed_parts)
            predicted = (counted and state == STEADY and synced and record.tid not in repairing
                         and not issued_early and record.lq not in issued)
            multiple = count + 1 + (1 if k == 1 and step else 0)
            address = (last + stride * multiple) & MASK64
            if predicted:
                record.prediction = address
                record.arrive = now + 1
                self.counts["predicted"] += 1
            if counted:
                counted_now.append(record)
            outputs.append((counted, predicted, record.lq, address))
        while len(outputs) < 2:
            outputs.append((False, False, 0, 0))

        # Count the two lowest records waiting for a recount
        waiting = sorted(lq for lq, r in self.records.items() if r.recount)
        for lq in waiting[:PICKS]:
            record = self.records[lq]
            record.recount = False
            record.counted = True
            self.entries[record.entry].count += 1

        # Train in commit order
        trainings, self.trainings = self.trainings, []
        for index, item in enumerate(trainings):
            self._train(item, trainings[index + 1:])

        # Count the looked-up dispatches after the trainings
        for record in counted_now:
            record.counted = True
            self.entries[record.entry].count += 1

        # Send mispredicted entries back to init
        if mismatches is None:
            mismatches = []
            for record, address in self.verifications:
                if self.records.get(record.lq) is record and address != record.prediction:
                    self.counts["mismatched"] += 1
                    mismatches.append(record.lq)
        self.verifications = []
        for lq in mismatches:
            record = self.records.get(lq)
            if record is not None and lq in counted_at_start:
                self.entries[record.entry].state = INIT

        # Flush: recount the survivors of the thread
        for tid, _ in flushes:
            survivors = False
            for lq, record in self.records.items():
                if record.tid == tid and lq not in killed and (record.counted or record.recount):
                    record.counted = False
                    record.recount = True
                    survivors = True
            for number in range(ENTRIES_PER_THREAD * tid, ENTRIES_PER_THREAD * (tid + 1)):
                self.entries[number].count = 0
            if survivors:
                self.counts["repaired"] += 1

        # Clear flushed partitions
        for tid, slot in flushed_parts:
            part = tid * SLOTS + slot
            for number in range(SETS * part, SETS * (part + 1)):
                self.entries[number].valid = False
                self.entries[number].count = 0
            for record in self.records.values():
                if partition_of(record.entry) == part:
                    record.trainable = False
                    record.counted = False
                    record.recount = False

        # Capture commits for training, then release committed and removed records
        for lq, address in commits:
            record = self.records.pop(lq, None)
            if record is not None and record.trainable:
                record.recount = False
                self.trainings.append(dict(entry=record.entry, tag=record.tag, counted=record.counted,
                                           address=address & MASK64))
        for lq in killed:
            self.records.pop(lq, None)

        # Write this cycle's dispatches
        self.lookups = []
        previous = None
        for lq, tid, seq, pc, size, slot in dispatches:
            number = entry_number(tid, slot, pc)
            record = LapRecord(lq, tid, seq, size, number, lap_tag(pc))
            self.counts["dispatched"] += 1
            if (tid, slot) in flushed_parts:
                record.trainable = False
            self.records[lq] = record
            step = previous is not None and previous.entry == number and previous.tag == record.tag
            ctx_ok = ready[tid] and (tid, slot) not in flushed_parts
            self.lookups.append((record, ctx_ok, step, lq in issued))
            previous = record

        # Queue the compare of issued addresses with the predictions
        for lq, address in issues:
            record = self.records.get(lq)
            if record is None:
                continue
            record.issue = now
            record.address = address & MASK64
            if record.prediction is not None and record.arrive < now:
                self.verifications.append((record, address & MASK64))
        return outputs

    def _train(self, item, younger):
        number = item["entry"]
        entry = self.entries[number]
        address = item["address"]
        clear = False
        if not entry.valid or entry.tag != item["tag"]:
            entry.valid, entry.tag, entry.stride, entry.state = True, item["tag"], 0, INIT
            clear = True
        else:
            delta = signed64(address - entry.last)
            if fits_stride(delta) and delta == entry.stride:
                entry.state = TRANSIENT if entry.state == INIT else STEADY
                if item["counted"]:
                    entry.synced = True
                    entry.count -= 1
            else:
                entry.stride = delta if fits_stride(delta) else 0
                entry.state = INIT
                clear = True
        entry.last = address
        if clear:
            entry.synced = False
            entry.count = 0
            for record in self.records.values():
                if record.entry == number:
                    record.counted = False
                    record.recount = False
            for other in younger:
                if other["entry"] == number:
                    other["counted"] = False
