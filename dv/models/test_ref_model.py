# Reference model self-tests

import pytest

from tky_ref_model import (FAULT_ACCESS, FAULT_MISALIGN, FAULT_NONE, FAULT_PAGE, MASK64, PAGE_1G, EventModel, Litmus,
                           PAGE_2M, PRIV_S, PRIV_U, Op, PageMap, RefModel, initial_byte,
                           perm_bits, rob_older, split_parts, translate, Context)


def sv39_model(threads=2, hw_ad=True):
    model = RefModel(threads=threads, hw_ad=hw_ad)
    for tid in range(threads):
        model.set_context(tid, priv=PRIV_U, sv39=True, asid=5)
    return model


def load(model, tid, va, size=8, signed=False):
    return model.dispatch(Op("load", tid=tid, va=va, size=size, signed=signed))


def store(model, tid, va, data, size=8):
    return model.dispatch(Op("store", tid=tid, va=va, size=size, data=data))


def test_rob_age_wraps():
    assert rob_older(250, 3)
    assert not rob_older(3, 250)
    assert rob_older(0, 127)
    assert not rob_older(127, 0)
    assert not rob_older(7, 7)


def test_split_at_word_boundary():
    assert split_parts(0x1000, 8) == [(0x1000, 8)]
    assert split_parts(0x1003, 4) == [(0x1003, 4)]
    assert split_parts(0x1006, 4) == [(0x1006, 2), (0x1008, 2)]
    assert split_parts(0x1FFF, 8) == [(0x1FFF, 1), (0x2000, 7)]


def test_load_reads_initial_memory_bare():
    model = RefModel()
    op = load(model, 0, 0x8000)
    want = sum(initial_byte(0x8000 + i) << (8 * i) for i in range(8))
    assert model.expected(op).value == want


def test_youngest_older_store_forwards_bytes():
    model = RefModel()
    store(model, 0, 0x100, 0x1111111111111111)
    store(model, 0, 0x102, 0x2222, size=2)
    ld = load(model, 0, 0x100)
    store(model, 0, 0x100, 0x3333333333333333)
    assert model.expected(ld).value == 0x1111111122221111


def test_signed_and_unsigned_loads():
    model = RefModel()
    store(model, 0, 0x200, 0x80, size=1)
    signed = load(model, 0, 0x200, size=1, signed=True)
    unsigned = load(model, 0, 0x200, size=1)
    assert model.expected(signed).value == MASK64 & ~0x7F
    assert model.expected(unsigned).value == 0x80


def test_other_thread_store_not_forwarded():
    model = RefModel()
    store(model, 1, 0x300, 0xAAAA, size=2)
    ld = load(model, 0, 0x300, size=2)
    want = initial_byte(0x300) | initial_byte(0x301) << 8
    assert model.expected(ld).value == want


def test_flush_removes_younger_stores():
    model = RefModel()
    first = store(model, 0, 0x400, 1)
    wrong = store(model, 0, 0x400, 2)
    removed = model.flush(0, wrong.seq)
    assert removed == [wrong]
    ld = load(model, 0, 0x400)
    assert model.expected(ld).value == 1
    model.commit(first)
    assert model.commit(ld).value == 1
    assert model.read(0x400, 8) == 1


def test_commit_order_enforced():
    model = RefModel()
    store(model, 0, 0x500, 1)
    ld = load(model, 0, 0x500)
    with pytest.raises(AssertionError):
        model.commit(ld)


def test_committed_store_seen_after_commit():
    model = RefModel()
    st = store(model, 0, 0x600, 0x1234, size=2)
    model.commit(st)
    ld = load(model, 0, 0x600, size=2)
    assert model.expected(ld).value == 0x1234


def test_bare_high_bits_access_fault():
    model = RefModel()
    op = load(model, 0, 0x0100_0000_0000_0000)
    assert model.expected(op).fault == FAULT_ACCESS
    assert model.expected(op).value == 0x0100_0000_0000_0000


def test_sv39_translation_and_superpages():
    model = sv39_model()
    model.pages[0].map(0x10000, 0x8000_0000, perm="rwuad")
    model.pages[0].map(0x4000_0000, 0x1_0000_0000, size=PAGE_1G, perm="ruad")
    model.pages[0].map(0x20_0000, 0x60_0000, size=PAGE_2M, perm="rwuad")
    model.preload(0x8000_0010, [1, 2, 3, 4, 5, 6, 7, 8])
    op = load(model, 0, 0x10010)
    assert op.parts == [(0x8000_0010, 8)]
    assert model.expected(op).value == 0x0807060504030201
    big = load(model, 0, 0x4123_4568, size=4)
    assert big.parts == [(0x1_0123_4568, 4)]
    mid = load(model, 0, 0x21_2340, size=2)
    assert mid.parts == [(0x61_2340, 2)]


def test_sv39_faults():
    model = sv39_model()
    pages = model.pages[0]
    pages.map(0x10000, 0x9000, perm="ruad")
    pages.map(0x11000, 0xA000, perm="rwad")
    pages.map(0x12000, 0xB000, perm="xuad")
    pages.map(0x13000, 0xC000, perm="rwuad", access_fault=True)
    assert model.expected(load(model, 0, 0x4000_0000_0000)).fault == FAULT_PAGE
    assert model.expected(load(model, 0, 0x20000)).fault == FAULT_PAGE
    assert model.expected(store(model, 0, 0x10000, 1)).fault == FAULT_PAGE
    assert model.expected(load(model, 0, 0x11000)).fault == FAULT_PAGE
    assert model.expected(load(model, 0, 0x12000)).fault == FAULT_PAGE
    assert model.expected(load(model, 0, 0x13000)).fault == FAULT_ACCESS


def test_sum_mxr_and_supervisor():
    pages = PageMap()
    pages.map(0x10000, 0x9000, perm="rwuad")
    pages.map(0x11000, 0xA000, perm="xad")
    pages.map(0x12000, 0xB000, perm="rwad")
    user = Context(priv=PRIV_U, sv39=True)
    sup = Context(priv=PRIV_S, sv39=True)
    sup_sum = Context(priv=PRIV_S, sv39=True, sum=True)
    sup_mxr = Context(priv=PRIV_S, sv39=True, mxr=True)
    assert translate(user, pages, 0x10000, False)[1] == FAULT_NONE
    assert translate(sup, pages, 0x10000, False)[1] == FAULT_PAGE
    assert translate(sup_sum, pages, 0x10000, True)[1] == FAULT_NONE
    assert translate(user, pages, 0x12000, False)[1] == FAULT_PAGE
    assert translate(sup, pages, 0x11000, False)[1] == FAULT_PAGE
    assert translate(sup_mxr, pages, 0x11000, False)[1] == FAULT_NONE


def test_ad_bits_without_hardware_update():
    model = sv39_model(hw_ad=False)
    model.pages[0].map(0x10000, 0x9000, perm="rwu")
    model.pages[0].map(0x11000, 0xA000, perm="rwua")
    assert model.expected(load(model, 0, 0x10000)).fault == FAULT_PAGE
    assert model.expected(load(model, 0, 0x11000)).fault == FAULT_NONE
    assert model.expected(store(model, 0, 0x11000, 5)).fault == FAULT_PAGE


def test_page_crossing_second_part_fault_address():
    model = sv39_model()
    model.pages[0].map(0x10000, 0x9000, perm="rwuad")
    op = load(model, 0, 0x10FFC, size=8)
    result = model.expected(op)
    assert result.fault == FAULT_PAGE
    assert result.value == 0x11000
    first = load(model, 0, 0xFFFC, size=8)
    assert model.expected(first).value == 0xFFFC


def test_page_crossing_load_merges_two_pages():
    model = sv39_model()
    model.pages[0].map(0x10000, 0x9000, perm="rwuad")
    model.pages[0].map(0x11000, 0x5000, perm="rwuad")
    store(model, 0, 0x10FFE, 0xBBAA, size=2)
    store(model, 0, 0x11000, 0xDDCC, size=2)
    op = load(model, 0, 0x10FFE, size=4)
    assert op.parts == [(0x9FFE, 2), (0x5000, 2)]
    assert model.expected(op).value == 0xDDCCBBAA


def test_same_asid_different_tables():
    model = sv39_model()
    model.pages[0].map(0x10000, 0x9000, perm="rwuad")
    model.pages[1].map(0x10000, 0x7000, perm="rwuad")
    a = store(model, 0, 0x10000, 0x55)
    b = load(model, 1, 0x10000)
    model.commit(a)
    assert b.parts == [(0x7000, 8)]
    assert model.expected(b).value == model.read(0x7000, 8)


def test_misaligned_atomics_fault():
    model = RefModel()
    amo = model.dispatch(Op("amo", va=0x1004, size=8, amo="add", data=1))
    assert model.expected(amo).fault == FAULT_MISALIGN
    assert model.expected(amo).value == 0x1004
    lr = model.dispatch(Op("lr", va=0x1002, size=4))
    assert model.expected(lr).fault == FAULT_MISALIGN


def test_amo_and_lr_sc():
    model = RefModel()
    model.commit(store(model, 0, 0x2000, 10))
    amo = model.dispatch(Op("amo", va=0x2000, size=8, amo="add", data=5))
    assert model.commit(amo).value == 10
    assert model.read(0x2000, 8) == 15
    lr = model.dispatch(Op("lr", va=0x2000, size=8))
    model.commit(lr)
    sc = model.dispatch(Op("sc", va=0x2000, size=8, data=99))
    assert model.commit(sc).value == 0
    assert model.read(0x2000, 8) == 99
    model.commit(model.dispatch(Op("lr", va=0x2000, size=8)))
    model.commit(store(model, 1, 0x2008, 1))
    sc = model.dispatch(Op("sc", va=0x2000, size=8, data=7))
    assert model.commit(sc).value == 1
    assert model.read(0x2000, 8) == 99


def test_amo_min_signed():
    model = RefModel()
    model.commit(store(model, 0, 0x3000, 0xFFFFFFFF, size=4))
    amo = model.dispatch(Op("amo", va=0x3000, size=4, amo="min", data=3))
    assert model.commit(amo).value == MASK64
    assert model.read(0x3000, 4) == 0xFFFFFFFF


def test_fence_has_no_data_effect():
    model = RefModel()
    store(model, 0, 0x700, 3)
    fence = model.dispatch(Op("fence"))
    ld = load(model, 0, 0x700)
    assert model.expected(fence).fault == FAULT_NONE
    assert model.expected(ld).value == 3


def test_check_load_reports_mismatch():
    model = RefModel()
    store(model, 0, 0x800, 0x42, size=1)
    ld = load(model, 0, 0x800, size=1)
    assert model.check_load(ld, FAULT_NONE, 0x42) is None
    assert model.check_load(ld, FAULT_NONE, 0x43) is not None
    assert model.check_load(ld, FAULT_PAGE, 0x800) is not None


def test_check_load_accepts_external_value():
    model = RefModel()
    old = model.read(0x900, 1)
    model.external_write(0x900, [old ^ 0xFF])
    ld = load(model, 0, 0x900, size=1)
    assert model.check_load(ld, FAULT_NONE, old) is None
    assert model.check_load(ld, FAULT_NONE, old ^ 0xFF) is None
    assert model.check_load(ld, FAULT_NONE, old ^ 0x0F) is not None


def test_line_write_order_and_duplicates():
    model = RefModel()
    line = 0x1000 // 64
    base = [initial_byte(0x1000 + i) for i in range(64)]
    assert model.check_line_write(line, base) == []
    model.commit(store(model, 0, 0x1000, 0x11, size=1))
    model.commit(store(model, 0, 0x1000, 0x22, size=1))
    second = [0x22] + base[1:]
    assert model.check_line_write(line, second) == []
    first = [0x11] + base[1:]
    assert model.check_line_write(line, first) != []
    bogus = [0x33] + base[1:]
    assert model.check_line_write(line, bogus) != []


def test_check_final_compares_image():
    model = RefModel()
    model.commit(store(model, 0, 0x40, 0xAB, size=1))
    image = {0x40: 0xAB}
    assert model.check_final(lambda pa: image.get(pa, initial_byte(pa))) == []
    image[0x40] = 0xAC
    assert model.check_final(lambda pa: image.get(pa, initial_byte(pa))) != []


def test_overlapping_mappings_rejected():
    pages = PageMap()
    pages.map(0x20_0000, 0x40_0000, size=PAGE_2M)
    with pytest.raises(ValueError):
        pages.map(0x20_1000, 0x1000)
    assert perm_bits("rw") & 1


def test_walker_tables_agree_with_model():
    import random

    from tky_walker_model import TLB_FLT_NONE, PageTables

    rng = random.Random(3)
    pages = PageMap()
    pages.map(0x4000_0000, 0x2_0000_0000, size=PAGE_1G, perm="rwuad")
    pages.map(0x20_0000, 0x80_0000, size=PAGE_2M, perm="ruad")
    for index in range(40):
        pages.map(0x100_0000 + index * 0x1000, 0x9000_0000 + rng.randrange(1 << 12) * 0x1000,
                  perm="rwuad")
    tables = PageTables(0x1000_0000)
    tables.build(pages)
    ctx = Context(priv=PRIV_U, sv39=True)
    for _ in range(500):
        va = rng.choice([0x4000_0000, 0x20_0000, 0x100_0000]) + rng.randrange(0x2_0000)
        pa, fault = translate(ctx, pages, va, False)
        walk_fault, ppn, size, perm = tables.walk((va >> 12) & ((1 << 27) - 1), False, True)
        assert (fault == FAULT_NONE) == (walk_fault == TLB_FLT_NONE)
        if fault == FAULT_NONE:
            span = 1 << (12 + 9 * size)
            assert pa == (ppn << 12 & ~(span - 1)) | (va & (span - 1))
    assert tables.walk(0x7FFFFFF, False, True)[0] != TLB_FLT_NONE


def test_model_agrees_with_reference_traces():
    """Every load value of the QEMU traces must come out of the model's own memory and forwarding."""
    import os
    from pathlib import Path

    folder = Path(os.environ.get("TKY_TRACE_DIR", Path(os.environ.get("TKY_BUILD_DIR", "build")) / "tests"))
    traces = sorted(folder.glob("*.trace")) if folder.is_dir() else []
    assert traces, f"no reference traces in {folder}"
    for path in traces:
        model = sv39_model(threads=1)
        mapped = {}
        loads = 0
        pending = []
        for line in path.read_text().splitlines():
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "region":
                base, size = int(fields[1], 16), int(fields[2])
                for page in range(base & ~0xFFF, base + size, 0x1000):
                    if page not in mapped:
                        mapped[page] = 0x9000_0000 + 0x1000 * len(mapped)
                        model.pages[0].map(page, mapped[page], perm="rwuad")
            elif fields[0] == "mem":
                address = int(fields[1], 16)
                model.preload(mapped[address & ~0xFFF] + (address & 0xFFF), list(bytes.fromhex(fields[2])))
            elif fields[0] in ("L", "S"):
                address, size, value = int(fields[2], 16), int(fields[3]), int(fields[5], 16)
                if fields[0] == "L":
                    op = load(model, 0, address, size=size, signed=fields[4] == "s")
                    assert model.expected(op).value == value, f"{path.name} load seq {op.seq} at {address:#x}"
                    pending.append((op, value))
                    loads += 1
                else:
                    pending.append((store(model, 0, address, value, size=size), None))
                # Keep a window of ops in flight so forwarding from uncommitted stores is exercised
                if len(pending) > 24:
                    op, value = pending.pop(0)
                    result = model.commit(op)
                    assert value is None or result.value == value, f"{path.name} seq {op.seq}"
        for op, value in pending:
            result = model.commit(op)
            assert value is None or result.value == value, f"{path.name} seq {op.seq}"
        assert loads > 0


def test_preloaded_bytes_are_the_base_version():
    model = RefModel()
    model.preload(0x5000, [0xAA] * 64)
    line = [0xAA] * 64
    assert model.check_line_write(0x5000 // 64, line) == []
    model.commit(store(model, 0, 0x5000, 0x11, size=1))
    assert model.check_line_write(0x5000 // 64, [0x11] + line[1:]) == []
    assert model.check_line_write(0x5000 // 64, [initial_byte(0x5000)] + line[1:]) != []


# RVWMO litmus checks

def litmus_mp(fence_writer, fence_reader, seen_y, seen_x):
    test = Litmus({0x100: 0, 0x200: 0})
    test.store(1, 0x100, 1)
    if fence_writer:
        test.fence(1)
    test.store(1, 0x200, 1)
    test.load(0, 0x200, seen_y)
    if fence_reader:
        test.fence(0)
    test.load(0, 0x100, seen_x)
    return test.check()


def test_litmus_message_passing():
    assert litmus_mp(True, True, 1, 0) is not None
    assert litmus_mp(True, False, 1, 0) is None
    assert litmus_mp(False, True, 1, 0) is None
    for seen in ((0, 0), (0, 1), (1, 1)):
        assert litmus_mp(True, True, *seen) is None


def litmus_pointer_mp(dependent, seen_pointer, seen_data):
    x, z, pointer = 0x100, 0x300, 0x200
    test = Litmus({x: 0, z: 5, pointer: z})
    test.store(1, x, 1)
    test.fence(1)
    test.store(1, pointer, x)
    first = test.load(0, pointer, seen_pointer)
    test.load(0, seen_pointer, seen_data, depends=first if dependent else None)
    return test.check()


def test_litmus_address_dependency():
    assert litmus_pointer_mp(True, 0x100, 0) is not None
    assert litmus_pointer_mp(False, 0x100, 0) is None
    assert litmus_pointer_mp(True, 0x100, 1) is None
    assert litmus_pointer_mp(True, 0x300, 5) is None


def test_readdress_translates_again():
    model = RefModel(threads=1)
    model.preload(0x4000, [0x11] * 8)
    op = model.dispatch(Op("load", va=0x100))
    model.readdress(op, 0x4000)
    assert model.expected(op).value == 0x1111111111111111


def test_litmus_store_buffering():
    for fenced in (False, True):
        test = Litmus({0x100: 0, 0x200: 0})
        test.store(0, 0x100, 1)
        if fenced:
            test.fence(0)
        test.load(0, 0x200, 0)
        test.store(1, 0x200, 1)
        if fenced:
            test.fence(1)
        test.load(1, 0x100, 0)
        assert (test.check() is None) == (not fenced)


def test_litmus_same_address_loads():
    test = Litmus({0x100: 0})
    test.store(1, 0x100, 1)
    test.store(1, 0x100, 2)
    test.load(0, 0x100, 2)
    test.load(0, 0x100, 1)
    assert test.check() is not None
    test = Litmus({0x100: 0})
    test.store(1, 0x100, 1)
    test.load(0, 0x100, 1)
    test.load(0, 0x100, 0)
    assert test.check() is not None
    test = Litmus({0x100: 0})
    test.store(1, 0x100, 1)
    test.store("ext", 0x100, 7)
    test.order_hart("ext")
    for value in (0, 1, 7):
        test.load(0, 0x100, value)
    assert test.check() is None


def test_litmus_own_store_and_forwarding():
    test = Litmus({0x100: 0})
    test.store(0, 0x100, 1)
    test.load(0, 0x100, 0)
    assert test.check() is not None
    test = Litmus({0x100: 0, 0x200: 0})
    test.store(0, 0x100, 1)
    test.load(0, 0x100, 1)
    test.load(0, 0x200, 0)
    test.store(1, 0x200, 1)
    test.fence(1)
    test.load(1, 0x100, 0)
    assert test.check() is None


def test_litmus_value_never_written():
    test = Litmus({0x100: 0})
    test.load(0, 0x100, 5)
    assert "never written" in test.check()


# Atomics

def amo(model, tid, va, func, operand, size=8):
    return model.dispatch(Op("amo", tid=tid, va=va, size=size, amo=func, data=operand))


def test_amo_every_function_and_width():
    """Each AMO against values worked out by hand, with the old value sign-extended."""
    cases = [
        ("swap", 8, 0x1122334455667788, 0x99, 0x99),
        ("add", 8, MASK64, 2, 1),
        ("add", 4, 0xFFFFFFFF, 2, 1),
        ("xor", 4, 0xF0F0F0F0, 0xFF00FF00, 0x0FF00FF0),
        ("and", 8, 0xFF00, 0x0FF0, 0x0F00),
        ("or", 4, 0x80000000, 1, 0x80000001),
        ("min", 8, 5, MASK64, MASK64),
        ("min", 4, 0x80000000, 7, 0x80000000),
        ("max", 4, 0x80000000, 7, 7),
        ("max", 8, 1 << 63, 3, 3),
        ("minu", 4, 0x80000000, 7, 7),
        ("maxu", 8, 1 << 63, 3, 1 << 63),
    ]
    for func, size, before, operand, after in cases:
        model = RefModel()
        model.commit(store(model, 0, 0x4000, before, size=size))
        op = amo(model, 0, 0x4000, func, operand, size)
        old = before if size == 8 or not before >> 31 else before | (MASK64 ^ 0xFFFFFFFF)
        assert model.check_atomic(op, FAULT_NONE, old) is None, func
        assert model.commit(op, observed=old).value == old, func
        assert model.read(0x4000, size) == after, (func, size)
        if size == 4:
            assert model.read(0x4004, 4) == model.base_byte(0x4004) | model.read(0x4005, 3) << 8


def test_amo_32_bit_upper_word_untouched():
    model = RefModel()
    model.commit(store(model, 0, 0x4100, 0xAAAAAAAA_00000005))
    model.commit(amo(model, 0, 0x4100, "add", 3, size=4))
    assert model.read(0x4100, 8) == 0xAAAAAAAA_00000008


def test_check_atomic_rejects_wrong_old_value():
    model = RefModel()
    model.commit(store(model, 0, 0x4200, 10))
    op = amo(model, 0, 0x4200, "add", 1)
    assert model.check_atomic(op, FAULT_NONE, 11) is not None
    assert model.check_atomic(op, FAULT_NONE, 10) is None


def test_check_atomic_takes_value_of_another_writer():
    model = RefModel()
    model.commit(store(model, 0, 0x4300, 10))
    op = amo(model, 0, 0x4300, "add", 1)
    model.commit(store(model, 1, 0x4300, 20))
    assert model.check_atomic(op, FAULT_NONE, 10) is None
    assert model.check_atomic(op, FAULT_NONE, 20) is None
    assert model.check_atomic(op, FAULT_NONE, 30) is not None
    model.commit(op, observed=10)
    assert model.read(0x4300, 8) == 11


def test_check_atomic_sign_extension():
    model = RefModel()
    model.commit(store(model, 0, 0x4400, 0x80000000, size=4))
    op = amo(model, 0, 0x4400, "or", 0, size=4)
    assert model.check_atomic(op, FAULT_NONE, 0x80000000) is not None
    assert model.check_atomic(op, FAULT_NONE, 0xFFFFFFFF80000000) is None


def test_sc_reservation_rules():
    model = RefModel()
    sc = model.dispatch(Op("sc", va=0x5000, size=8, data=1))
    assert model.check_atomic(sc, FAULT_NONE, 0) is not None, "SC without LR succeeded"
    assert model.check_atomic(sc, FAULT_NONE, 1) is None
    model.commit(sc, observed=1)

    # Take a line reservation and use it once
    model.commit(model.dispatch(Op("lr", va=0x5000, size=8)))
    sc = model.dispatch(Op("sc", va=0x5008, size=8, data=2))
    assert model.check_atomic(sc, FAULT_NONE, 0) is None
    model.commit(sc, observed=0)
    assert model.read(0x5008, 8) == 2
    sc = model.dispatch(Op("sc", va=0x5000, size=8, data=3))
    assert model.check_atomic(sc, FAULT_NONE, 0) is not None, "second SC after one LR succeeded"
    model.commit(sc, observed=1)

    # Refuse an SC to another line
    model.commit(model.dispatch(Op("lr", va=0x5000, size=8)))
    sc = model.dispatch(Op("sc", va=0x5040, size=8, data=4))
    assert model.check_atomic(sc, FAULT_NONE, 0) is not None
    model.commit(sc, observed=1)
    assert model.read(0x5040, 8) != 4


def test_sc_after_foreign_write_is_doubtful():
    model = RefModel()
    model.commit(model.dispatch(Op("lr", tid=0, va=0x6000, size=8)))
    model.external_write(0x6010, [1])
    sc = model.dispatch(Op("sc", tid=0, va=0x6000, size=8, data=5))
    assert model.expected(sc).value == 1
    assert model.check_atomic(sc, FAULT_NONE, 1) is None
    assert model.check_atomic(sc, FAULT_NONE, 0) is None
    assert model.atomic_stats["sc_doubtful_success"] == 1


def test_sc_own_store_keeps_reservation():
    model = RefModel()
    model.commit(model.dispatch(Op("lr", tid=0, va=0x6100, size=8)))
    model.commit(store(model, 0, 0x6108, 9))
    sc = model.dispatch(Op("sc", tid=0, va=0x6100, size=8, data=5))
    assert model.expected(sc).value == 0


def test_litmus_message_passing_acquire_release():
    """Data store, then AMO.rl on the flag; AMO.aq on the flag, then data load."""
    def run(rl, aq, flag_seen, data_seen):
        test = Litmus({0x100: 0, 0x200: 0})
        test.store(1, 0x100, 1)
        test.amo(1, 0x200, 0x10 if flag_seen == 0 else 0, 1, rl=rl)
        test.amo(0, 0x200, flag_seen, 0x10 | flag_seen, aq=aq)
        test.load(0, 0x100, data_seen)
        return test.check()

    assert run(True, True, 1, 0) is not None
    assert run(False, True, 1, 0) is None
    assert run(True, False, 1, 0) is None
    for flag, data in ((0, 0), (0, 1), (1, 1)):
        assert run(True, True, flag, data) is None


def test_litmus_store_buffering_amo():
    """AMO.aq stores stop the store-buffering outcome; plain AMOs allow it."""
    for aq in (False, True):
        test = Litmus({0x100: 0, 0x200: 0})
        test.amo(0, 0x100, 0, 1, aq=aq)
        test.load(0, 0x200, 0)
        test.amo(1, 0x200, 0, 2, aq=aq)
        test.load(1, 0x100, 0)
        assert (test.check() is None) == (not aq)


def test_litmus_amo_atomicity():
    """Two swaps that read the same write cannot both be atomic."""
    test = Litmus({0x100: 0})
    test.amo(0, 0x100, 0, 1)
    test.amo(1, 0x100, 0, 2)
    assert test.check() is not None
    test = Litmus({0x100: 0})
    test.amo(0, 0x100, 0, 1)
    test.amo(1, 0x100, 1, 2)
    assert test.check() is None
    test = Litmus({0x100: 0})
    test.amo(0, 0x100, 0, 1)
    test.store(1, 0x100, 3)
    test.amo(1, 0x100, 1, 2)
    assert test.check() is not None


def test_event_model_counts():
    events = EventModel(2)
    events.load(0, 0x1000, 0x8000)
    events.load(0, 0x1008, 0x8008)
    events.store(0, 0x1010, 0x8010)
    events.store(0, 0x1018, 0x8018)
    events.store(1, 0x2000, 0x9000)
    events.load(1, 0x2008, 0x9008, forwarded=True)
    events.load(1, 0x3000, 0xA000, translated=False)
    events.snoop(0x8000 // 64)
    events.amo(1)
    events.sc(1, failed=True)
    events.sc(1, failed=False)
    assert events.counts[0] == [2, 2, 1, 1, 0, 0, 0, 1] + [0] * 6 + [1] + [0] * 5
    assert events.counts[1] == [2, 1, 1, 1, 0, 0, 1, 1] + [0] * 6 + [1, 1, 1] + [0] * 3
    assert events.lines[0x8000 // 64] == "S"
    events.load(0, 0x1000, 0x8000)
    assert events.counts[0][2] == 1


def test_litmus_acquire_load_and_release_store():
    """An acquire load and a release store order like AMOs with the same bits."""
    def run(aq, rl):
        test = Litmus({0x100: 0, 0x200: 0})
        test.store(1, 0x100, 1)
        test.store(1, 0x200, 1, rl=rl)
        test.load(0, 0x200, 1, aq=aq)
        test.load(0, 0x100, 0)
        return test.check()

    assert run(True, True) is not None
    assert run(False, True) is None
    assert run(True, False) is None
