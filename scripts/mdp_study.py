#!/usr/bin/env python3
"""Dependence predictor study on the aliasing trace set."""

import argparse
import itertools
import multiprocessing
import os
import random
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
for folder in ("dv/top", "dv/models", "dv/common"):
    sys.path.insert(0, str(REPO / folder))

from tky_mdp_model import MdpConfig, MdpModel  # noqa: E402
from tky_mdp_timing import BUILDS, TimingModel  # noqa: E402
from tky_top_tests import SEED, parse_trace  # noqa: E402

SHARE_TARGET = 0.85
REPLAY_TARGET = 2.0
WARMUP_LOADS = 1000
ROUND_GAP = 40


def trace_list(folder):
    traces = sorted(Path(folder).glob("*.trace"))
    if not traces:
        raise SystemExit(f"no reference traces in {folder} (run make traces)")
    return traces


def run_traces(traces, build, config, seed=SEED):
    """Run the trace set as alias_traces does and return the per-program runs and the total figures."""
    model = TimingModel(build, MdpModel(config, threads=build.threads), seed=seed + 5)
    rng = random.Random(seed * 131)
    queue = list(traces)
    if build.threads > 1 and len(queue) % 2:
        queue.append(queue[0])
    runs = []
    round_index = 0
    while queue:
        batch = [queue.pop(0) for _ in range(min(build.threads, len(queue)))]
        for tid, path in enumerate(batch):
            _, _, ops = parse_trace(path)

            # Draw the operand delays in the order of the top-level test
            for op in ops:
                if op.kind == "store":
                    op.addr_delay = rng.randint(6, 24)
                    op.data_delay = rng.randint(0, 24)
                elif op.kind == "load":
                    op.delay = rng.randint(0, 4)
            for index, op in enumerate(ops):
                op.index = index
            model.load_program(tid, ops, round_index)
        first, last = model.run()
        runs += [(round_index, tid, path.stem, first, last) for tid, path in enumerate(batch)]
        model.idle(ROUND_GAP)
        round_index += 1
    programs = []
    for round_number, tid, name, first, last in runs:
        figures = model.figures(WARMUP_LOADS, tid=tid, first_cycle=first, last_cycle=last)
        programs.append(dict(name=name, round=round_number, tid=tid, **figures))
    return programs, model.figures(WARMUP_LOADS), model


def sweep_settings():
    """Every full-rule setting of the sweep, smallest first: flop bits per entry, then the sticky count."""
    settings = []
    for distance, confidence, sticky in itertools.product((2, 3, 4), (2, 3, 4), (1, 2, 3)):
        top = (1 << confidence) - 1
        for step in sorted({1, 2, (top + 1) // 2}):
            for threshold in sorted({1, (top + 1) // 2, top}):
                settings.append(MdpConfig(distance_bits=distance, confidence_bits=confidence, confidence_step=step,
                                          threshold=threshold, sticky_count=sticky))
    return sorted(settings, key=lambda c: (entry_bits(c), c.sticky_count, c.confidence_step, c.threshold))


def entry_bits(config):
    """Flops per entry: distance, confidence and the violation count below the sticky bit."""
    return config.distance_bits + config.confidence_bits + max(config.sticky_count - 1, 0).bit_length()


def evaluate(job):
    """Totals of one setting on both builds."""
    traces, config, seed = job
    result = {}
    for name, build in BUILDS.items():
        _, total, _ = run_traces(traces, build, config, seed)
        result[name] = total
    return config, seed, result


def meets(total):
    return total["share"] is not None and total["share"] >= SHARE_TARGET and total["per_thousand"] <= REPLAY_TARGET


def percent(value):
    return "none met" if value is None else f"{100 * value:.1f}%"


def rate(value):
    return "n/a" if value is None else f"{value:.2f}"


def report_programs(label, programs, total):
    print(f"{label}:")
    for run in programs:
        print(f"  {run['name']:<20} round {run['round']} thread {run['tid']}: {run['loads']} loads, "
              f"{run['early']} of {run['candidates']} early ({percent(run['share'])}), {run['violations']} "
              f"violation replays ({rate(run['per_thousand'])} per 1,000 loads)")
    print(f"  total: {total['loads']} loads, {total['early']} of {total['candidates']} early "
          f"({percent(total['share'])}), {total['violations']} violation replays "
          f"({rate(total['per_thousand'])} per 1,000 loads)", flush=True)


NAMED = [
    ("Today's rule", MdpConfig.today()),
    ("Distance only", MdpConfig(distance_bits=3, confidence_bits=0, sticky_count=0)),
    ("Confidence only", MdpConfig(distance_bits=0, confidence_bits=2, sticky_count=0)),
    ("Confidence and sticky bit", MdpConfig(distance_bits=0, confidence_bits=2, sticky_count=2)),
    ("All three", MdpConfig(distance_bits=3, confidence_bits=2, sticky_count=2)),
]


def rst_table(header, rows):
    widths = [max(len(str(cell)) for cell in column) for column in zip(header, *rows)]
    rule = "  ".join("=" * width for width in widths)
    lines = [rule, "  ".join(str(cell).ljust(width) for cell, width in zip(header, widths)).rstrip(), rule]
    lines += ["  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)).rstrip() for row in rows]
    return "\n".join(lines + [rule])


def total_cells(result):
    cells = []
    for name in BUILDS:
        cells += [percent(result[name]["share"]), rate(result[name]["per_thousand"])]
    return cells


def run_jobs(jobs, workers):
    if workers <= 1:
        return [evaluate(job) for job in jobs]
    with multiprocessing.Pool(workers) as pool:
        return pool.map(evaluate, jobs, chunksize=1)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--traces", default=os.environ.get("TKY_TRACE_DIR", str(REPO / "build" / "traces")))
    parser.add_argument("--out", default=str(REPO / "build" / "mdp_study"))
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("JOBS", "2")))
    parser.add_argument("--seeds", type=int, default=4, help="seeds for the robustness check of the kept setting")
    parser.add_argument("--quick", action="store_true", help="named rules only, no sweep")
    arguments = parser.parse_args()
    traces = trace_list(arguments.traces)
    out = Path(arguments.out)
    out.mkdir(parents=True, exist_ok=True)
    header = ["Rule", "Early, default", "Replays/1,000 default", "Early, small", "Replays/1,000 small"]

    # Run the named rules
    print(f"mdp-study: {len(traces)} traces from {arguments.traces}", flush=True)
    named = run_jobs([(traces, config, SEED) for _, config in NAMED], arguments.jobs)
    rows = []
    for (label, config), (_, _, result) in zip(NAMED, named):
        print(f"mdp-study: {label} ({config.label()}): " + ", ".join(total_cells(result)), flush=True)
        rows.append([label] + total_cells(result))
    kept = None
    if not arguments.quick:

        # Sweep the full rule, smallest setting first
        settings = sweep_settings()
        print(f"mdp-study: sweeping {len(settings)} settings", flush=True)
        sweep = []
        with open(out / "sweep.txt", "w") as log:
            for index in range(0, len(settings), arguments.jobs * 4):
                batch = run_jobs([(traces, c, SEED) for c in settings[index:index + arguments.jobs * 4]],
                                 arguments.jobs)
                for config, _, result in batch:
                    ok = all(meets(result[name]) for name in BUILDS)
                    line = f"{config.label()} bits {entry_bits(config)}: " + ", ".join(total_cells(result)) + \
                        (" meets" if ok else "")
                    print(f"mdp-study: {line}", flush=True)
                    log.write(line + "\n")
                    sweep.append((config, result, ok))
        passing = [entry for entry in sweep if entry[2]]
        if passing:
            kept = passing[0][0]
            rows.append([f"Kept ({kept.label()})"] + total_cells(passing[0][1]))
        else:
            print("mdp-study: no setting meets both figures on both builds", flush=True)

        # Best setting of each width pair
        best = {}
        for config, result, ok in sweep:
            key = (config.distance_bits, config.confidence_bits)
            score = (ok, min(result[name]["share"] for name in BUILDS),
                     -max(result[name]["per_thousand"] for name in BUILDS))
            if key not in best or score > best[key][0]:
                best[key] = (score, config, result)
        width_rows = [[str(d), str(c), f"step {config.confidence_step}, threshold {config.threshold}, "
                       f"sticky {config.sticky_count}"] + total_cells(result) + ["yes" if score[0] else "no"]
                      for (d, c), (score, config, result) in sorted(best.items())]
        (out / "widths.rst").write_text(rst_table(
            ["Distance bits", "Confidence bits", "Best setting"] + header[1:] + ["Meets"], width_rows) + "\n")
    (out / "rules.rst").write_text(rst_table(header, rows) + "\n")
    print(rst_table(header, rows))

    # Report each program under today's rule and the kept setting
    if kept is not None:
        per_program = {}
        for label, config in (("today", MdpConfig.today()), ("kept", kept)):
            for name, build in BUILDS.items():
                programs, total, _ = run_traces(traces, build, config)
                report_programs(f"{name} build, {config.label()}", programs, total)
                per_program[(label, name)] = programs
        program_rows = []
        for index, run in enumerate(per_program[("kept", "default")]):
            small = [r for r in per_program[("kept", "small")] if r["name"] == run["name"]]
            today = per_program[("today", "default")][index]
            cells = [f"``{run['name']}`` (thread {run['tid']})", percent(today["share"]), rate(today["per_thousand"]),
                     percent(run["share"]), rate(run["per_thousand"])]
            cells += [percent(small[0]["share"]), rate(small[0]["per_thousand"])] if small and run["round"] < 4 or \
                (small and run["tid"] == 0) else ["", ""]
            program_rows.append(cells)
        program_table = rst_table(["Program", "Today, default", "Replays", "Kept, default", "Replays",
                                   "Kept, small", "Replays"], program_rows)
        (out / "programs.rst").write_text(program_table + "\n")
        print(program_table)

        # Check the kept setting on other seeds
        seeds = run_jobs([(traces, kept, SEED + n) for n in range(1, arguments.seeds)], arguments.jobs)
        for config, seed, result in seeds:
            ok = all(meets(result[name]) for name in BUILDS)
            print(f"mdp-study: kept setting, seed {seed}: " + ", ".join(total_cells(result)) +
                  (" meets" if ok else " misses"), flush=True)
    print(f"mdp-study: tables in {out}")


if __name__ == "__main__":
    main()
