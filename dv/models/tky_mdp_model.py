"""Memory dependence predictor rule model."""

from dataclasses import dataclass

THREADS = 2
SLOTS = 4
PARTITIONS = THREADS * SLOTS
PART_ENTRIES = 128
SETS_PER_PART = 32
DEFAULT_CLEAR_INTERVAL = 50000

# Prediction kinds
WAIT_NONE = "none"
WAIT_ALL = "all"
WAIT_SET = "set"

# Rules
RULE_TODAY = "today"
RULE_SPLIT = "split"
RULE_PERFECT = "perfect"

DISTANCE_UNKNOWN = 0


def pc_index(pc):
    """Entry inside a partition: PC bits 7:1 XOR PC bits 14:8."""
    return ((pc >> 1) ^ (pc >> 8)) & (PART_ENTRIES - 1)


def pc_tag(pc):
    """PC tag: bit 15 XOR bit 23 above PC bits 14:8 XOR bits 22:16."""
    return ((pc >> 15 ^ pc >> 23) & 1) << 7 | (pc >> 8 ^ pc >> 16) & 127


@dataclass(frozen=True)
class MdpConfig:
    """Rule and field widths. A width of zero leaves the field out: without a distance a load waits for its
    whole set, without a confidence it waits whenever its set entry is valid, and a sticky count of zero
    never sets the alias bit from the violation count. With relearn a known distance is overwritten by each
    later held instance, otherwise only the first held instance after a violation records it. With
    sticky_freeze a violation of a load whose alias bit is already set leaves its distance unknown until
    the clear. A violation is fresh when its instance was looked up with a valid own set entry in the
    entry's current one-bit epoch, which flips with the first violation of an interval and with every
    fresh one. With freeze_once only a fresh violation freezes the distance, so the instances of one
    burst that were already in flight do not. The defaults are the setting that the study keeps."""

    rule: str = RULE_SPLIT
    distance_bits: int = 3
    confidence_bits: int = 2
    confidence_step: int = 1
    threshold: int = 2
    sticky_count: int = 2
    sequence_bits: int = 6
    relearn: bool = False
    sticky_freeze: bool = True
    freeze_once: bool = True

    @classmethod
    def today(cls):
        return cls(rule=RULE_TODAY, distance_bits=0, confidence_bits=0, sticky_count=1)

    @classmethod
    def perfect(cls):
        """A load waits exactly for its truly aliasing older stores; only a timing model can apply it."""
        return cls(rule=RULE_PERFECT, distance_bits=0, confidence_bits=0, sticky_count=0)

    @property
    def confidence_top(self):
        return (1 << self.confidence_bits) - 1

    @property
    def distance_top(self):
        return (1 << self.distance_bits) - 1

    def label(self):
        if self.rule in (RULE_TODAY, RULE_PERFECT):
            return self.rule
        text = (f"d{self.distance_bits} c{self.confidence_bits} step{self.confidence_step} t{self.threshold} "
                f"s{self.sticky_count}")
        if self.sticky_freeze:
            text += " freeze" if self.freeze_once else " freeze-any"
        return text + (" relearn" if self.relearn else "")


@dataclass(frozen=True)
class StoreTag:
    """Store set and sequence number of a dispatched store, kept with its SQ entry."""

    partition: int
    set: int
    sequence: int


@dataclass(frozen=True)
class Prediction:
    """What a load waits for, and the entry that its later events update."""

    kind: str
    partition: int
    index: int
    tag: int
    set: int = None
    count: int = 0
    distance: int = DISTANCE_UNKNOWN
    sequence_bits: int = 6
    trained: bool = False
    epoch: int = 0

    def store_distance(self, store):
        """Distance back from the load to an older store of its set, taken modulo the sequence width."""
        return (self.count - store.sequence) % (1 << self.sequence_bits)

    def waits_for(self, store):
        """Whether the load waits for the address of an older store of its thread (store is its StoreTag or
        None)."""
        if self.kind == WAIT_ALL:
            return True
        if self.kind == WAIT_NONE or store is None:
            return False
        if store.partition != self.partition or store.set != self.set:
            return False
        if self.distance == DISTANCE_UNKNOWN:
            return True
        return self.store_distance(store) >= self.distance


class MdpModel:
    """Store-set and alias tables of every context partition with the split-wait rule or today's rule."""

    def __init__(self, config=None, threads=THREADS):
        self.config = config or MdpConfig()
        self.threads = threads
        self.clear_interval = DEFAULT_CLEAR_INTERVAL
        self.ssbd = 0
        self.timer = 0
        self.stats = dict(violations=0, merges=0, new_sets=0, learned=0, lowered=0, sticky=0, clears=0,
                          flushes=0, waits_all=0, waits_set=0, waits_none=0, waits_ssbd=0, dropped=0)
        self.reset()

    def reset(self):
        entries = PARTITIONS * PART_ENTRIES
        self.set_valid = [False] * entries
        self.set_number = [0] * entries
        self.set_tag = [0] * entries
        self.distance = [DISTANCE_UNKNOWN] * entries
        self.confidence = [0] * entries
        self.alias = [False] * entries
        self.alias_tag = [0] * entries
        self.shared = [False] * entries
        self.violation_count = [0] * entries
        self.epoch = [0] * entries
        self.next_set = [0] * PARTITIONS
        self.dispatch_count = [[0] * SETS_PER_PART for _ in range(THREADS)]
        self.raised = set()
        self.frozen = set()
        self.timer = 0

    # Addressing

    @staticmethod
    def partition(tid, slot=0):
        return tid * SLOTS + slot

    @staticmethod
    def entry(partition, pc):
        return partition * PART_ENTRIES + pc_index(pc)

    def _owns_set(self, entry, tag):
        return self.set_valid[entry] and self.set_tag[entry] == tag

    def _owns_alias(self, entry, tag):
        if not self.alias[entry]:
            return False
        return self.alias_tag[entry] == tag or (self.config.rule == RULE_TODAY and self.shared[entry])

    # Dispatch

    def store_dispatch(self, tid, pc, slot=0):
        """A store takes its set's sequence number and steps the count. Returns its StoreTag, or None when
        its entry holds no set for its PC."""
        part = self.partition(tid, slot)
        entry = self.entry(part, pc)
        if not self._owns_set(entry, pc_tag(pc)):
            return None
        number = self.set_number[entry]
        sequence = self.dispatch_count[tid][number]
        self.dispatch_count[tid][number] = (sequence + 1) % (1 << self.config.sequence_bits)
        return StoreTag(part, number, sequence)

    def load_dispatch(self, tid, pc, slot=0, priv=3):
        """The prediction of a load dispatched now."""
        cfg = self.config
        part = self.partition(tid, slot)
        entry = self.entry(part, pc)
        tag = pc_tag(pc)
        plain = dict(partition=part, index=entry, tag=tag, sequence_bits=cfg.sequence_bits)

        # Apply SSBD first
        if (self.ssbd >> (4 * tid + priv)) & 1:
            self.stats["waits_ssbd"] += 1
            return Prediction(WAIT_ALL, **plain)

        has_set = self._owns_set(entry, tag)
        alias = self._owns_alias(entry, tag)
        plain["trained"] = has_set
        plain["epoch"] = self.epoch[entry]
        if has_set:
            number = self.set_number[entry]
            count = self.dispatch_count[tid][number]
            if cfg.rule == RULE_TODAY:
                self.stats["waits_set"] += 1
                return Prediction(WAIT_SET, set=number, count=count, **plain)
            confident = cfg.confidence_bits == 0 or self.confidence[entry] >= cfg.threshold
            if confident or alias:
                self.stats["waits_set"] += 1
                distance = self.distance[entry] if cfg.distance_bits else DISTANCE_UNKNOWN
                return Prediction(WAIT_SET, set=number, count=count, distance=distance, **plain)
            self.stats["waits_none"] += 1
            return Prediction(WAIT_NONE, **plain)
        if alias:
            self.stats["waits_all"] += 1
            return Prediction(WAIT_ALL, **plain)
        self.stats["waits_none"] += 1
        return Prediction(WAIT_NONE, **plain)

    # Training

    def violation(self, tid, load_pc, store_pc, slot=0, prediction=None):
        """Merge the violating load and store into one set and train the load's distance, confidence and
        alias entry. Give the load's prediction where it is known, so that a violation of an instance
        that was already in flight at the last fresh training does not freeze the distance. Without it
        the violation counts as fresh."""
        cfg = self.config
        part = self.partition(tid, slot)
        load_entry = self.entry(part, load_pc)
        store_entry = self.entry(part, store_pc)
        load_tag = pc_tag(load_pc)
        store_tag = pc_tag(store_pc)
        self.stats["violations"] += 1

        # Pick the merged set
        load_owned = self._owns_set(load_entry, load_tag)
        store_owned = self._owns_set(store_entry, store_tag)
        if load_owned and store_owned:
            number = min(self.set_number[load_entry], self.set_number[store_entry])
            self.stats["merges"] += int(self.set_number[load_entry] != self.set_number[store_entry])
        elif load_owned:
            number = self.set_number[load_entry]
        elif store_owned:
            number = self.set_number[store_entry]
        else:
            number = self.next_set[part]
            self.next_set[part] = (number + 1) % SETS_PER_PART
            self.stats["new_sets"] += 1

        # Count violations of the load within the interval
        was_sticky = self._owns_alias(load_entry, load_tag)
        fresh = prediction is None or (prediction.trained and prediction.epoch == self.epoch[load_entry])
        first = True
        if cfg.rule == RULE_TODAY:
            if self.alias[load_entry]:
                self.shared[load_entry] = self.shared[load_entry] or self.alias_tag[load_entry] != load_tag
            else:
                self.alias_tag[load_entry] = load_tag
            self.alias[load_entry] = True
        elif not self.alias[load_entry] or self.alias_tag[load_entry] == load_tag:
            # An entry whose sticky bit holds another PC keeps it until the clear
            if self.alias_tag[load_entry] != load_tag:
                self.alias_tag[load_entry] = load_tag
                self.violation_count[load_entry] = 0
            first = self.violation_count[load_entry] == 0
            self.violation_count[load_entry] = min(self.violation_count[load_entry] + 1, max(cfg.sticky_count, 1))
            if cfg.sticky_count and self.violation_count[load_entry] >= cfg.sticky_count:
                self.stats["sticky"] += int(not self.alias[load_entry])
                self.alias[load_entry] = True
        if fresh or first:
            self.epoch[load_entry] ^= 1

        # Write the load entry first, so that a store sharing it takes the store's tag
        for entry, tag in ((load_entry, load_tag), (store_entry, store_tag)):
            self.set_valid[entry] = True
            self.set_number[entry] = number
            self.set_tag[entry] = tag
        if load_entry != store_entry:
            self.distance[load_entry] = DISTANCE_UNKNOWN
            self.confidence[load_entry] = cfg.confidence_top
            self.raised.add(load_entry)
            if cfg.sticky_freeze and was_sticky and (fresh or not cfg.freeze_once):
                self.frozen.add(load_entry)
        return number

    def _still_owned(self, prediction):
        return self._owns_set(prediction.index, prediction.tag)

    def load_overlapped(self, prediction, store):
        """A load held by its set forwarded from, or partly overlapped, an awaited store of its set: record
        that store's distance, saturated at the field's top value."""
        cfg = self.config
        if (cfg.rule == RULE_TODAY or cfg.distance_bits == 0 or prediction.kind != WAIT_SET
                or store is None or not self._still_owned(prediction)):
            return False
        if self.distance[prediction.index] != DISTANCE_UNKNOWN and not cfg.relearn:
            return False
        if prediction.index in self.frozen:
            return False
        distance = min(prediction.store_distance(store), cfg.distance_top)
        if distance == DISTANCE_UNKNOWN:
            return False
        self.distance[prediction.index] = distance
        self.stats["learned"] += 1
        return True

    def load_resolved_clear(self, prediction):
        """A load held by its set whose awaited stores all resolved without overlapping it: lower the
        confidence by one step, unless a violation raised it in this cycle."""
        cfg = self.config
        if (cfg.rule == RULE_TODAY or cfg.confidence_bits == 0 or prediction.kind != WAIT_SET
                or not self._still_owned(prediction) or prediction.index in self.raised):
            return False
        entry = prediction.index
        self.confidence[entry] = max(0, self.confidence[entry] - cfg.confidence_step)
        self.stats["lowered"] += 1
        return True

    # Clear, flush and SSBD

    def clear(self):
        """Interval clear of both tables in every partition, with distances, confidences and counts."""
        entries = PARTITIONS * PART_ENTRIES
        self.set_valid = [False] * entries
        self.alias = [False] * entries
        self.shared = [False] * entries
        self.violation_count = [0] * entries
        self.epoch = [0] * entries
        self.distance = [DISTANCE_UNKNOWN] * entries
        self.confidence = [0] * entries
        self.frozen = set()
        self.stats["clears"] += 1

    def flush(self, tid, slot):
        """Context flush of one partition."""
        base = self.partition(tid, slot) * PART_ENTRIES
        for entry in range(base, base + PART_ENTRIES):
            self.set_valid[entry] = False
            self.alias[entry] = False
            self.shared[entry] = False
            self.violation_count[entry] = 0
            self.epoch[entry] = 0
            self.distance[entry] = DISTANCE_UNKNOWN
            self.confidence[entry] = 0
            self.frozen.discard(entry)
        self.stats["flushes"] += 1

    def set_clear_interval(self, interval):
        self.clear_interval = interval

    def set_ssbd(self, mask):
        self.ssbd = mask

    def tick(self):
        """Start of a cycle: step the clear timer and clear the tables in a clear cycle. Returns whether they
        were cleared. Updates made after it in the same cycle survive the clear."""
        self.raised = set()
        if self.clear_interval == 0:
            self.timer = 0
            return False
        if self.timer + 1 >= self.clear_interval:
            self.timer = 0
            self.clear()
            return True
        self.timer += 1
        return False

    # Inspection

    def entry_state(self, tid, pc, slot=0):
        entry = self.entry(self.partition(tid, slot), pc)
        tag = pc_tag(pc)
        return dict(valid=self._owns_set(entry, tag), set=self.set_number[entry], distance=self.distance[entry],
                    confidence=self.confidence[entry], alias=self._owns_alias(entry, tag),
                    violations=self.violation_count[entry] if self.alias_tag[entry] == tag else 0)
