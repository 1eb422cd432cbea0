"""RAM wrapper testbench, run on the flop build and the macro build."""

import json
import os
import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
sys.path.insert(0, str(REPO / "dv" / "common"))

CYCLES = 4000
HOT_ROWS = 6
RESET_PERIOD = 997
RESET_CYCLES = 3
ARRAYS = ("a", "b", "c", "d", "e")
TILE_BITS = 64
FLOP_BITS = 4096


class RamModel:
    """Rows with a known-bit mask, because contents start undefined."""

    def __init__(self, depth, width):
        self.full = (1 << width) - 1
        self.data = [0] * depth
        self.known = [0] * depth
        self.last_data = 0
        self.last_known = 0

    def clock(self, rst_n, rd_en, rd_addr, wr_en, wr_addr, wr_mask, wr_data):
        # Forget the read data in reset, and read the old row before the write lands
        if not rst_n:
            self.last_known = 0
        elif rd_en:
            self.last_data = self.data[rd_addr]
            self.last_known = self.known[rd_addr]
        if rst_n and wr_en:
            keep = self.full & ~wr_mask
            self.data[wr_addr] = (self.data[wr_addr] & keep) | (wr_data & wr_mask)
            self.known[wr_addr] |= wr_mask


def random_mask(rng, width):
    kind = rng.randrange(5)
    if kind == 0:
        return (1 << width) - 1
    if kind == 1:
        return 0
    if kind == 2:
        low = rng.randrange(width)
        high = rng.randrange(low, width)
        return ((1 << (high - low + 1)) - 1) << low
    return rng.getrandbits(width)


def in_reset(cycle):
    return cycle > 0 and cycle % RESET_PERIOD < RESET_CYCLES


def stimulus(seed, depth, width):
    """Yield one cycle of port values, the same for every build."""
    rng = random.Random(seed)
    hot = [rng.randrange(depth) for _ in range(HOT_ROWS)]

    def address():
        return rng.choice(hot) if rng.random() < 0.5 else rng.randrange(depth)

    for cycle in range(CYCLES):
        # Fill every row once, then mix reads, writes and resets
        if cycle < depth:
            yield dict(rd_en=0, rd_addr=0, wr_en=1, wr_addr=cycle,
                       wr_mask=(1 << width) - 1, wr_data=rng.getrandbits(width))
            continue
        rd_addr = address()
        wr_addr = rd_addr if rng.random() < 0.25 else address()
        yield dict(rd_en=int(rng.random() < 0.7), rd_addr=rd_addr,
                   wr_en=int(rng.random() < 0.6), wr_addr=wr_addr,
                   wr_mask=random_mask(rng, width), wr_data=rng.getrandbits(width))


class ArrayDriver:
    """Drive one RAM instance of the testbench top and check it."""

    def __init__(self, dut, name, seed):
        self.dut = dut
        self.name = name
        self.depth = int(getattr(dut, f"{name.upper()}_DEPTH").value)
        self.width = int(getattr(dut, f"{name.upper()}_WIDTH").value)
        self.model = RamModel(self.depth, self.width)
        self.steps = stimulus(seed, self.depth, self.width)
        self.trace = []
        self.reads = 0
        self.holds = 0
        self.same_row = 0
        self.pending_read = False

    def port(self, field):
        return getattr(self.dut, f"{self.name}_{field}")

    def check(self, cycle):
        model = self.model
        if not model.last_known:
            return
        text = str(self.port("rd_data").value).lower()
        unknown = int("".join("1" if ch not in "01" else "0" for ch in text), 2)
        assert unknown & model.last_known == 0, f"{self.name} cycle {cycle}: rd_data has unknown bits"
        got = int(text.replace("x", "0").replace("z", "0"), 2) & model.last_known
        expected = model.last_data & model.last_known
        assert got == expected, f"{self.name} cycle {cycle}: rd_data {got:#x}, model {expected:#x}"
        self.trace.append(expected)
        if self.pending_read:
            self.reads += 1
        else:
            self.holds += 1

    def drive(self, rst_n):
        step = next(self.steps)
        for field, value in step.items():
            self.port(field).value = value
        if rst_n and step["rd_en"] and step["wr_en"] and step["rd_addr"] == step["wr_addr"]:
            self.same_row += 1
        self.model.clock(rst_n, step["rd_en"], step["rd_addr"], step["wr_en"], step["wr_addr"],
                         step["wr_mask"], step["wr_data"])
        self.pending_read = bool(step["rd_en"] and rst_n)


def expected_tiles(depth, width, macro):
    """Macro kind and tile grid of one array, or None when it stays in flops."""
    if depth * width <= FLOP_BITS and not macro:
        return None
    rows = 128 if depth % 128 == 0 else 64
    return ("g_tall" if rows == 128 else "g_short", -(-depth // rows), -(-width // TILE_BITS))


def tile_handle(ram, row, col, kind):
    """Find one macro instance of the wrapper, or None."""
    try:
        return getattr(ram.g_macros.g_row[row].g_col[col], kind).u_tile
    except (AttributeError, IndexError, KeyError):
        return None


@cocotb.test()
async def tile_shapes(dut):
    """The macro build maps each array onto the expected macro grid."""
    if os.environ.get("TKY_RAM_BUILD") != "macros":
        dut._log.info("flop build: no macros to check")
        assert not hasattr(dut.u_ram_a, "g_macros"), "flop build holds macros"
        return
    for name in ARRAYS:
        ram = getattr(dut, f"u_ram_{name}")
        depth = int(getattr(dut, f"{name.upper()}_DEPTH").value)
        width = int(getattr(dut, f"{name.upper()}_WIDTH").value)
        macro = int(getattr(dut, f"{name.upper()}_MACRO").value) if name == "e" else 0
        shape = expected_tiles(depth, width, macro)
        if shape is None:
            assert not hasattr(ram, "g_macros"), f"array {name}: {depth} x {width} should stay in flops"
            dut._log.info(f"array {name}: flops")
            continue
        kind, rows, cols = shape
        other = "g_short" if kind == "g_tall" else "g_tall"
        for row in range(rows):
            for col in range(cols):
                assert tile_handle(ram, row, col, kind) is not None, f"array {name}: no {kind} tile at {row},{col}"
                assert tile_handle(ram, row, col, other) is None, f"array {name}: {other} tile at {row},{col}"
        assert tile_handle(ram, rows, 0, kind) is None, f"array {name}: more than {rows} row tiles"
        dut._log.info(f"array {name}: {rows} x {cols} tiles ({kind})")


@cocotb.test(timeout_time=200, timeout_unit="us")
async def random_traffic(dut):
    """Random masked reads and writes on three shapes, checked against the model."""
    seed = int(os.environ.get("TKY_RAM_SEED", "5"))
    drivers = [ArrayDriver(dut, name, seed * 10 + index) for index, name in enumerate(ARRAYS)]
    for driver in drivers:
        dut._log.info(f"array {driver.name}: {driver.depth} x {driver.width}")

    # Hold reset with idle ports before the first edge
    for driver in drivers:
        for field in ("rd_en", "wr_en", "rd_addr", "wr_addr", "wr_mask", "wr_data"):
            driver.port(field).value = 0
    dut.rst_n.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    for _ in range(3):
        await RisingEdge(dut.clk)

    for cycle in range(CYCLES):
        await FallingEdge(dut.clk)

        # Check the row read on the last edge, or the held value
        for driver in drivers:
            driver.check(cycle)

        # Drive this cycle, resets included, and advance the models
        rst_n = 0 if in_reset(cycle) else 1
        dut.rst_n.value = rst_n
        for driver in drivers:
            driver.drive(rst_n)

        if cycle % 1000 == 0:
            done = ", ".join(f"{d.name} {d.reads}" for d in drivers)
            dut._log.info(f"cycle {cycle}: reads checked {done}")

    trace_path = os.environ.get("TKY_RAM_TRACE")
    if trace_path:
        Path(trace_path).write_text(json.dumps({d.name: d.trace for d in drivers}))
    for driver in drivers:
        dut._log.info(f"array {driver.name}: {driver.reads} reads, {driver.holds} holds, "
                      f"{driver.same_row} same-row reads and writes")
        assert driver.reads > CYCLES // 3, f"array {driver.name}: too few reads checked"
        assert driver.same_row > 50, f"array {driver.name}: too few same-row collisions"


def test_ram():
    import tky_runner

    sources = [
        REPO / "rtl" / "tky_ram_1r1w.v",
        HERE / "tky_ram_tb.v",
        REPO / "dv" / "sva" / "tky_ram_1r1w_sva.sv",
    ]
    traces = {}
    for build in ("flops", "macros"):
        defines = {}
        build_sources = list(sources)
        if build == "macros":
            defines["TKY_ASAP7_MACROS"] = 1
            build_sources.append(REPO / "syn" / "asap7" / "fakeregfile_64x64_model.v")
            build_sources.append(REPO / "syn" / "asap7" / "fakeregfile_128x64_model.v")
        trace = tky_runner.build_root() / "ram_traces" / f"{build}.json"
        trace.parent.mkdir(parents=True, exist_ok=True)
        if trace.exists():
            trace.unlink()
        print(f"running the {build} build", flush=True)
        tky_runner.run(
            toplevel="tky_ram_tb",
            sources=build_sources,
            test_module="test_ram",
            test_dir=HERE,
            defines=defines,
            tag=build,
            seed=5,
            extra_env={"TKY_RAM_SEED": "5", "TKY_RAM_TRACE": str(trace), "TKY_RAM_BUILD": build},
        )
        traces[build] = json.loads(trace.read_text())

    # Both builds returned exactly the same read data
    for name in ARRAYS:
        assert traces["flops"][name] == traces["macros"][name], f"array {name}: builds disagree"
        print(f"array {name}: both builds agree on {len(traces['flops'][name])} reads", flush=True)
