#!/usr/bin/env python3
"""Draw one-line RTL faults into the mutant table, and run them against their catching tests."""

import argparse
import csv
import glob
import os
import re
import shutil
import signal
import subprocess
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parents[1]
TABLE = REPO / "dv" / "mutants" / "mutants.tsv"
WAIVERS = REPO / "dv" / "mutants" / "waivers.tsv"
OPEN = REPO / "dv" / "mutants" / "open.tsv"
EQUIVALENT = REPO / "dv" / "mutants" / "equivalent.tsv"
CASES = REPO / "dv" / "mutants" / "cases.tsv"
MAX_WAIVERS = 2
TIME_LIMIT = 1800
PROOF_LIMIT = 1200
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test"]

# Fault operators, tried in this order on a drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" & ", " | "),
    (" | ", " & "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" + ", " - "),
    (" - ", " + "),
    (" < ", " >= "),
    (" >= ", " < "),
    ("~", ""),
    ("!", ""),
]

# Units, their files and the test that should catch a fault in them
UNITS = {
    "alloc": (["tky_alloc.v", "tky_alloc_pool.v", "tky_alloc_credit.v"],
              "dv/unit/alloc/test_alloc.py::test_alloc"),
    "lq": (["tky_lq_entry.v", "tky_lq_wait.v", "tky_lq_addr.v", "tky_lq_pick.v"], "dv/unit/lq/test_lq.py::test_lq"),
    "ld_pipe": (["tky_agu.v", "tky_pipe_arb.v", "tky_ld_pipe.v"],
                "dv/unit/ld_pipe/test_ld_pipe.py::test_ld_pipe[2]"),
    "dtlb": (["tky_dtlb_table.v", "tky_dtlb_port.v"], "dv/unit/dtlb/test_dtlb.py::test_dtlb"),
    "tlb_miss": (["tky_tlb_miss.v"], "dv/unit/tlb_miss/test_tlb_miss.py::test_tlb_miss"),
    "csr": (["tky_csr.v"], "dv/unit/csr/test_csr.py::test_csr"),
    "st_pipe": (["tky_st_pipe.v"], "dv/unit/st_path/test_st_path.py::test_st_pipe"),
    "sq_csb": (["tky_sq_state.v", "tky_sq_addr.v", "tky_sq_data.v", "tky_sq_age.v", "tky_sq_fwd.v",
                "tky_sq_copy.v", "tky_csb_merge.v", "tky_csb_thread.v"],
               "dv/unit/sqcsb/test_sqcsb.py::test_sqcsb[2-24-42]"),
    "l1_arrays": (["tky_l1_tag.v", "tky_l1_data.v", "tky_l1_state.v", "tky_ram_1r1w.v"],
                  "dv/unit/l1_arrays/test_l1_arrays.py"),
    "mem": (["tky_l1_ctrl.v", "tky_l1_ctrl_arb.v", "tky_mshr.v", "tky_wbb.v", "tky_l2_if.v"],
            "dv/unit/mem/test_mem.py::test_mem"),
    "viol": (["tky_lq_viol.v", "tky_rpl.v", "tky_lq_exec_half.v", "tky_index_select.v"], "dv/unit/viol"),
    "mdp": (["tky_mdp_*.v", "tky_ctx.v"], "dv/unit/mdp"),
    "lap": (["tky_lap_*.v", "tky_lq_pred_*.v"], "dv/unit/lap"),
    "order": (["tky_lq_order_half.v", "tky_lq_order_pick.v", "tky_rpl_ldld.v"], "dv/unit/lq_order"),
    "amo": (["tky_amo*.v"],
            "dv/unit/mem/test_mem.py::test_mem dv/unit/sqcsb/test_sqcsb.py::test_sqcsb[2-24-42]"),
    "reclaim": (["tky_alloc_reclaim.v", "tky_lq_reclaim.v", "tky_sq_reclaim.v"], "dv/unit/alloc"),
}

CONTROL = re.compile(r"\b(if|case)\b|valid|ready|take|kill|flush|busy|state|park|wake|credit|done|"
                     r"retry|full|empty|grant|hold|stall|block|pick")


def unit_files(unit):
    """Return the RTL file names of a unit, expanding its wildcards."""
    names = []
    for pattern in UNITS[unit][0]:
        found = sorted(Path(p).name for p in glob.glob(str(REPO / "rtl" / pattern)))
        names += [n for n in found if n not in names]
    return names


def candidate_lines(units):
    """Yield (unit, kind, file, line number, text) for every line a fault operator applies to."""
    for unit in units:
        for name in unit_files(unit):
            path = REPO / "rtl" / name
            for number, text in enumerate(path.read_text().splitlines(), start=1):
                code = text.split("//")[0]
                stripped = code.strip()
                if not stripped or stripped.startswith(("input", "output", "wire", "reg", "parameter",
                                                        "localparam", "`", "module", "genvar")):
                    continue
                # Loop bounds and steps would only stop the elaboration, so they are not drawn
                if re.match(r"(for|while)\b", stripped) or "end" == stripped:
                    continue
                if not any(old in code for old, _ in OPERATORS):
                    continue
                kind = "control" if CONTROL.search(code) else "data"
                yield unit, kind, f"rtl/{name}", number, text


def apply_operator(text):
    code, sep, comment = text.partition("//")
    for old, new in OPERATORS:
        if old in code:
            return code.replace(old, new, 1) + sep + comment
    return None


def shuffled(items, seed):
    """Shuffle with coreutils shuf and a fixed random source, so the draw can be repeated."""
    source = REPO / "build" / "mutants" / "random_source"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes((seed.encode() * 4096)[:65536])
    text = "\n".join(str(i) for i in range(len(items)))
    out = subprocess.run(["shuf", f"--random-source={source}"], input=text, capture_output=True,
                         text=True, check=True).stdout.split()
    return [items[int(i)] for i in out]


NOTE = "# Deliberate test bugs, each applied to a copy of the RTL and run against its catching test\n"


def read_tsv(path):
    """Return the rows of a tab-separated file, skipping its comment lines."""
    if not path.exists():
        return []
    with path.open() as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def read_table():
    return read_tsv(TABLE)


def draw(units, count, seed, top_up=False):
    rows = read_table()
    drawn = sorted({r["unit"] for r in rows} & set(units))
    if top_up:
        # Add rows to one unit until it holds count, never changing the rows it has
        if len(units) != 1:
            print("mutants: --top-up takes one unit")
            return 1
        count -= sum(1 for r in rows if r["unit"] == units[0])
        if count <= 0:
            print(f"mutants: {units[0]} already holds enough rows, nothing added")
            return 0
    elif drawn:
        print(f"mutants: rows already drawn for {', '.join(drawn)}, nothing added")
        return 1
    missing = [u for u in units if not unit_files(u)]
    if missing:
        print(f"mutants: no RTL file yet for {', '.join(missing)}, nothing added")
        return 1
    taken = {(r["file"], r["line"]) for r in rows}
    pool = [c for c in candidate_lines(units) if (c[2], str(c[3])) not in taken]
    control = shuffled([c for c in pool if c[1] == "control"], seed + "-control")
    data = shuffled([c for c in pool if c[1] == "data"], seed + "-data")

    # Fill a short kind from the other one, so that a small unit still gets its count
    want_control = min(count // 2, len(control))
    want_data = min(count - want_control, len(data))
    want_control = min(count - want_data, len(control))
    if (want_control, want_data) != (count // 2, count - count // 2):
        print(f"mutants: pool holds {len(control)} control and {len(data)} data lines, "
              f"drawing {want_control} and {want_data}")
    next_id = max((int(r["id"][1:]) for r in rows), default=0) + 1
    control = control[:want_control]
    data = data[:want_data]
    for unit, kind, name, number, text in control + data:
        new = apply_operator(text)
        rows.append({
            "id": f"M{next_id:02d}",
            "unit": unit,
            "kind": kind,
            "file": name,
            "line": str(number),
            "old": text.strip(),
            "new": new.strip(),
            "test": UNITS[unit][1],
        })
        print(f"mutants: drew M{next_id:02d} {kind} {name}:{number}")
        next_id += 1
    write_table(rows)
    return 0


def locate(row, lines):
    """Return the line number that now holds the row's text, or None when it is gone."""
    number = int(row["line"])
    if number <= len(lines) and lines[number - 1].strip() == row["old"]:
        return number
    matches = [n for n, text in enumerate(lines, start=1) if text.strip() == row["old"]]
    if len(matches) == 1:
        return matches[0]
    if not matches:
        return None

    # Tell repeated text apart by its rank in the latest version of the file that still had
    # the text at the row's line number
    history = subprocess.run(["git", "log", "--format=%H", "-n", "200", "--", row["file"]],
                             cwd=REPO, capture_output=True, text=True).stdout.split()
    for commit in history:
        then = subprocess.run(["git", "show", f"{commit}:{row['file']}"], cwd=REPO,
                              capture_output=True, text=True)
        old_lines = then.stdout.splitlines()
        if number > len(old_lines) or old_lines[number - 1].strip() != row["old"]:
            continue
        old_matches = [n for n, text in enumerate(old_lines, start=1) if text.strip() == row["old"]]
        if len(old_matches) != len(matches):
            return None
        return matches[old_matches.index(number)]
    return None


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with TABLE.open("w", newline="") as handle:
        handle.write(NOTE)
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    print(f"mutants: table holds {len(rows)} rows")


def follow():
    """Move each row's line number to where its unchanged text now stands."""
    rows = read_table()
    gone = []
    for row in rows:
        path = REPO / row["file"]
        found = locate(row, path.read_text().splitlines()) if path.exists() else None
        if found is None:
            print(f"mutants: {row['id']} line gone from {row['file']}:{row['line']}")
            gone.append(row["id"])
        elif found != int(row["line"]):
            print(f"mutants: {row['id']} moved from {row['file']}:{row['line']} to {found}")
            row["line"] = str(found)
    write_table(rows)
    return 1 if gone else 0


def run(units, ids, build, jobs, listed="all", record=None):
    rows = [r for r in read_table() if (not units or r["unit"] in units) and (not ids or r["id"] in ids)]

    # Rows listed as open, waived or equivalent can be left out or run alone
    waived = read_reasons(WAIVERS)
    open_rows = read_reasons(OPEN)
    survivors = set(open_rows) | set(waived) | set(read_reasons(EQUIVALENT))
    if listed == "skip":
        rows = [r for r in rows if r["id"] not in survivors]
    elif listed == "only":
        rows = [r for r in rows if r["id"] in survivors]
    if not rows:
        print("mutants: no row selected")
        return 1
    from concurrent.futures import ThreadPoolExecutor
    proofs = {r["id"]: (r.get("proof") or "eqy").split() for r in read_tsv(EQUIVALENT)}
    cases = read_cases()
    print(f"mutants: running {len(rows)} rows, {sum(r['id'] in proofs for r in rows)} of them through "
          f"their proof, with {jobs} jobs", flush=True)
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        results = list(pool.map(lambda row: run_one(row, build, proofs, cases), rows))
    if record:
        write_kills(record, results)

    # Count each verdict, and fail on every row that is neither killed nor proved, unless it is waived
    killed = [r for r in results if r[1] == "killed"]
    equivalent = [r for r in results if r[1] == "equivalent"]
    waived_rows = [r for r in results if r[1] == "survived" and r[0] in waived]
    failing = [r for r in results if r not in killed + equivalent + waived_rows]
    cpu = sum(r[2] for r in results)
    print(f"mutants: {len(killed)} killed, {len(equivalent)} proved equivalent, {len(waived_rows)} waived, "
          f"{len(failing)} not killed, {cpu:.0f} s of CPU in the rows")
    for mutant, verdict, _, _ in waived_rows:
        print(f"mutants: {mutant} survived, waived: {waived[mutant]}")
    for mutant, verdict, _, _ in failing:
        reason = f", open: {open_rows[mutant]}" if mutant in open_rows else ""
        print(f"mutants: {mutant} {verdict}{reason}")
    stale = [r[0] for r in killed if r[0] in waived or r[0] in open_rows]
    for mutant in stale:
        print(f"mutants: {mutant} is killed, so its entry in {'waivers' if mutant in waived else 'open'}.tsv "
              "is stale")
    if len(waived) > MAX_WAIVERS:
        print(f"mutants: {len(waived)} waivers, more than {MAX_WAIVERS}")
        return 1
    return 1 if failing or stale else 0


def write_kills(path, results):
    """Write the failing cocotb tests of each killed row with their run times, fastest first."""
    with open(path, "w") as handle:
        handle.write("id\tcpu\ttest\tcase\tseconds\n")
        for mutant, verdict, cpu, kills in results:
            for test, case, seconds in sorted(kills, key=lambda k: k[2]):
                handle.write(f"{mutant}\t{cpu:.1f}\t{test}\t{case}\t{seconds:.2f}\n")
    print(f"mutants: failing cases of the killed rows in {path}")


def read_cases():
    """Return the fastest catching test and its cocotb tests of the rows that have them."""
    return {r["id"]: r for r in read_tsv(CASES)}


def read_reasons(path):
    """Return the mutants listed in a two-column file with their reasons."""
    return {r["id"]: r["reason"] for r in read_tsv(path)}


def apply_row(row, build):
    """Copy the RTL and apply one row to the copy, returning the copy's folder or None."""
    work = build / row["id"]
    if work.exists():
        shutil.rmtree(work)
    shutil.copytree(REPO / "rtl", work / "rtl")
    target = work / row["file"]
    lines = target.read_text().splitlines()
    number = locate(row, lines)
    if number is None:
        print(f"mutants: {row['id']} line gone from {row['file']}:{row['line']}")
        return None
    if number != int(row["line"]):
        print(f"mutants: {row['id']} line moved from {row['file']}:{row['line']} to {number}")
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"]
    target.write_text("\n".join(lines) + "\n")
    return work


def run_one(row, build, proofs, cases):
    """Apply one row to a copy of the RTL and run its proof, or else its catching test. Return the row's
    id, its verdict, the CPU seconds of its runs and the cocotb tests that failed."""
    work = apply_row(row, build)
    if work is None:
        return (row["id"], "line gone", 0.0, [])

    # A proved row goes to its proof alone, because no test can kill an equivalent mutant
    if row["id"] in proofs:
        method, *qualifiers = proofs[row["id"]]
        if method == "reset":
            verdict, cpu = prove_from_reset(row, work, qualifiers)
        else:
            verdict, cpu = prove(row, work)
        return (row["id"], verdict, cpu, [])
    env = dict(os.environ, TKY_RTL_DIR=str(work / "rtl"), TKY_BUILD_DIR=str(work / "sim"))

    # Build mutant models without coverage and keep their runs out of the coverage data of make test
    for name in ("TKY_COVERAGE_DIR", "TKY_BINS_DIR"):
        env.pop(name, None)

    # Run only the fastest cocotb test that kills the row, where one is named within its catching test
    tests, options = row["test"].split(), []
    fast = cases.get(row["id"])
    if fast:
        inside = any(fast["test"] == t or fast["test"].startswith(tuple(t.rstrip("/") + tail for tail in "/:["))
                     for t in tests)
        if not inside:
            print(f"mutants: {row['id']} fast test {fast['test']} is not part of {row['test']}", flush=True)
            return (row["id"], "fast test outside its catching test", 0.0, [])
        tests, options = [fast["test"]], [f"--cases={fast['cases']}"]
    print(f"mutants: {row['id']} {row['file']} against {' '.join(tests + options)}", flush=True)
    verdict, cpu = run_limited(row["id"], [sys.executable, "-m", "pytest", "-q", "-x", "-rf", "-p",
                                           "no:cacheprovider", *options, *tests], env,
                               work / "pytest.log", TIME_LIMIT)
    kills = []
    if verdict == "passed":
        verdict = "survived"
    elif verdict == "failed" and any((work / "sim").rglob("BUILD_FAILED")):
        verdict = "build error"
    elif verdict == "failed" and any((work / "sim").rglob("CASES_MISSING")):
        verdict = "named test missing"
    elif verdict == "failed" and not simulated_failure(work):
        verdict = "runner error"
    elif verdict == "failed":
        verdict = "killed"
        kills = failing_cases(work)
    print(f"mutants: {row['id']} {verdict}, {cpu:.0f} s of CPU", flush=True)

    # Drop the model of a killed row, because the models of a whole run fill tens of gigabytes
    if verdict == "killed":
        shutil.rmtree(work / "sim", ignore_errors=True)
    return (row["id"], verdict, cpu, kills)


def simulated_failure(work):
    """Tell whether a cocotb test failed in a simulation, by the summary that cocotb prints at its end. A failure
    before any simulation ran, such as a runner error or a missing results file, leaves no such summary."""
    log = (work / "pytest.log").read_text()
    return re.search(r"\*\*\s+TESTS=\d+\s+PASS=\d+\s+FAIL=[1-9]", log) is not None


def failing_cases(work):
    """Return the pytest item that failed and each cocotb test of it that failed after it had started, with its
    wall-clock seconds. A test that the simulator's stop ended before it started shows no simulated time."""
    log = (work / "pytest.log").read_text()
    items = re.findall(r"^FAILED (\S+)", log, re.MULTILINE)
    if not items:
        return []
    kills = []
    for name, sim_ns, seconds in re.findall(r"\*\*\s+\S+\.(\w+)\s+FAIL\s+([\d.]+)\s+([\d.]+)", log):
        if float(sim_ns) > 0:
            kills.append((items[-1], name, float(seconds)))
    return kills


def run_limited(mutant, command, env, log, limit):
    """Run a command under a wall-clock limit, returning passed, failed or time-out, and its CPU seconds."""
    times = log.with_suffix(".cpu")
    times.unlink(missing_ok=True)
    proc = subprocess.Popen(["/usr/bin/time", "-f", "%U %S", "-o", str(times), *command], cwd=REPO, env=env,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True, start_new_session=True)
    try:
        output, _ = proc.communicate(timeout=limit)
        verdict = "passed" if proc.returncode == 0 else "failed"
    except subprocess.TimeoutExpired:
        # Stop the simulator or solver too, which run in the same process group
        os.killpg(proc.pid, signal.SIGKILL)
        output, _ = proc.communicate()
        print(f"mutants: {mutant} time-out after {limit} s", flush=True)
        verdict = "time-out"
    log.write_text(output)
    try:
        cpu = sum(float(field) for field in times.read_text().split()[-2:])
    except (OSError, ValueError):
        cpu = 0.0
    return verdict, cpu


def prove(row, work):
    """Prove with eqy that the mutated module equals the original, at default parameters."""
    module = Path(row["file"]).stem

    # Read only the module's own file, because yosys needs many GB for some of the others
    config = work / "proof.eqy"
    config.write_text(
        "[gold]\n"
        f"read_verilog -sv -I{REPO / 'rtl'} {REPO / row['file']}\n"
        f"prep -top {module}\n\n"
        "[gate]\n"
        f"read_verilog -sv -I{work / 'rtl'} {work / row['file']}\n"
        f"prep -top {module}\n\n"
        "[strategy sat]\n"
        "use sat\n"
        "depth 5\n")
    print(f"mutants: {row['id']} proving {module} equivalent with eqy", flush=True)
    verdict, cpu = run_limited(row["id"], ["eqy", "-f", "-d", str(work / "proof"), str(config)],
                               dict(os.environ), work / "eqy.log", PROOF_LIMIT)
    verdict = "equivalent" if verdict == "passed" else f"survived, proof {verdict}"
    print(f"mutants: {row['id']} {verdict}, {cpu:.0f} s of CPU", flush=True)
    return verdict, cpu


def prove_from_reset(row, work, qualifiers):
    """Prove the mutated module equal to the original from reset, for a changed reset value that eqy's
    flop matching cannot prove. An OUTPUT=VALID qualifier compares OUTPUT only while VALID is high, and an
    item that starts with -- goes to scripts/reset_equiv.py as it is."""
    module = Path(row["file"]).stem
    command = [sys.executable, str(REPO / "scripts" / "reset_equiv.py"), "--module", module,
               "--gate", str(work / "rtl"), "--work", str(work / "reset_proof"), "--timeout", str(PROOF_LIMIT)]
    for item in qualifiers:
        command += [item] if item.startswith("--") else ["--qualify", item]
    print(f"mutants: {row['id']} proving {module} equivalent from reset", flush=True)
    verdict, cpu = run_limited(row["id"], command, dict(os.environ), work / "reset_equiv.log", 3 * PROOF_LIMIT)
    verdict = "equivalent" if verdict == "passed" else f"survived, proof {verdict}"
    print(f"mutants: {row['id']} {verdict}, {cpu:.0f} s of CPU", flush=True)
    return verdict, cpu


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    draw_cmd = sub.add_parser("draw")
    draw_cmd.add_argument("--unit", action="append", default=[], choices=sorted(UNITS))
    draw_cmd.add_argument("--count", type=int, default=30)
    draw_cmd.add_argument("--seed", default="tokay")
    draw_cmd.add_argument("--top-up", action="store_true",
                          help="add rows to a unit that already has some, until it holds --count")
    sub.add_parser("follow")
    run_cmd = sub.add_parser("run")
    run_cmd.add_argument("--unit", action="append", default=[])
    run_cmd.add_argument("--id", action="append", default=[])
    run_cmd.add_argument("--build", default=str(REPO / "build" / "mutants"))
    run_cmd.add_argument("--jobs", type=int, default=4)
    run_cmd.add_argument("--listed", choices=["all", "skip", "only"], default="all",
                         help="rows listed as open, waived or equivalent: run them too, leave them out, or run only them")
    run_cmd.add_argument("--record", help="file for the failing cocotb tests of each killed row and their times")
    args = parser.parse_args()
    if args.command == "draw":
        return draw(args.unit or list(UNITS), args.count, args.seed, args.top_up)
    if args.command == "follow":
        return follow()
    return run(args.unit, args.id, Path(args.build).resolve(), args.jobs, args.listed, args.record)


if __name__ == "__main__":
    sys.exit(main())
