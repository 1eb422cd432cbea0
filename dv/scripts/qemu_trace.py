#!/usr/bin/env python3
"""Write the load and store trace of an RV64 program run under qemu-riscv64."""

import argparse
import re
import struct
import subprocess
import sys
import tempfile
from pathlib import Path

ABI_NAMES = [
    "zero", "ra", "sp", "gp", "tp", "t0", "t1", "t2", "s0", "s1", "a0", "a1", "a2", "a3",
    "a4", "a5", "a6", "a7", "s2", "s3", "s4", "s5", "s6", "s7", "s8", "s9", "s10", "s11",
    "t3", "t4", "t5", "t6",
]
REGISTER = {name: n for n, name in enumerate(ABI_NAMES)}
REGISTER.update({f"x{n}": n for n in range(32)})
REGISTER["fp"] = 8

LOADS = {
    "lb": (1, True), "lh": (2, True), "lw": (4, True), "ld": (8, True),
    "lbu": (1, False), "lhu": (2, False), "lwu": (4, False),
}
STORES = {"sb": 1, "sh": 2, "sw": 4, "sd": 8}
UNSUPPORTED = re.compile(r"^(c\.)?(flw|fld|flq|fsw|fsd|fsq)")
ATOMIC = re.compile(r"^(amo\w+|lr|sc)\.([wd])((?:\.aq|\.rl)*)$")
ATOMIC_OPERANDS = re.compile(r"^(\w+),(?:(\w+),)?\((\w+)\)$")
ATOMIC_WIDTH = {"w": 4, "d": 8}

INSN_LINE = re.compile(r"^0x([0-9a-f]+):\s+([0-9a-f]+)\s+(\S+)\s*([^#]*)")
PC_LINE = re.compile(r"^ pc\s+([0-9a-f]+)")
REG_PAIR = re.compile(r"x(\d+)/\S+\s+([0-9a-f]{16})")
MEM_OPERAND = re.compile(r"^(\w+),(-?(?:0x[0-9a-f]+|\d+))\((\w+)\)$")

LINE_BYTES = 64
MASK64 = (1 << 64) - 1


class TraceError(Exception):
    pass


def read_segments(elf: Path):
    """Return (base, bytes) for every loadable segment, widened to whole lines."""
    data = elf.read_bytes()
    if data[:4] != b"\x7fELF" or data[4] != 2 or data[5] != 1:
        raise TraceError(f"{elf} is not a little-endian ELF64 file")
    phoff, = struct.unpack_from("<Q", data, 0x20)
    phentsize, phnum = struct.unpack_from("<HH", data, 0x36)
    regions = []
    for n in range(phnum):
        kind, _, offset, vaddr, _, filesz, memsz, _ = struct.unpack_from(
            "<IIQQQQQQ", data, phoff + n * phentsize)
        if kind != 1 or memsz == 0:
            continue
        base = vaddr - vaddr % LINE_BYTES
        end = -(-(vaddr + memsz) // LINE_BYTES) * LINE_BYTES
        image = bytearray(end - base)
        start = vaddr - base
        image[start:start + filesz] = data[offset:offset + filesz]
        regions.append([base, image])
    regions.sort()
    for (base, image), (next_base, _) in zip(regions, regions[1:]):
        if base + len(image) > next_base:
            raise TraceError("loadable segments share a line")
    return regions


class Memory:
    """Byte image of the program's regions with stores applied in order."""

    def __init__(self, regions):
        self.regions = [(base, bytearray(image)) for base, image in regions]

    def locate(self, addr, size):
        for base, image in self.regions:
            if base <= addr and addr + size <= base + len(image):
                return image, addr - base
        raise TraceError(f"access of {size} bytes at {addr:#x} is outside the program image")

    def read(self, addr, size):
        image, offset = self.locate(addr, size)
        return int.from_bytes(image[offset:offset + size], "little")

    def write(self, addr, size, value):
        image, offset = self.locate(addr, size)
        image[offset:offset + size] = value.to_bytes(size, "little")


def parse_log(log: Path):
    """Yield (pc, registers) for every executed instruction, in order."""
    pc = None
    registers = {}
    with log.open() as stream:
        for line in stream:
            match = PC_LINE.match(line)
            if match:
                if pc is not None:
                    yield pc, registers
                pc = int(match.group(1), 16)
                registers = {}
                continue
            if pc is not None and line.startswith(" x"):
                for number, value in REG_PAIR.findall(line):
                    registers[int(number)] = int(value, 16)
    if pc is not None:
        yield pc, registers


def parse_code(log: Path):
    """Return the disassembly of every translated instruction by PC."""
    code = {}
    with log.open() as stream:
        for line in stream:
            match = INSN_LINE.match(line)
            if match:
                code[int(match.group(1), 16)] = (match.group(3), match.group(4).strip())
    return code


def sign_extend(value, size):
    bits = size * 8
    if value >> (bits - 1) & 1:
        value -= 1 << bits
    return value & MASK64


def memory_operand(operands, pc):
    match = MEM_OPERAND.match(operands.replace(" ", ""))
    if not match:
        raise TraceError(f"cannot read the operands '{operands}' at {pc:#x}")
    data_reg, offset, base_reg = match.groups()
    if data_reg not in REGISTER or base_reg not in REGISTER:
        raise TraceError(f"unknown register in '{operands}' at {pc:#x}")
    return REGISTER[data_reg], int(offset, 0), REGISTER[base_reg]


def atomic_operands(operands, pc):
    match = ATOMIC_OPERANDS.match(operands.replace(" ", ""))
    if not match:
        raise TraceError(f"cannot read the atomic operands '{operands}' at {pc:#x}")
    names = match.groups()
    if any(name is not None and name not in REGISTER for name in names):
        raise TraceError(f"unknown register in '{operands}' at {pc:#x}")
    return [REGISTER[name] if name is not None else None for name in names]


def amo_result(function, old, operand, size):
    """Value an AMO of the given function writes, on size-byte operands."""
    bits = 8 * size
    mask = (1 << bits) - 1
    old &= mask
    operand &= mask

    def signed(value):
        return value - (1 << bits) if value >> (bits - 1) else value

    results = {
        "swap": operand,
        "add": old + operand,
        "xor": old ^ operand,
        "and": old & operand,
        "or": old | operand,
        "min": old if signed(old) <= signed(operand) else operand,
        "max": old if signed(old) >= signed(operand) else operand,
        "minu": min(old, operand),
        "maxu": max(old, operand),
    }
    if function not in results:
        raise TraceError(f"unknown AMO function {function}")
    return results[function] & mask


def atomic_step(match, operands, pc, registers, after, memory):
    """Check one AMO, LR or SC against the register file and return its trace record."""
    name, width, order = match.groups()
    size = ATOMIC_WIDTH[width]
    aqrl = (2 if ".aq" in order else 0) | (1 if ".rl" in order else 0)
    rd, rs2, rs1 = atomic_operands(operands, pc)
    addr = registers[rs1] & MASK64
    if addr % size:
        raise TraceError(f"misaligned {name} at {pc:#x}")
    if name == "sc":
        result = after[1][rd] if rd else None
        if result not in (0, 1):
            raise TraceError(f"sc at {pc:#x}: result register not readable")
        data = registers[rs2] & ((1 << (8 * size)) - 1)
        if result == 0:
            memory.write(addr, size, data)
        return ("C", pc, addr, size, str(aqrl), data, result)
    old = sign_extend(memory.read(addr, size), size)
    if rd != 0 and after[1][rd] != old:
        raise TraceError(f"{name} at {pc:#x} from {addr:#x}: register holds {after[1][rd]:#x}, "
                         f"memory image gives {old:#x}")
    if name == "lr":
        return ("R", pc, addr, size, str(aqrl), old)
    function = name[3:]
    operand = registers[rs2] & MASK64
    memory.write(addr, size, amo_result(function, old, operand, size))
    return ("A", pc, addr, size, f"{function}/{aqrl}", operand, old)


def extract(log: Path, regions):
    """Return the trace records and the exit code found in the log."""
    code = parse_code(log)
    memory = Memory(regions)
    records = []
    exit_code = None
    previous = None
    steps = 0
    for state in parse_log(log):
        if previous is not None:
            record = step(previous, state, code, memory)
            if record:
                records.append(record)
        previous = state
        steps += 1
        if steps % 200000 == 0:
            print(f"qemu_trace: {steps} instructions, {len(records)} accesses", flush=True)
    if previous is None:
        raise TraceError("the log holds no executed instruction")
    pc, registers = previous
    mnemonic, _ = code.get(pc, ("", ""))
    if mnemonic != "ecall" or registers.get(17) != 93:
        raise TraceError(f"the program did not end with the exit call (last pc {pc:#x})")
    exit_code = registers[10]
    return records, exit_code, steps


def step(state, after, code, memory):
    """Check one instruction and return its trace record, if it accesses memory."""
    pc, registers = state
    if pc not in code:
        raise TraceError(f"no disassembly for pc {pc:#x}")
    mnemonic, operands = code[pc]
    if UNSUPPORTED.match(mnemonic):
        raise TraceError(f"unsupported memory instruction '{mnemonic}' at {pc:#x}")
    atomic = ATOMIC.match(mnemonic)
    if atomic:
        return atomic_step(atomic, operands, pc, registers, after, memory)
    if mnemonic in LOADS:
        size, signed = LOADS[mnemonic]
        rd, offset, rs1 = memory_operand(operands, pc)
        addr = (registers[rs1] + offset) & MASK64
        raw = memory.read(addr, size)
        value = sign_extend(raw, size) if signed else raw
        if rd != 0 and after[1][rd] != value:
            raise TraceError(
                f"load at {pc:#x} from {addr:#x}: register holds {after[1][rd]:#x}, "
                f"memory image gives {value:#x}")
        return ("L", pc, addr, size, "s" if signed else "u", value)
    if mnemonic in STORES:
        size = STORES[mnemonic]
        rs2, offset, rs1 = memory_operand(operands, pc)
        addr = (registers[rs1] + offset) & MASK64
        value = registers[rs2] & ((1 << (8 * size)) - 1)
        memory.write(addr, size, value)
        return ("S", pc, addr, size, "-", value)
    return None


def write_trace(path: Path, name, regions, records, exit_code):
    with path.open("w") as out:
        out.write("tky-trace 1\n")
        out.write(f"program {name}\n")
        for base, image in regions:
            out.write(f"region {base:016x} {len(image)}\n")
        for base, image in regions:
            for offset in range(0, len(image), LINE_BYTES):
                chunk = image[offset:offset + LINE_BYTES]
                out.write(f"mem {base + offset:016x} {chunk.hex()}\n")
        for kind, pc, addr, size, sign, value, *rest in records:
            fields = f"{kind} {pc:016x} {addr:016x} {size} {sign} {value:016x}"
            for extra in rest:
                fields += f" {extra:016x}"
            out.write(fields + "\n")
        out.write(f"exit {exit_code:x}\n")


def run_qemu(qemu, elf: Path, log: Path):
    command = [qemu, "-one-insn-per-tb", "-d", "in_asm,cpu,nochain", "-D", str(log), str(elf)]
    print("qemu_trace: " + " ".join(command), flush=True)
    return subprocess.run(command, check=False).returncode


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("elf", type=Path)
    parser.add_argument("-o", "--output", type=Path, required=True)
    parser.add_argument("--qemu", default="qemu-riscv64")
    parser.add_argument("--log", type=Path, help="keep the QEMU log here")
    args = parser.parse_args()

    regions = read_segments(args.elf)
    with tempfile.TemporaryDirectory() as scratch:
        log = args.log or Path(scratch) / "qemu.log"
        status = run_qemu(args.qemu, args.elf, log)
        records, exit_code, steps = extract(log, regions)

    if status != exit_code & 0xff:
        raise TraceError(f"QEMU returned {status} but a0 at the exit call is {exit_code}")
    if exit_code != 0:
        raise TraceError(f"{args.elf.name} failed its own check (exit code {exit_code})")
    write_trace(args.output, args.elf.stem, regions, records, exit_code)
    loads = sum(1 for r in records if r[0] == "L")
    atomics = sum(1 for r in records if r[0] in "ARC")
    print(f"qemu_trace: {args.elf.stem}: {steps} instructions, {loads} loads, {atomics} atomics, "
          f"{len(records) - loads - atomics} stores -> {args.output}", flush=True)


if __name__ == "__main__":
    try:
        main()
    except TraceError as error:
        print(f"qemu_trace: error: {error}", file=sys.stderr)
        sys.exit(1)
