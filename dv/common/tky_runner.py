"""Build and run one cocotb testbench on Verilator."""

import fcntl
import hashlib
import os
from pathlib import Path

import cocotb_tools.runner
from cocotb_tools.runner import get_runner

REPO = Path(__file__).resolve().parents[2]
RTL = Path(os.environ.get("TKY_RTL_DIR", REPO / "rtl"))


# Cap the compile jobs of each model build, because CI builds several models side by side
cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = int(os.environ.get("TKY_MAKE_JOBS", "4"))


def build_root() -> Path:
    return Path(os.environ.get("TKY_BUILD_DIR", REPO / "build"))


def coverage_dir() -> Path | None:
    """Folder for the line and branch coverage files, or None when coverage is off."""
    folder = os.environ.get("TKY_COVERAGE_DIR")
    return Path(folder) if folder else None


def read_filelist(name: str) -> tuple[list[Path], dict]:
    """Return the sources and parameters of rtl/<name>, following nested -f lists."""
    sources, parameters = [], {}
    for line in (RTL / name).read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line:
            continue
        if line.startswith("-f "):
            nested, nested_params = read_filelist(Path(line[3:].strip()).name)
            sources += nested
            parameters.update(nested_params)
        elif line.startswith("-G"):
            key, value = line[2:].split("=", 1)
            parameters[key] = int(value)
        elif line.startswith("+") or line.startswith("-"):
            raise ValueError(f"unsupported file list option: {line}")
        else:
            sources.append(RTL / Path(line).name)
    return sources, parameters


def run(
    toplevel: str,
    sources: list,
    test_module: str,
    test_dir: Path,
    parameters: dict | None = None,
    defines: dict | None = None,
    tag: str = "",
    seed: int = 1,
    extra_env: dict | None = None,
    build_args: list | None = None,
):
    """Build `toplevel` with assertions on and run `test_module` with a fixed seed."""
    sources = [_from_rtl(Path(s)) for s in sources]
    name = toplevel + (f"_{tag}" if tag else "")
    build_dir = build_root() / name
    runner = get_runner("verilator")

    # Build each model once, because several runs of one build may start side by side
    build_dir.mkdir(parents=True, exist_ok=True)
    with open(build_dir.parent / f".{name}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        (build_dir / "BUILD_FAILED").unlink(missing_ok=True)
        try:
            _build(runner, toplevel, sources, parameters, defines, build_dir, build_args)
        except BaseException:
            # Mark the folder so that a mutant run can tell a build error from a failing test
            (build_dir / "BUILD_FAILED").write_text("build failed\n")
            raise

    # Pin the string hash seed, so that a testbench walking a set of strings runs the same way every time
    extra_env = {"PYTHONHASHSEED": "0", **(extra_env or {})}

    # Narrow the run to the named cocotb tests, as a mutant's catching test asks
    cases = [c for c in os.environ.get("TKY_CASES", "").split(",") if c]
    if cases:
        named = r"(?=.*\.(" + "|".join(cases) + r")$)"
        extra_env["COCOTB_TEST_FILTER"] = named + extra_env.get("COCOTB_TEST_FILTER", "")
        (build_dir / "CASES_MISSING").unlink(missing_ok=True)

    # Give each run of a shared model its own folder and results file
    filter_text = extra_env.get("COCOTB_TEST_FILTER", "")
    run_name = "run_" + hashlib.sha1(f"{test_module}:{filter_text}:{seed}".encode()).hexdigest()[:10]
    results_xml = build_dir / f"results_{run_name}.xml"
    results_xml.unlink(missing_ok=True)
    run_dir = Path(test_dir)
    if filter_text:
        run_dir = run_dir / run_name
    run_dir.mkdir(parents=True, exist_ok=True)
    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    if coverage_dir():
        coverage_dir().mkdir(parents=True, exist_ok=True)
        coverage_file = coverage_dir() / f"{name}_{run_name}.dat"
        coverage_file.unlink(missing_ok=True)
        plusargs.append(f"+verilator+coverage+file+{coverage_file}")
    results = runner.test(
        test_module=test_module,
        hdl_toplevel=toplevel,
        test_dir=str(run_dir),
        build_dir=str(build_dir),
        seed=seed,
        plusargs=plusargs,
        extra_env=extra_env,
        results_xml=str(results_xml),
    )
    _check_results(results, cases, build_dir)


def _from_rtl(path: Path) -> Path:
    """Point a repository RTL path into TKY_RTL_DIR, where a mutant run keeps its copy."""
    try:
        return RTL / path.resolve().relative_to(REPO / "rtl")
    except ValueError:
        return path


def _build(runner, toplevel, sources, parameters, defines, build_dir, build_args):
    # Split the generated functions at 1,000 statements, because gcc takes superlinear time on the 20,000-statement
    # functions of Verilator's default split
    runner.build(
        sources=[str(s) for s in sources],
        includes=[str(RTL)],
        hdl_toplevel=toplevel,
        parameters=parameters or {},
        defines=defines or {},
        build_dir=str(build_dir),
        build_args=[
            "--assert",
            "-Wno-fatal",
            "--x-assign", "unique",
            "--x-initial", "unique",
            "-j", os.environ.get("TKY_JOBS", "4"),
            *(["--coverage-line"] if coverage_dir() else []),
            *(["-CFLAGS", os.environ["TKY_OPT"]] if os.environ.get("TKY_OPT") else []),
            *(build_args or []),
            "--output-split-cfuncs", "1000",
        ],
        timescale=("1ns", "1ps"),
    )


def _check_results(results_xml, named=(), build_dir=None):
    """Fail when the results file is missing, empty, lacks a named test or reports a failure."""
    import xml.etree.ElementTree as ET

    path = Path(results_xml)
    if not path.exists():
        raise AssertionError(f"no results file {path}")
    root = ET.parse(path).getroot()
    cases = list(root.iter("testcase"))

    # Mark the folder, so that a mutant run can tell a missing test from a failing one
    absent = [n for n in named if n not in {c.get("name") for c in cases}]
    if absent and build_dir is not None:
        (build_dir / "CASES_MISSING").write_text(" ".join(absent) + "\n")
    if absent:
        raise AssertionError(f"{path} lacks the named tests {absent}")
    if not cases:
        raise AssertionError(f"{path} holds no test case")
    failed = [c.get("name") for c in cases if c.find("failure") is not None or c.find("error") is not None]
    if failed:
        raise AssertionError(f"failing cocotb tests: {failed}")
