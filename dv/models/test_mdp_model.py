# Dependence predictor model tests

import pytest

from tky_mdp_model import (DISTANCE_UNKNOWN, SETS_PER_PART, WAIT_ALL, WAIT_NONE, WAIT_SET, MdpConfig, MdpModel,
                           StoreTag, pc_index, pc_tag)

LOAD_PC = 0x1_0208
STORE_PC = 0x1_0200
OTHER_TAG = 1 << 16


def trained(config=None):
    model = MdpModel(config)
    model.violation(0, LOAD_PC, STORE_PC)
    return model


def run_loop(model, iterations, aliases, resolve=4, tid=0, load_pc=LOAD_PC, store_pc=STORE_PC):
    """One store and one younger load per iteration. A store address resolves `resolve` iterations after its
    dispatch, and aliases(i) gives the distance back to the store that load i reads, or None. A load issues
    when its awaited stores have resolved, and violates if an older aliasing store is still unresolved.
    The replay after a violation lasts long enough for every older store to resolve. Returns the iterations
    that violated and the number that issued with an older store unresolved."""
    stores = []
    settled = 0
    violations = []
    early = 0
    for index in range(iterations):
        model.tick()
        stores.append(model.store_dispatch(tid, store_pc))
        prediction = model.load_dispatch(tid, load_pc)
        unresolved = list(range(max(settled, index - resolve + 1), index + 1))
        awaited = [s for s in unresolved if prediction.waits_for(stores[s])]
        distance = aliases(index)
        source = index + 1 - distance if distance else None
        if source is not None and source in unresolved and source not in awaited:
            model.violation(tid, load_pc, store_pc)
            violations.append(index)
            settled = index + 1
            continue
        if awaited:
            if source is not None and source in awaited:
                model.load_overlapped(prediction, stores[source])
            else:
                model.load_resolved_clear(prediction)
        if len(unresolved) > len(awaited):
            early += 1
    return violations, early


# Table lookups

def test_untrained_load_and_store():
    model = MdpModel()
    assert model.load_dispatch(0, LOAD_PC).kind == WAIT_NONE
    assert model.store_dispatch(0, STORE_PC) is None


def test_violation_opens_set_with_unknown_distance():
    model = trained()
    state = model.entry_state(0, LOAD_PC)
    assert state["valid"] and state["distance"] == DISTANCE_UNKNOWN
    assert state["confidence"] == model.config.confidence_top
    assert model.entry_state(0, STORE_PC)["set"] == state["set"]
    tags = [model.store_dispatch(0, STORE_PC) for _ in range(3)]
    assert [tag.sequence for tag in tags] == [0, 1, 2]
    prediction = model.load_dispatch(0, LOAD_PC)
    assert prediction.kind == WAIT_SET
    assert all(prediction.waits_for(tag) for tag in tags)
    assert not prediction.waits_for(None)
    assert not prediction.waits_for(StoreTag(tags[0].partition, tags[0].set + 1, 0))


def test_other_tag_reads_empty():
    model = trained(MdpConfig(sticky_count=1))
    assert model.entry_state(0, LOAD_PC)["alias"]
    other = LOAD_PC ^ OTHER_TAG
    assert pc_index(other) == pc_index(LOAD_PC) and pc_tag(other) != pc_tag(LOAD_PC)
    assert model.load_dispatch(0, other).kind == WAIT_NONE
    assert model.store_dispatch(0, STORE_PC ^ OTHER_TAG) is None


def test_sets_merge_to_lower_number_and_count_modulo():
    model = MdpModel()
    first = model.violation(0, 0x100, 0x140)
    second = model.violation(0, 0x180, 0x1C0)
    assert (first, second) == (0, 1)
    assert model.violation(0, 0x180, 0x140) == 0
    assert model.entry_state(0, 0x1C0)["set"] == 1
    for index in range(SETS_PER_PART):
        model.violation(1, 0x2000 + 0x10 * index, 0x3000 + 0x10 * index)
    assert model.next_set[model.partition(1)] == 0


def test_sequence_wraps():
    model = trained(MdpConfig(sequence_bits=3))
    for _ in range(7):
        model.store_dispatch(0, STORE_PC)
    last = model.store_dispatch(0, STORE_PC)
    assert last.sequence == 7
    assert model.store_dispatch(0, STORE_PC).sequence == 0
    prediction = model.load_dispatch(0, LOAD_PC)
    assert prediction.count == 1
    assert prediction.store_distance(last) == 2


# Distance and confidence

def test_distance_learned_from_awaited_store():
    model = trained()
    tags = [model.store_dispatch(0, STORE_PC) for _ in range(4)]
    held = model.load_dispatch(0, LOAD_PC)
    assert model.load_overlapped(held, tags[1])
    assert model.entry_state(0, LOAD_PC)["distance"] == 3
    tags = [model.store_dispatch(0, STORE_PC) for _ in range(4)]
    prediction = model.load_dispatch(0, LOAD_PC)
    assert [prediction.waits_for(tag) for tag in tags] == [True, True, False, False]


def test_distance_saturates():
    model = trained(MdpConfig(distance_bits=2))
    tags = [model.store_dispatch(0, STORE_PC) for _ in range(6)]
    model.load_overlapped(model.load_dispatch(0, LOAD_PC), tags[0])
    assert model.entry_state(0, LOAD_PC)["distance"] == 3


def test_violation_marks_distance_unknown():
    model = trained()
    tags = [model.store_dispatch(0, STORE_PC) for _ in range(2)]
    model.load_overlapped(model.load_dispatch(0, LOAD_PC), tags[0])
    assert model.entry_state(0, LOAD_PC)["distance"] == 2
    model.violation(0, LOAD_PC, STORE_PC)
    assert model.entry_state(0, LOAD_PC)["distance"] == DISTANCE_UNKNOWN


@pytest.mark.parametrize("bits,step,threshold", [(2, 1, 1), (2, 1, 2), (3, 2, 4), (4, 3, 8)])
def test_confidence_lowers_by_step_to_none(bits, step, threshold):
    model = trained(MdpConfig(confidence_bits=bits, confidence_step=step, threshold=threshold, sticky_count=0))
    top = (1 << bits) - 1
    lowerings = 0
    while model.load_dispatch(0, LOAD_PC).kind == WAIT_SET:
        model.tick()
        model.store_dispatch(0, STORE_PC)
        assert model.load_resolved_clear(model.load_dispatch(0, LOAD_PC))
        lowerings += 1
    assert lowerings == -(-(top - threshold + 1) // step)
    assert model.load_dispatch(0, LOAD_PC).kind == WAIT_NONE
    model.violation(0, LOAD_PC, STORE_PC)
    assert model.entry_state(0, LOAD_PC)["confidence"] == top


def test_without_fields_load_waits_for_whole_set():
    model = trained(MdpConfig(distance_bits=0, confidence_bits=0, sticky_count=0))
    tags = [model.store_dispatch(0, STORE_PC) for _ in range(3)]
    prediction = model.load_dispatch(0, LOAD_PC)
    assert not model.load_overlapped(prediction, tags[0])
    assert not model.load_resolved_clear(prediction)
    assert all(model.load_dispatch(0, LOAD_PC).waits_for(tag) for tag in tags)


# Alias bit

def test_sticky_bit_after_repeated_violations():
    model = MdpModel(MdpConfig(sticky_count=3))
    for count in range(1, 4):
        model.violation(0, LOAD_PC, STORE_PC)
        state = model.entry_state(0, LOAD_PC)
        assert state["violations"] == count and state["alias"] == (count == 3)


def test_sticky_bit_holds_load_below_threshold():
    model = trained(MdpConfig(sticky_count=2))
    model.violation(0, LOAD_PC, STORE_PC)
    for _ in range(8):
        model.tick()
        model.load_resolved_clear(model.load_dispatch(0, LOAD_PC))
    assert model.entry_state(0, LOAD_PC)["confidence"] == 0
    assert model.load_dispatch(0, LOAD_PC).kind == WAIT_SET


def test_alias_bit_without_set_waits_for_all():
    model = MdpModel(MdpConfig(sticky_count=1))
    model.violation(0, LOAD_PC, STORE_PC)

    # Another PC of the load's index but the store's tag takes the store-set entry
    thief = LOAD_PC ^ OTHER_TAG
    model.violation(0, 0x4000, thief)
    assert not model.entry_state(0, LOAD_PC)["valid"]
    assert model.load_dispatch(0, LOAD_PC).kind == WAIT_ALL


def test_sticky_entry_keeps_its_owner():
    model = MdpModel(MdpConfig(sticky_count=1))
    model.violation(0, LOAD_PC, STORE_PC)
    other = LOAD_PC ^ OTHER_TAG
    model.violation(0, other, STORE_PC + 0x40)
    assert model.entry_state(0, LOAD_PC)["alias"]
    assert not model.entry_state(0, other)["alias"]


def test_today_rule():
    model = MdpModel(MdpConfig.today())
    model.violation(0, LOAD_PC, STORE_PC)
    state = model.entry_state(0, LOAD_PC)
    assert state["alias"] and state["valid"]
    tags = [model.store_dispatch(0, STORE_PC) for _ in range(3)]
    prediction = model.load_dispatch(0, LOAD_PC)
    assert not model.load_overlapped(prediction, tags[2])
    assert not model.load_resolved_clear(prediction)
    assert all(model.load_dispatch(0, LOAD_PC).waits_for(tag) for tag in tags)

    # A second load PC of the index marks the alias entry shared
    other = LOAD_PC ^ OTHER_TAG
    model.violation(0, other, 0x5000)
    assert model.shared[model.entry(0, LOAD_PC)]
    third = LOAD_PC ^ (1 << 17)
    assert model.load_dispatch(0, third).kind == WAIT_ALL


# Clear, flush and SSBD

def test_clear_interval_timer():
    model = trained()
    model.set_clear_interval(10)
    cleared = [cycle for cycle in range(30) if model.tick()]
    assert cleared == [9, 19, 29]
    model.set_clear_interval(0)
    assert not any(model.tick() for _ in range(100))


def test_clear_empties_every_field():
    model = trained(MdpConfig(sticky_count=1))
    tags = [model.store_dispatch(0, STORE_PC) for _ in range(2)]
    model.load_overlapped(model.load_dispatch(0, LOAD_PC), tags[0])
    model.clear()
    state = model.entry_state(0, LOAD_PC)
    assert not state["valid"] and not state["alias"]
    assert state["distance"] == DISTANCE_UNKNOWN and state["confidence"] == 0 and state["violations"] == 0
    assert model.load_dispatch(0, LOAD_PC).kind == WAIT_NONE


def test_flush_one_partition():
    model = MdpModel(MdpConfig(sticky_count=1))
    for tid in range(2):
        for slot in range(2):
            model.violation(tid, LOAD_PC, STORE_PC, slot=slot)
    model.flush(0, 1)
    kinds = {(tid, slot): model.load_dispatch(tid, LOAD_PC, slot=slot).kind for tid in range(2) for slot in range(2)}
    assert kinds == {(0, 0): WAIT_SET, (0, 1): WAIT_NONE, (1, 0): WAIT_SET, (1, 1): WAIT_SET}


def test_training_stays_in_its_partition():
    model = MdpModel()
    model.violation(1, LOAD_PC, STORE_PC, slot=2)
    assert model.load_dispatch(0, LOAD_PC, slot=2).kind == WAIT_NONE
    assert model.load_dispatch(1, LOAD_PC, slot=1).kind == WAIT_NONE
    assert model.store_dispatch(0, STORE_PC, slot=2) is None
    assert model.load_dispatch(1, LOAD_PC, slot=2).kind == WAIT_SET


def test_ssbd_by_thread_and_privilege():
    model = MdpModel()
    model.set_ssbd(1 << (4 * 1 + 1))
    assert model.load_dispatch(1, LOAD_PC, priv=1).kind == WAIT_ALL
    assert model.load_dispatch(1, LOAD_PC, priv=0).kind == WAIT_NONE
    assert model.load_dispatch(0, LOAD_PC, priv=1).kind == WAIT_NONE


# Design review cases

def test_dr26_rare_alias_bounded_per_interval():
    """A load aliasing one iteration in twenty costs at most the sticky count of violations per interval,
    while confidence alone lets it violate again after each decay."""
    def rare(index):
        return 1 if index % 20 == 19 else None

    sticky = MdpModel(MdpConfig(sticky_count=2))
    violations, _ = run_loop(sticky, 2000, rare)
    assert len(violations) == 2, violations

    loose = MdpModel(MdpConfig(sticky_count=0))
    violations, _ = run_loop(loose, 2000, rare)
    assert len(violations) >= 50, len(violations)

    # Each interval starts afresh, and costs the same bound again
    sticky = MdpModel(MdpConfig(sticky_count=2))
    sticky.set_clear_interval(500)
    violations, _ = run_loop(sticky, 2000, rare)
    intervals = sticky.stats["clears"] + 1
    assert 2 * (intervals - 1) <= len(violations) <= 2 * intervals, violations


def test_dr27_distance_change_costs_one_violation():
    """a[i] = a[i-k] + c with k changing between calls: a shorter k costs exactly one violation, a longer one
    none. Only the first held instance after a violation records the distance, so the load keeps waiting
    at the shortest distance seen until the next violation or clear. The confidence is set so that the
    instances that met stores dispatched before the first training do not stop the waiting."""
    model = MdpModel(MdpConfig(threshold=1))
    total = []
    early = []
    for distance in (2, 3, 1, 3, 2):
        violations, ahead = run_loop(model, 200, lambda index, k=distance: k)
        total.append(len(violations))
        early.append(ahead)
        assert all(index < 3 for index in violations), (distance, violations)
    assert total == [1, 0, 1, 0, 0], total
    assert early[0] > 150 and early[1] > 150, early
    assert early[2:] == [0, 0, 0], early
    assert model.entry_state(0, LOAD_PC)["distance"] == 1


def test_relearn_follows_longer_distance():
    model = MdpModel(MdpConfig(relearn=True))
    run_loop(model, 50, lambda index: 2)
    run_loop(model, 50, lambda index: 3)
    assert model.entry_state(0, LOAD_PC)["distance"] == 3


def test_dr27_first_violation_has_no_distance():
    model = MdpModel()
    violations, _ = run_loop(model, 6, lambda index: 2)
    assert violations == [1]
    assert model.entry_state(0, LOAD_PC)["distance"] == 2


def test_dr28_alias_tags():
    model = MdpModel(MdpConfig(sticky_count=1))
    model.violation(0, LOAD_PC, STORE_PC)
    model.clear()
    model.violation(0, LOAD_PC, STORE_PC)
    other = LOAD_PC ^ OTHER_TAG
    assert model.entry_state(0, LOAD_PC)["alias"]
    assert not model.entry_state(0, other)["alias"]
    assert model.load_dispatch(0, other).kind == WAIT_NONE


@pytest.mark.parametrize("raise_first", [True, False])
def test_dr29_raise_wins_over_lowering(raise_first):
    model = trained(MdpConfig(sticky_count=0))
    model.tick()
    model.store_dispatch(0, STORE_PC)
    held = model.load_dispatch(0, LOAD_PC)
    if raise_first:
        model.violation(0, LOAD_PC, STORE_PC)
        model.load_resolved_clear(held)
    else:
        model.load_resolved_clear(held)
        model.violation(0, LOAD_PC, STORE_PC)
    assert model.entry_state(0, LOAD_PC)["confidence"] == model.config.confidence_top

    # In the next cycle the lowering takes effect
    model.tick()
    model.load_resolved_clear(held)
    assert model.entry_state(0, LOAD_PC)["confidence"] == model.config.confidence_top - 1


@pytest.mark.parametrize("clear_first", [True, False])
def test_dr30_merge_survives_or_is_dropped_whole(clear_first):
    model = MdpModel(MdpConfig(sticky_count=1))
    model.violation(0, 0x7000, 0x7100)
    model.violation(0, LOAD_PC, STORE_PC)
    model.set_clear_interval(3)
    model.tick()
    model.tick()
    if clear_first:
        assert model.tick()
        model.violation(0, LOAD_PC, 0x7100)
    else:
        model.violation(0, LOAD_PC, 0x7100)
        assert model.tick()
    load = model.entry_state(0, LOAD_PC)
    store = model.entry_state(0, 0x7100)
    assert load["valid"] == store["valid"] == clear_first
    assert load["alias"] == clear_first
    if clear_first:
        assert load["set"] == store["set"]


def test_freeze_keeps_distance_unknown_after_sticky_violation():
    """With the distance kept unknown after a violation of a sticky load, a copy loop whose distance keeps
    shrinking costs the sticky count plus one violations per interval and then waits for its whole set."""
    def shrinking(model):
        counts = []
        for distance in (3, 2, 1):
            violations, _ = run_loop(model, 100, lambda index, k=distance: k, resolve=6)
            counts.append(len(violations))
        return counts

    free = MdpModel(MdpConfig(sticky_count=1, sticky_freeze=False))
    frozen = MdpModel(MdpConfig(sticky_count=1, sticky_freeze=True))
    assert shrinking(free) == [1, 1, 1]
    assert shrinking(frozen) == [1, 1, 0]
    assert frozen.entry_state(0, LOAD_PC)["distance"] == DISTANCE_UNKNOWN
    frozen.clear()
    violations, _ = run_loop(frozen, 20, lambda index: 2, resolve=6)
    assert violations and frozen.entry_state(0, LOAD_PC)["distance"] == 2


def test_dispatch_count_per_thread_and_set():
    model = MdpModel()
    model.violation(0, LOAD_PC, STORE_PC, slot=0)
    model.violation(0, LOAD_PC, STORE_PC, slot=1)
    first = model.store_dispatch(0, STORE_PC, slot=0)
    second = model.store_dispatch(0, STORE_PC, slot=1)
    assert (first.set, second.set) == (0, 0) and first.partition != second.partition
    assert (first.sequence, second.sequence) == (0, 1)
    assert model.store_dispatch(1, STORE_PC) is None
