# Predictor table sizes against the interface guide

import re
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]


def defines():
    """Macro values of the shared definitions file."""
    text = (REPO / "rtl" / "tky_lsu_defs.vh").read_text()
    return {m.group(1): int(m.group(2)) for m in re.finditer(r"`define\s+(TKY_\w+)\s+(\d+)\s*$", text, re.M)}


def guide_sizes():
    """Sizes stated in the Parameters section of the interface guide."""
    text = " ".join((REPO / "doc" / "interface.rst").read_text().split())
    found = re.search(r"The predictors hold ([\d,]+) store-set entries and ([\d,]+) alias entries, with (\d+) "
                      r"store sets per context slot, and a ([\d,]+)-entry load-address table, split evenly over "
                      r"(\w+) context slots per thread", text)
    assert found, "the interface guide does not state the predictor table sizes"
    words = {"two": 2, "three": 3, "four": 4, "eight": 8}
    number = [int(g.replace(",", "")) if g[0].isdigit() else words[g] for g in found.groups()]
    return dict(zip(["store_set", "alias", "sets_per_slot", "lap", "slots"], number))


def test_predictor_sizes_match_guide():
    sizes = guide_sizes()
    macro = defines()
    threads = 2
    partitions = threads * macro["TKY_CTX_SLOTS"]
    print(f"guide {sizes}, partitions {partitions}", flush=True)
    assert macro["TKY_CTX_SLOTS"] == sizes["slots"]
    assert macro["TKY_MDP_ENTRIES"] == sizes["store_set"] == sizes["alias"]
    assert 1 << macro["TKY_MDP_IDX_W"] == macro["TKY_MDP_ENTRIES"]
    assert 1 << (macro["TKY_SSID_W"] - macro["TKY_CTX_W"]) == sizes["sets_per_slot"]
    assert macro["TKY_LAP_ENTRIES"] == sizes["lap"]
    assert 1 << macro["TKY_LAP_IDX_W"] == macro["TKY_LAP_ENTRIES"]
    # The architecture's minimum per context slot
    assert sizes["store_set"] // partitions >= 128
    assert sizes["alias"] // partitions >= 128
    assert sizes["lap"] // partitions >= 32
