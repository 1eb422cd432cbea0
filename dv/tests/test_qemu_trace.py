"""Trace extraction against hand-worked accesses."""

import os
import subprocess
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]

# Accesses of known_values.S as offsets from known_data, worked out from its data and code
KNOWN_ACCESSES = [
    ("L", 0, 8, "s", 0x1122334455667788),
    ("L", 8, 4, "s", 0xFFFFFFFF80000001),
    ("L", 8, 4, "u", 0x0000000080000001),
    ("L", 12, 2, "s", 0xFFFFFFFFFFFF8002),
    ("L", 12, 2, "u", 0x0000000000008002),
    ("L", 14, 1, "s", 0xFFFFFFFFFFFFFF83),
    ("L", 14, 1, "u", 0x0000000000000083),
    ("S", 16, 8, "-", 0x1122334455667788),
    ("S", 30, 4, "-", 0x0000000080000001),
    ("L", 24, 8, "s", 0x0001000000000000),
    ("L", 30, 4, "s", 0xFFFFFFFF80000001),
    ("L", 32, 8, "s", 0x0000000000008000),
    ("S", 39, 2, "-", 0x0000000000008002),
    ("L", 39, 2, "u", 0x0000000000008002),
    ("S", 41, 1, "-", 0x0000000000000083),
    ("L", 41, 1, "s", 0xFFFFFFFFFFFFFF83),
    ("L", 40, 8, "s", 0x0000000000008380),
]


def symbol(elf, name):
    """Return a symbol's address from the ELF symbol table."""
    listing = subprocess.run(["riscv64-unknown-elf-nm", str(elf)], check=True,
                             capture_output=True, text=True).stdout
    for line in listing.splitlines():
        fields = line.split()
        if len(fields) == 3 and fields[2] == name:
            return int(fields[0], 16)
    raise AssertionError(f"symbol {name} not found in {elf}")


def test_known_values():
    build = Path(os.environ.get("TKY_BUILD_DIR", REPO / "build")) / "tests"
    print(f"building the known_values trace in {build}", flush=True)
    subprocess.run(["make", "-s", "-f", str(REPO / "dv/tests/traces.mk"),
                    f"TRACE_BUILD={build}", str(build / "known_values.trace")],
                   check=True, timeout=120)
    elf = build / "known_values.elf"
    data = symbol(elf, "known_data")
    start = symbol(elf, "_start")
    assert data % 64 == 0, "known_data must be line aligned for the worked offsets"

    lines = (build / "known_values.trace").read_text().splitlines()
    assert lines[0] == "tky-trace 1"
    assert lines[-1] == "exit 0"
    accesses = [line.split() for line in lines if line[:2] in ("L ", "S ")]
    print(f"comparing {len(accesses)} accesses with {len(KNOWN_ACCESSES)} worked ones", flush=True)
    assert len(accesses) == len(KNOWN_ACCESSES)

    # The first load follows the two-instruction address set-up
    assert int(accesses[0][1], 16) == start + 8
    last_pc = 0
    for got, (kind, offset, size, sign, value) in zip(accesses, KNOWN_ACCESSES):
        pc = int(got[1], 16)
        assert pc > last_pc, f"accesses out of program order at {got}"
        last_pc = pc
        assert got[0] == kind, got
        assert int(got[2], 16) == data + offset, got
        assert int(got[3]) == size, got
        assert got[4] == sign, got
        assert int(got[5], 16) == value, f"{got}: expected {value:016x}"

    # The initial image holds the data as assembled
    image = {}
    for line in lines:
        if line.startswith("mem "):
            _, addr, hexbytes = line.split()
            image[int(addr, 16)] = bytes.fromhex(hexbytes)
    assert image[data][:16] == bytes.fromhex("88776655443322110100008002808300")


def atomic_records(name, symbol_name):
    """Build an atomic program's trace; return its A, R and C records at one symbol and the symbol."""
    build = Path(os.environ.get("TKY_BUILD_DIR", REPO / "build")) / "tests" / "atomics"
    print(f"building the {name} trace in {build}", flush=True)
    subprocess.run(["make", "-s", "-f", str(REPO / "dv/tests/traces.mk"),
                    f"TRACE_BUILD={build.parent}", str(build / f"{name}.trace")],
                   check=True, timeout=120)
    address = symbol(build / f"{name}.elf", symbol_name)
    lines = (build / f"{name}.trace").read_text().splitlines()
    assert lines[-1] == "exit 0"
    return [line.split() for line in lines if line[:2] in ("A ", "R ", "C ") and int(line.split()[2], 16) == address]


def test_atomic_counter_records():
    """The counting AMOs of atomic_counters.c return 0, 1, 2 and so on, and 0, -1, -2 at word width."""
    hits = atomic_records("atomic_counters", "hits")
    print(f"comparing {len(hits)} AMOs on hits", flush=True)
    assert len(hits) == 40
    for count, record in enumerate(hits):
        assert record[0] == "A" and record[3] == "8" and record[4] == "add/0", record
        assert int(record[5], 16) == 1 and int(record[6], 16) == count, record
    words = atomic_records("atomic_counters", "hits_w")
    assert len(words) == 40
    for count, record in enumerate(words):
        assert record[3] == "4" and record[4] == "add/2", record
        assert int(record[6], 16) == (-count) & ((1 << 64) - 1), f"{record}: old value not sign-extended"


def test_spinlock_records():
    """Each lock is taken by LR.aq reading zero and an SC of one that succeeds."""
    records = atomic_records("spinlock", "small_lock")
    print(f"comparing {len(records)} LR and SC records on small_lock", flush=True)
    assert len(records) == 2 * 48
    for lr, sc in zip(records[::2], records[1::2]):
        assert lr[0] == "R" and lr[4] == "2" and int(lr[5], 16) == 0, lr
        assert sc[0] == "C" and int(sc[5], 16) == 1 and int(sc[6], 16) == 0, sc
