"""Put the shared testbench folders on the import path, and mark the long runs."""

import os
import sys
from pathlib import Path

import pytest

DV = Path(__file__).resolve().parent
REPO = DV.parent
for folder in ("common", "models"):
    sys.path.insert(0, str(DV / folder))

# Runs kept out of make test, each with its reason; make test-long runs them
LONG_RUNS = {
    "dv/top/test_top.py::test_top_known_issue[default-alias_traces]":
        "early-issue figure over the nine trace programs, an expected failure that takes over three minutes",
    "dv/top/test_top.py::test_top_known_issue[small-alias_traces]":
        "the same figure on the small build",
    "dv/top/test_top.py::test_top_known_issue[default-amo_retry_flood]":
        "an expected failure that floods fills and snoops around 64 atomics for over a minute",
}


def pytest_addoption(parser):
    parser.addoption("--cases", default="",
                     help="comma-separated cocotb tests to run in each simulation, for a mutant's catching test")


def pytest_configure(config):
    config.addinivalue_line("markers", "long: a run kept out of make test, run by make test-long")
    cases = config.getoption("--cases")
    if cases:
        os.environ["TKY_CASES"] = cases


def _node_id(item):
    return f"{item.path.resolve().relative_to(REPO).as_posix()}::{item.name}"


@pytest.hookimpl(tryfirst=True)
def pytest_collection_modifyitems(config, items):
    collected = {_node_id(item): item for item in items}
    files = {node.split("::")[0] for node in collected}

    # Fail on a listed run that a whole-file collection misses, so a renamed test cannot drop out
    whole_files = not config.getoption("keyword") and all("::" not in arg for arg in config.args)
    missing = [node for node in LONG_RUNS if node.split("::")[0] in files and node not in collected]
    if whole_files and missing:
        raise pytest.UsageError(f"long runs not found: {', '.join(missing)}")
    for node, item in collected.items():
        if node in LONG_RUNS:
            item.add_marker(pytest.mark.long)
