# Top-level test runner

import os
import subprocess
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "common"))
sys.path.insert(0, str(HERE.parent / "models"))
sys.path.insert(0, str(HERE))

import tky_runner  # noqa: E402

BUILDS = {
    "default": dict(THREADS=2, LQ_DEPTH=64, SQ_DEPTH=48, MSHR_COUNT=16),
    "small": dict(THREADS=1, LQ_DEPTH=32, SQ_DEPTH=24, MSHR_COUNT=8),
}

TEST_MODULES = ["tky_top_tests", "tky_spec_tests", "tky_top_shared_tests", "tky_order_tests",
                "tky_directed_tests", "tky_hang_tests", "tky_flush_tests", "tky_credit_tests",
                "tky_access_tests", "tky_throughput_tests", "tky_lock_evict_tests"]

# Tests of each build
TESTS = {
    "default": ["smoke", "load_to_use", "random_no_stall", "random_bare", "random_sv39",
                "page_cross_second_fault", "dtlb_miss_walks_busy", "sfence_walks_in_flight",
                "same_asid_two_tables", "committed_store_rob_wrap", "flush_while_other_drains",
                "store_commit_load_e1", "drain_same_row", "drain_sweep", "reset_mid_traffic", "l2_error_responses",
                "trace_replay", "throughput", "litmus_message_passing", "litmus_message_passing_fenced",
                "litmus_store_buffering", "litmus_store_buffering_fenced", "litmus_same_address_loads",
                "same_address_loads_current", "registers_reset", "registers_refused", "sticky_store_error",
                "victim_throughput", "victim_throughput_capped", "partition_floor_latency",
                "partition_floor_raise", "counters_exact", "violation_e1", "violation_e2",
                "reclaim_random", "counters_ldld_replay", "counters_order_replay", "store_throughput_two_threads",
                "violation_e3", "violation_wb", "violation_lq", "violation_committed_source_wrap",
                "violation_after_walk", "violation_younger_source", "violation_completion_order",
                "random_speculative", "violation_split_forward", "mdp_ssbd", "mdp_cross_context",
                "mdp_two_stores_one_set", "mdp_clear_with_update", "mdp_context_flush", "mdp_context_switch",
                "mdp_clear_in_merge", "mdp_rare_alias", "controls_effect", "amo_all_ops", "amo_counter_two_threads",
                "amo_reset_mid", "sc_no_reservation", "sc_other_line", "sc_after_other_thread_write",
                "lrsc_loop_vs_miss_stream", "litmus_mp_acq_rel", "litmus_sb_amo", "trace_atomics",
                "amo_snoop_lock_bound", "amo_wbb_and_fill", "lrsc_snoop", "ldld_snoop_between_return_and_commit",
                "lap_snoop_wrong_address", "lap_stride_steady", "lap_mismatch_sent",
                "lap_mismatch_unsent", "lap_flush_repair", "lap_cross_context", "lap_fence_block",
                "lap_dependent_loop", "lap_pointer_mp_drain", "lap_pointer_mp_snoop", "lap_pointer_mp_eviction",
                "ldld_other_line_miss", "ldld_unknown_address",
                "counters_address_prediction", "violation_e3_young_source", "violation_over_parked_load",
                "park_fence_beside_stores", "arbiter_two_threads_one_slot", "mshr_floor_pending",
                "litmus_message_passing_snooped", "amo_lock_runs_out", "miss_stream_oldest_load",
                "park_stores_next_cycle", "flush_fill_offsets", "flush_launch_offsets",
                "flush_store_data_offsets", "flush_atomic_offsets", "commit_beside_snoop", "commit_beside_eviction", "commit_full_lq_store_resolve",
                "queues_full_back_to_back", "pipe_pressure_one_port", "pipe_pressure_both_ports",
                "flush_storm_random", "issue_launch_offsets", "oldest_load_behind_store_misses",
                "mshr_cap_one_miss_retry", "mshr_other_floor_retry", "dispatch_slot_one_alone",
                "reclaim_beside_commits", "reclaim_beside_flush", "counters_launch_done", "counters_split_miss",
                "issue_in_dispatch_cycle", "walk_write_intent_join", "walk_slot_reuse", "walk_slot_after_wrong_path",
                "walk_flushed_store", "lr_read_only_page", "wbb_snoop_shared_then_invalidate",
                "evict_beside_locked_way", "evict_waits_for_lock", "throughput_other_pages", "forward_synonym",
                "lock_evict_lr"],
    "small": ["smoke", "counters_exact", "load_to_use", "random_no_stall", "random_bare", "reset_mid_traffic",
              "counters_ldld_replay", "counters_order_replay",
              "litmus_same_address_loads", "same_address_loads_current", "registers_reset", "registers_refused",
              "sticky_store_error", "violation_e1", "violation_e2", "violation_e3", "violation_wb",
              "violation_lq", "violation_committed_source_wrap", "violation_after_walk",
              "violation_younger_source", "violation_completion_order", "random_speculative",
              "violation_split_forward", "mdp_ssbd", "mdp_cross_context", "mdp_two_stores_one_set",
              "mdp_clear_with_update", "mdp_context_flush", "mdp_context_switch", "mdp_clear_in_merge",
              "mdp_rare_alias", "controls_effect",
              "amo_all_ops", "amo_reset_mid", "sc_no_reservation", "sc_other_line", "trace_atomics",
              "amo_snoop_lock_bound", "amo_wbb_and_fill", "lrsc_snoop", "ldld_snoop_between_return_and_commit",
              "lap_snoop_wrong_address", "lap_stride_steady", "lap_mismatch_sent",
              "lap_mismatch_unsent", "lap_flush_repair", "lap_cross_context", "lap_fence_block",
              "lap_dependent_loop", "lap_pointer_mp_snoop", "lap_pointer_mp_eviction", "ldld_other_line_miss",
              "ldld_unknown_address",
              "counters_address_prediction", "violation_e3_young_source", "violation_over_parked_load",
              "park_fence_beside_stores", "park_stores_next_cycle",
              "flush_fill_offsets", "flush_launch_offsets", "flush_store_data_offsets", "flush_atomic_offsets",
              "commit_beside_snoop", "commit_beside_eviction", "commit_full_lq_store_resolve",
              "queues_full_back_to_back", "pipe_pressure_one_port", "pipe_pressure_both_ports",
              "flush_storm_random", "issue_launch_offsets", "oldest_load_behind_store_misses",
              "mshr_cap_one_miss_retry", "counters_launch_done", "counters_split_miss",
              "issue_in_dispatch_cycle", "walk_write_intent_join", "walk_slot_reuse", "walk_slot_after_wrong_path",
              "walk_flushed_store", "lr_read_only_page", "wbb_snoop_shared_then_invalidate", "forward_synonym"],
}

# Each known issue runs in a simulation of its own, because a bound checker that fires stops the
# simulator and would take the tests after it down too
ALIAS_ISSUE = ("with the store distance, wait confidence and sticky count, loads of histogram, memmove_short and "
               "linked_list still wait for their store sets in iterations in which they do not alias: the "
               "early-issue share is 78.1% default (79.1% at best) and 80.1% small against 85%, with 2.00 and 1.90 replays per "
               "1,000 loads; the predictor study reaches about 81% with the kept rule and 98% only with a perfect "
               "predictor")
SPECULATION_TESTS = {
    "alias_traces": ALIAS_ISSUE,
    "mdp_distance_change": "the second call (distance 4) violates, where the predictor model's timing issues its "
                           "loads late enough not to; that violation is fresh and the load is already sticky from "
                           "the burst of the first call, so the kept rule freezes the distance and the later calls "
                           "wait for the whole set",
}
AMO_RETRY_ISSUE = ("no AMO write pass has come back to read its line again after its lock ran out: 64 AMOs of "
                   "both threads beside snoops of their lines and sets and the other thread's misses to their sets "
                   "gave none; amo_lock_runs_out reaches that retry by timing seven fills to the AMO's set")
AMO_LOCK_EVICT_ISSUE = ("no eviction has met an AMO lock in C1, so none has waited for one: the atomic's write "
                        "pass goes ahead of evictions and follows its read pass at once, and an eviction offered "
                        "to the set with its other seven ways reserved while the lock is held enters the control "
                        "pipe only after the write pass")
KNOWN_ISSUES = {
    ("default", "amo_retry_flood"): AMO_RETRY_ISSUE,
    ("default", "lock_evict_amo"): AMO_LOCK_EVICT_ISSUE,
}
for _build in BUILDS:
    KNOWN_ISSUES.update({(_build, test): reason for test, reason in SPECULATION_TESTS.items()})


def sources():
    """RTL of the top plus the bound checkers of every module in it."""
    rtl, _ = tky_runner.read_filelist("tky_lsu.f")
    checkers = HERE.parent / "sva"
    listed = {path.name for path in rtl}
    extra = [checkers / "tky_lsu_sva.sv"]
    for path in rtl:
        checker = checkers / f"{path.stem}_sva.sv"
        if path.suffix == ".v" and checker.exists() and checker.name not in listed and checker not in extra:
            extra.append(checker)
    return rtl + extra


def build_traces(folder, target="traces", found="*.trace"):
    """Build the RV64 reference traces when they are missing; the trace tests fail without them."""
    if any(folder.glob(found)):
        return
    print(f"building reference traces in {folder}", flush=True)
    subprocess.run(["make", "-f", str(HERE.parent / "tests" / "traces.mk"), f"TRACE_BUILD={folder}", target],
                   cwd=tky_runner.REPO, check=False)


def selected_tests(names):
    selected = os.environ.get("TKY_TOP_TESTS")
    return [t for t in names if not selected or t in selected.split(",")]


def run_build(build, tests):
    parameters = BUILDS[build]
    trace_dir = Path(os.environ.get("TKY_TRACE_DIR", tky_runner.build_root() / "tests"))
    if "trace_replay" in tests or "alias_traces" in tests:
        build_traces(trace_dir)
    if "trace_atomics" in tests:
        build_traces(trace_dir, "atomic_traces", "atomics/*.trace")
    print(f"{build} build {parameters}: {', '.join(tests)}", flush=True)
    tky_runner.run(
        toplevel="tky_lsu",
        sources=sources(),
        test_module=TEST_MODULES,
        test_dir=tky_runner.build_root() / f"tky_lsu_{build}_run",
        parameters=parameters,
        tag=build,
        seed=int(os.environ.get("TKY_SEED", "1")),
        extra_env={
            "COCOTB_TEST_FILTER": "^(" + "|".join(TEST_MODULES) + ")\\.(" + "|".join(tests) + ")$",
            "TKY_TRACE_DIR": str(trace_dir),
            "TKY_THREADS": str(parameters["THREADS"]),
            "TKY_LQ_DEPTH": str(parameters["LQ_DEPTH"]),
            "TKY_SQ_DEPTH": str(parameters["SQ_DEPTH"]),
            "TKY_MSHR_COUNT": str(parameters["MSHR_COUNT"]),
            "TKY_SEED": os.environ.get("TKY_SEED", "1"),
        },
    )


# Each test runs in a simulation of its own on the shared model of its build
@pytest.mark.parametrize("build,test", [(build, test) for build in BUILDS for test in TESTS[build]],
                         ids=[f"{build}-{test}" for build in BUILDS for test in TESTS[build]])
def test_top(build, test):
    if not selected_tests([test]):
        pytest.skip(f"{test} not selected")
    run_build(build, [test])


@pytest.mark.parametrize("build,test", [
    pytest.param(build, test, marks=pytest.mark.xfail(strict=True, reason=reason), id=f"{build}-{test}")
    for (build, test), reason in KNOWN_ISSUES.items()])
def test_top_known_issue(build, test):
    if not selected_tests([test]):
        pytest.skip(f"{test} not selected")
    run_build(build, [test])


# Start-up from other random initial states
STARTUP_SEEDS = range(2, 13)


@pytest.mark.parametrize("build,seed", [(build, seed) for build in BUILDS for seed in STARTUP_SEEDS],
                         ids=[f"{build}-smoke-seed{seed}" for build in BUILDS for seed in STARTUP_SEEDS])
def test_top_startup(build, seed, monkeypatch):
    if not selected_tests(["smoke"]):
        pytest.skip("smoke not selected")
    monkeypatch.setenv("TKY_SEED", str(seed))
    run_build(build, ["smoke"])
