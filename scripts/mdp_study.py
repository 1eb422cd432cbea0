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


def held_instances(config):
    """Held instances without overlap that bring a raised confidence below the threshold. A step and a
    threshold act on the rule only through this number."""
    top = (1 << config.confidence_bits) - 1
    return -(-(top - config.threshold + 1) // config.confidence_step)


def sweep_settings():
    """The sweep, smallest setting first: flop bits per entry, then the sticky count. Each number of held
    instances is run with the narrowest confidence that gives it, at step one. With a sticky count of one
    the first violation holds the load for good, so its confidence does not matter."""
    settings = []
    for distance, sticky, freeze in itertools.product((2, 3, 4), (1, 2, 3), (False, True)):
        for held in ((3,) if sticky == 1 else (1, 2, 3, 7, 15)):
            confidence = max(2, held.bit_length())
            settings.append(MdpConfig(distance_bits=distance, confidence_bits=confidence,
                                      threshold=(1 << confidence) - held, sticky_count=sticky,
                                      sticky_freeze=freeze, freeze_once=freeze))
    return sorted(settings, key=lambda c: (entry_bits(c), c.sticky_count, held_instances(c), c.sticky_freeze))


def entry_bits(config):
    """Flops per entry: distance, confidence, the violation count below the sticky bit and the bit that
    keeps the distance unknown after a violation of a sticky load."""
    return (config.distance_bits + config.confidence_bits + max(config.sticky_count - 1, 0).bit_length()
            + int(config.sticky_freeze) + int(config.sticky_freeze and config.freeze_once))


def evaluate(job):
    """Totals of one setting on both builds."""
    traces, config, seed = job
    result = {}
    for name, build in BUILDS.items():
        _, total, _ = run_traces(traces, build, config, seed)
        result[name] = total
    return config, seed, result


def rank(result, config, slack=1.0):
    """Order of preference: the smallest setting that meets both figures on both builds, then settings
    within the replay target (with some slack for a single seed) by their lower early share in half
    points, then by their higher replay rate, so that a tie goes to the larger margin, then by size."""
    both = all(meets(result[name]) for name in BUILDS)
    within = all(result[name]["per_thousand"] <= REPLAY_TARGET * slack for name in BUILDS)
    early = round(200 * min(result[name]["share"] or 0.0 for name in BUILDS)) / 200
    replays = round(max(result[name]["per_thousand"] for name in BUILDS), 1)
    return (not both, entry_bits(config) if both else 0, not within, -early, replays, entry_bits(config))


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
    ("Perfect predictor", MdpConfig.perfect()),
    ("Today's rule", MdpConfig.today()),
    ("Distance only", MdpConfig(distance_bits=3, confidence_bits=0, threshold=1, sticky_count=0,
                                sticky_freeze=False)),
    ("Confidence only", MdpConfig(distance_bits=0, confidence_bits=2, threshold=1, sticky_count=0,
                                  sticky_freeze=False)),
    ("Confidence and sticky bit", MdpConfig(distance_bits=0, confidence_bits=2, threshold=1, sticky_count=2,
                                            sticky_freeze=False)),
    ("All three", MdpConfig(distance_bits=3, confidence_bits=2, threshold=1, sticky_count=2, sticky_freeze=False,
                            freeze_once=False)),
    ("All three, distance frozen after any sticky violation",
     MdpConfig(distance_bits=3, confidence_bits=2, threshold=1, sticky_count=2, sticky_freeze=True,
               freeze_once=False)),
    ("All three, distance frozen after a fresh sticky violation",
     MdpConfig(distance_bits=3, confidence_bits=2, threshold=1, sticky_count=2, sticky_freeze=True,
               freeze_once=True)),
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


def rule_cells(result):
    cells = []
    for name in BUILDS:
        cells += [percent(result[name]["share"]), rate(result[name]["per_thousand"]),
                  percent(result[name]["contention"])]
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
    parser.add_argument("--seeds", type=int, default=4, help="seeds for the shortlist")
    parser.add_argument("--shortlist", type=int, default=6)
    parser.add_argument("--quick", action="store_true", help="named rules only, no sweep")
    arguments = parser.parse_args()
    traces = trace_list(arguments.traces)
    out = Path(arguments.out)
    out.mkdir(parents=True, exist_ok=True)
    header = ["Rule", "Early, default", "Replays/1,000 default", "Early, small", "Replays/1,000 small"]
    rule_header = ["Rule", "Early, default", "Replays/1,000 default", "Lost to contention, default",
                   "Early, small", "Replays/1,000 small", "Lost to contention, small"]

    # Run the named rules
    print(f"mdp-study: {len(traces)} traces from {arguments.traces}", flush=True)
    named = run_jobs([(traces, config, SEED) for _, config in NAMED], arguments.jobs)
    rows = []
    for (label, config), (_, _, result) in zip(NAMED, named):
        print(f"mdp-study: {label} ({config.label()}): " + ", ".join(total_cells(result)), flush=True)
        rows.append([label] + rule_cells(result))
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
        # Check a shortlist on more seeds and keep the smallest setting whose mean meets both figures, else
        # the one with the highest early share among those within the replay target
        passing = [entry for entry in sweep if entry[2]]
        shortlist = sorted(sweep, key=lambda entry: rank(entry[1], entry[0], slack=1.1))[:arguments.shortlist]
        jobs = [(traces, config, SEED + n) for config, _, _ in shortlist for n in range(1, arguments.seeds)]
        means = {config: {name: dict(result[name]) for name in BUILDS} for config, result, _ in shortlist}
        for config, seed, result in run_jobs(jobs, arguments.jobs):
            for name in BUILDS:
                for key in ("share", "per_thousand"):
                    means[config][name][key] += result[name][key]
        for config in means:
            for name in BUILDS:
                for key in ("share", "per_thousand"):
                    means[config][name][key] /= arguments.seeds
            ok = all(meets(means[config][name]) for name in BUILDS)
            print(f"mdp-study: {config.label()} over {arguments.seeds} seeds: " + ", ".join(total_cells(means[config]))
                  + (" meets" if ok else ""), flush=True)
        ranked = sorted(means, key=lambda config: rank(means[config], config))
        if ranked:
            kept = ranked[0]
            kept_row = [f"Kept ({kept.label()}), mean of {arguments.seeds} seeds"] + total_cells(means[kept])
        if not passing:
            print("mdp-study: no setting meets both figures on both builds", flush=True)

        # Best setting of each width pair, in the same order of preference
        best = {}
        for config, result, ok in sweep:
            key = (config.distance_bits, config.confidence_bits)
            if key not in best or rank(result, config, slack=1.1) < rank(best[key][1], best[key][0], slack=1.1):
                best[key] = (config, result)
        width_rows = []
        for (d, c), (config, result) in sorted(best.items()):
            text = f"step {config.confidence_step}, threshold {config.threshold}, sticky {config.sticky_count}"
            text += ", frozen" if config.sticky_freeze else ""
            width_rows.append([str(d), str(c), text] + total_cells(result))
        (out / "widths.rst").write_text(rst_table(
            ["Distance bits", "Confidence bits", "Best setting"] + header[1:], width_rows) + "\n")
        print(rst_table(["Distance bits", "Confidence bits", "Best setting"] + header[1:], width_rows))
    (out / "rules.rst").write_text(rst_table(rule_header, rows) + "\n")
    print(rst_table(rule_header, rows))
    if kept is not None:
        (out / "kept.rst").write_text(rst_table(header, [kept_row]) + "\n")
        print(rst_table(header, [kept_row]))

    # Report each program under today's rule and the kept setting
    if kept is not None:
        per_program = {}
        for label, config in (("today", MdpConfig.today()), ("kept", kept)):
            for name, build in BUILDS.items():
                programs, total, _ = run_traces(traces, build, config)
                report_programs(f"{name} build, {config.label()}", programs, total)
                per_program[(label, name)] = programs
        program_rows = []
        shown = set()
        for index, run in enumerate(per_program[("kept", "default")]):
            cells = [f"``{run['name']}``, thread {run['tid']}"]
            for label in ("today", "kept"):
                other = per_program[(label, "default")][index]
                cells += [percent(other["share"]), rate(other["per_thousand"])]
            for label in ("today", "kept"):
                small = [r for r in per_program[(label, "small")] if r["name"] == run["name"]]
                cells += [percent(small[0]["share"]), rate(small[0]["per_thousand"])] \
                    if small and run["name"] not in shown else ["", ""]
            shown.add(run["name"])
            program_rows.append(cells)
        program_table = rst_table(["Program", "Today, default", "Replays", "Kept, default", "Replays",
                                   "Today, small", "Replays", "Kept, small", "Replays"], program_rows)
        (out / "programs.rst").write_text(program_table + "\n")
        print(program_table)

    print(f"mdp-study: tables in {out}")


if __name__ == "__main__":
    main()
