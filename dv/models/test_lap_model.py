# Load-address predictor model self-tests

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

from tky_lap_model import LapModel  # noqa: E402
from tky_ref_model import ContextSlots  # noqa: E402

BASE = 0x4000
PC = 0x1234

# Resume the stream a few cycles after a flush, as a core front end does
RESUME = 4


def run_stream(model, count, stride=8, gap=2, slot=0, tid=0, pc=PC, base=BASE, flush=None, seq0=0, start=0):
    """Dispatch one instance every gap cycles, issue 12 and commit 16 cycles later; return each
    instance's (address, prediction). flush = (cycle, first removed instance) re-dispatches from there."""
    events = {}
    plan = [(index, base + stride * index) for index in range(count)]
    cycle = start
    seq = seq0
    out = {}
    schedule = []
    for index, address in plan:
        schedule.append((cycle, index, address, seq))
        cycle += gap
        seq += 1
    if flush is not None:
        flush_cycle, first = flush
        kept = [s for s in schedule if s[0] < flush_cycle]
        cycle = flush_cycle + RESUME
        resumed = []
        for index, address in plan[first:]:
            resumed.append((cycle, index, address, seq))
            cycle += gap
            seq += 1
        removed_seq = min(s[3] for s in schedule if s[1] >= first)
        schedule = kept + resumed
    for dispatch, index, address, seq_number in schedule:
        lq = seq_number % 64
        events.setdefault(dispatch, {}).setdefault("dispatches", []).append((lq, tid, seq_number, pc, 8, slot))
        issue = dispatch + 12
        commit = dispatch + 16
        if flush is not None and dispatch < flush[0] and index >= flush[1]:
            if issue <= flush[0]:
                events.setdefault(issue, {}).setdefault("issues", []).append((lq, address))
            continue
        events.setdefault(issue, {}).setdefault("issues", []).append((lq, address))
        events.setdefault(commit, {}).setdefault("commits", []).append((lq, address))
    if flush is not None:
        events.setdefault(flush[0], {}).setdefault("flushes", []).append((tid, removed_seq))
    last = max(events)
    looked = []
    for now in range(start, last + 2):
        step = events.get(now, {})
        model.step(now, **step)

        # Read each prediction in the cycle after its dispatch, when the lookup has run
        for lq, _, seq_number, _, _, _ in looked:
            record = model.records.get(lq)
            if record is None or record.seq != seq_number:
                continue
            index = next(s[1] for s in schedule if s[3] == seq_number)
            out.setdefault(index, []).append((base + stride * index, record.prediction))
        looked = step.get("dispatches", [])
    return out, last + 2


def test_steady_stream_predicts_the_next_addresses():
    model = LapModel()
    out, _ = run_stream(model, 60)
    made = [(a, p) for pairs in out.values() for a, p in pairs if p is not None]
    print(f"{len(made)} predictions of 60 instances")
    assert len(made) > 30
    assert all(a == p for a, p in made)


def test_back_to_back_dispatch_predicts_the_next_addresses():
    model = LapModel()
    out, _ = run_stream(model, 60, gap=1)
    made = [(a, p) for pairs in out.values() for a, p in pairs if p is not None]
    assert len(made) > 15
    assert all(a == p for a, p in made)


def test_two_instances_per_cycle_predict_the_next_addresses():
    model = LapModel()
    made = []
    looked = []
    for now in range(100):
        step = {}
        if now < 60:
            step["dispatches"] = [(2 * now % 64, 0, 2 * now, PC, 8, 0), ((2 * now + 1) % 64, 0, 2 * now + 1, PC, 8, 0)]
        if 15 <= now < 75:
            first = 2 * (now - 15)
            step["issues"] = [(first % 64, BASE + 8 * first), ((first + 1) % 64, BASE + 8 * first + 8)]
        if 20 <= now < 80:
            first = 2 * (now - 20)
            step["commits"] = [(first % 64, BASE + 8 * first), ((first + 1) % 64, BASE + 8 * first + 8)]
        model.step(now, **step)
        for lq, _, seq, _, _, _ in looked:
            if model.records[lq].prediction is not None:
                made.append((BASE + 8 * seq, model.records[lq].prediction))
        looked = step.get("dispatches", [])
    assert len(made) > 15
    assert all(a == p for a, p in made)


def test_negative_and_wide_strides():
    for stride in (-8, 24, 4096, -32768):
        model = LapModel()
        out, _ = run_stream(model, 50, stride=stride, base=0x1000_0000)
        made = [(a, p) for pairs in out.values() for a, p in pairs if p is not None]
        assert made and all(a == p for a, p in made), stride


def test_stride_past_sixteen_bits_never_predicts():
    model = LapModel()
    out, _ = run_stream(model, 40, stride=0x1_0000, base=0x100_0000)
    assert all(p is None for pairs in out.values() for _, p in pairs)


def test_flush_repair_keeps_predictions_exact():
    model = LapModel()
    out, _ = run_stream(model, 80, flush=(90, 42))
    made = [(a, p) for pairs in out.values() for a, p in pairs if p is not None]
    late = [(a, p) for index, pairs in out.items() if index >= 42 for a, p in pairs if p is not None]
    print(f"repairs {model.counts['repaired']}, {len(late)} predictions after the flush")
    assert model.counts["repaired"] >= 1
    assert late
    assert all(a == p for a, p in made)


def test_partition_flush_stops_predictions():
    model = LapModel()
    _, now = run_stream(model, 40)
    model.step(now, partition_flushes=[(0, 0)])
    model.step(now + 1, dispatches=[(10, 0, 1000, PC, 8, 0)])
    model.step(now + 2)
    assert model.records[10].prediction is None
    assert not model.records[10].counted


def test_contexts_and_threads_keep_their_own_entries():
    model = LapModel()
    _, now = run_stream(model, 40, stride=8, slot=0)
    _, now = run_stream(model, 40, stride=24, slot=1, seq0=100, start=now, base=0x9000)
    _, now = run_stream(model, 40, stride=16, tid=1, seq0=200, start=now, base=0xA000)
    out, _ = run_stream(model, 20, stride=8, slot=0, seq0=300, start=now, base=BASE + 8 * 40)
    made = [(a, p) for pairs in out.values() for a, p in pairs if p is not None]
    assert made and all(a == p for a, p in made)


def test_context_slots_take_unused_slots_then_the_least_recent():
    slots = ContextSlots(2)
    assert slots.select(0, 3, 0) == (0, False)
    assert slots.select(0, 0, 5) == (1, False)
    assert slots.select(0, 0, 6) == (2, False)
    assert slots.select(0, 0, 7) == (3, False)
    assert slots.select(0, 3, 0) == (0, False)
    assert slots.select(0, 0, 8) == (1, True)
    assert slots.select(1, 0, 5) == (0, False)
