#!/usr/bin/env python3
from __future__ import annotations

import argparse
import bisect
import json
import os
import pickle
import re
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "ra"))

from amb_ra import (Signature, allocate, allocation_signature, check,  # noqa: E402
                    first_fail_words, heuristic, spec_deviations)
from amb_ra_gen import lanes, make_maps, write_map_file  # noqa: E402

TARGET_RATE = 0.97


def shapes():
    """Lanes grouped by shape and seed: ESP and RM of one shape run the same maps."""
    groups: dict = {}
    for name, shape, seed in lanes():
        groups.setdefault((shape.name, seed), []).append((name, shape))
    return groups


def generate(out: str, count: int) -> None:
    """Map files for the bench, and the maps with the allocator's verdicts for the check."""
    os.makedirs(out, exist_ok=True)
    for (shape_name, seed), members in shapes().items():
        maps = make_maps(members[0][1], seed, count)
        truth = [allocate(fault_map).repairable for fault_map in maps]
        for name, _ in members:
            write_map_file(os.path.join(out, f"maps_{name}.txt"), maps)
        with open(os.path.join(out, f"maps_{shape_name}.pkl"), "wb") as handle:
            pickle.dump(dict(seed=seed, count=count, maps=maps, truth=truth), handle)


def load_maps(out: str, shape_name: str, seed: int, count: int):
    """Maps and verdicts of the generation step, regenerated when missing or stale."""
    path = os.path.join(out, f"maps_{shape_name}.pkl")
    if os.path.exists(path):
        with open(path, "rb") as handle:
            stored = pickle.load(handle)
        if stored["seed"] == seed and stored["count"] == count:
            return stored["maps"], stored["truth"]
    return None


# RESULT FILES
# "R index repairable overflow cycles flags fails start row_valid row0..3 col_valid col0..3
# word_valid word0..7", numbers in decimal up to start (the time of the clear), then hex.
FLAG_NOT_CLEARED = 1
FLAG_WATCHDOG = 2
FLAG_BUSY_EARLY = 4


def read_results(path: str) -> dict:
    results = {}
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields or fields[0] != "R":
                continue
            index, repairable, overflow, cycles, flags, fails, start = (
                int(x) for x in fields[1:8])
            values = [int(x, 16) for x in fields[8:]]
            signature = Signature.decode(values[0], values[1:5], values[5], values[6:10],
                                         values[10], values[11:19])
            results[index] = dict(repairable=repairable, overflow=overflow, cycles=cycles,
                                  flags=flags, fails=fails, start=start, signature=signature,
                                  empty=not any(values[0:1] + values[5:6] + values[10:11]))
    return results


def cells_text(fault_map, limit: int = 12) -> str:
    cells = fault_map.cells.tolist()
    text = " ".join(f"({r},{m},{io})" for r, m, io in cells[:limit])
    return text + (f" ... {len(cells)} cells" if len(cells) > limit else "")


# Assertion failures of the design in the simulation log, by lane instance and time
ASSERTION = re.compile(r"^\[(\d+)\] %Error: .*Assertion failed in tb_bira_mc\.u_lane(\d+)\.(\S+)")


def read_assertions(out: str) -> dict:
    """First few failures per lane and time (a failing assertion can fire every cycle)."""
    found: dict = {}
    path = os.path.join(out, "run.log")
    if not os.path.exists(path):
        return found
    with open(path, errors="replace") as handle:
        for line in handle:
            if "Assertion failed" not in line:
                continue
            match = ASSERTION.match(line)
            if match:
                found.setdefault(int(match.group(2)), {}).setdefault(
                    int(match.group(1)), match.group(3).rstrip(":"))
    return {lane: sorted(times.items()) for lane, times in found.items()}


def assertion_maps(results: dict, assertions: list) -> dict:
    """Labels of the assertion failures per map. The clear of map i + 1 is sampled one cycle
    (2 time units) after its start time, so failures up to then still belong to map i."""
    order = sorted((result["start"], index) for index, result in results.items())
    starts = [start + 2 for start, _ in order]
    failed_at: dict = {}
    for time, label in assertions:
        position = bisect.bisect_left(starts, time) - 1
        index = order[position][1] if position >= 0 else None
        labels = failed_at.setdefault(index, [])
        if label not in labels:
            labels.append(label)
    return failed_at


def check_lane(name: str, shape, maps: list, truths: list, out: str, assertions: list) -> dict:
    count = len(maps)
    path = os.path.join(out, f"results_{name}.txt")
    results = read_results(path) if os.path.exists(path) else {}
    failed_at = assertion_maps(results, assertions)
    summary = dict(name=name, shape=shape.describe(), scheme=shape.scheme, maps=count,
                   results=len(results), allocator=0, claimed=0, repaired=0, false_claims=0,
                   protocol=0, deviations=0, overflow=0, cycles=[], cases=[], missed=[],
                   model=0)
    for index, (fault_map, truth) in enumerate(zip(maps, truths)):
        summary["allocator"] += truth
        result = results.get(index)
        if result is None:
            continue
        if truth and shape.scheme != "WORD":
            summary["model"] += heuristic(fault_map, shape.scheme)
        summary["cycles"].append(result["cycles"])
        summary["overflow"] += result["overflow"]
        problems = [f"assertion {label}" for label in failed_at.get(index, [])]
        if result["flags"] & FLAG_WATCHDOG:
            problems.append("no result_valid within the watchdog")
        if result["flags"] & FLAG_NOT_CLEARED:
            problems.append("result_valid still high after clear")
        if result["flags"] & FLAG_BUSY_EARLY:
            problems.append("busy low after analyse while result_valid low")
        if result["overflow"] and result["repairable"]:
            problems.append("overflow with repairable")
        if not result["repairable"] and not result["empty"]:
            problems.append("result not empty while not repairable")
        signature = result["signature"]
        if truth and not result["repairable"]:
            repair = allocation_signature(allocate(fault_map))
            summary["missed"].append(
                f"{name} map {index} ({fault_map.kind}): cells {cells_text(fault_map)}; expected "
                f"repairable (for example {repair.text()}); seen not repairable"
                f"{' with overflow' if result['overflow'] else ''} after {result['cycles']} cycles")
        if result["repairable"]:
            summary["claimed"] += 1
            violations = check(fault_map, signature)
            if not truth:
                violations = ["allocator finds the map not repairable"] + violations
            if violations:
                summary["false_claims"] += 1
                summary["cases"].append(
                    f"{name} map {index} ({fault_map.kind}): cells {cells_text(fault_map)}; "
                    f"expected {'a covering repair' if truth else 'not repairable'}; "
                    f"seen {signature.text()}: {violations[0]}")
            else:
                summary["repaired"] += 1
                summary["deviations"] += bool(spec_deviations(fault_map, signature))
            if shape.scheme == "WORD" and signature.words != first_fail_words(fault_map):
                problems.append(f"word entries {signature.words}, first-fail order "
                                f"{first_fail_words(fault_map)}")
        if problems:
            summary["protocol"] += 1
            summary["cases"].append(f"{name} map {index} ({fault_map.kind}): cells "
                                    f"{cells_text(fault_map)}; {problems[0]}")
    return summary


def verdict(summary: dict) -> tuple:
    rate = summary["repaired"] / summary["allocator"] if summary["allocator"] else 1.0
    reasons = []
    if summary["results"] != summary["maps"]:
        reasons.append(f"{summary['results']} of {summary['maps']} results")
    if summary["false_claims"]:
        reasons.append(f"{summary['false_claims']} false claims")
    if summary["protocol"]:
        reasons.append(f"{summary['protocol']} protocol faults")
    if rate < TARGET_RATE:
        reasons.append(f"rate below {TARGET_RATE:.0%}")
    return rate, reasons


def check_all(out: str, count: int) -> int:
    status = 0
    summaries = []
    assertions = read_assertions(out)
    names = [name for name, _, _ in lanes()]
    for (shape_name, seed), members in shapes().items():
        stored = load_maps(out, shape_name, seed, count)
        if stored is None:
            maps = make_maps(members[0][1], seed, count)
            stored = maps, [allocate(fault_map).repairable for fault_map in maps]
        for name, shape in members:
            lane = names.index(name)
            summaries.append(check_lane(name, shape, stored[0], stored[1], out,
                                        assertions.get(lane, [])))
    for summary in summaries:
        name = summary["name"]
        rate, reasons = verdict(summary)
        model_rate = summary["model"] / summary["allocator"] if summary["allocator"] else 1.0
        cycles = summary["cycles"] or [0]
        word = "FAIL" if reasons else "PASS"
        print(f"{word} bira_mc {name} ({summary['shape']}): repaired {summary['repaired']} of "
              f"{summary['allocator']} repairable = {rate:.2%}, false claims "
              f"{summary['false_claims']}, cycles mean {np.mean(cycles):.1f} max {max(cycles)}"
              + (f", specified {summary['scheme']} model {model_rate:.2%}"
                 if summary["scheme"] != "WORD" else "")
              + (f", {summary['overflow']} overflows" if summary["overflow"] else "")
              + (f", {summary['deviations']} claims with a spare-row fault in an unlisted IO"
                 if summary["deviations"] else "")
              + (f": {', '.join(reasons)}" if reasons else ""))
        for case in summary["cases"][:3]:
            print(f"  case {case}")
        if rate < TARGET_RATE:
            for case in summary["missed"][:3]:
                print(f"  missed {case}")
        status |= bool(reasons)
        summary["rate"] = rate
        summary["cycles_mean"] = float(np.mean(cycles))
        summary["cycles_max"] = int(max(cycles))
        summary["cycles"] = []
    with open(os.path.join(out, "summary.json"), "w") as handle:
        json.dump(summaries, handle, indent=1)
    return status


# TABLE
def table(out: str) -> int:
    path = os.path.join(out, "summary.json")
    if not os.path.exists(path):
        print(f"no summary in {out}: run the bench first")
        return 1
    with open(path) as handle:
        summaries = json.load(handle)
    area = {}
    area_path = os.path.join(out, "area.json")
    if os.path.exists(area_path):
        with open(area_path) as handle:
            area = json.load(handle)

    print("Repair rate over the maps the exhaustive allocator finds repairable, false claims,")
    print("allocation cycles from analyse to result_valid (test time), and area of one shape.")
    print(f"{'Scheme':6} {'Maps':>6} {'Repairable':>10} {'Repaired':>9} {'Rate':>8} "
          f"{'False':>6} {'Cycles mean':>11} {'max':>6}  Area")
    for scheme in ("ESP", "RM", "WORD"):
        rows = [s for s in summaries if s["scheme"] == scheme]
        if not rows:
            continue
        maps = sum(s["maps"] for s in rows)
        truth = sum(s["allocator"] for s in rows)
        repaired = sum(s["repaired"] for s in rows)
        false_claims = sum(s["false_claims"] for s in rows)
        mean = sum(s["cycles_mean"] * s["maps"] for s in rows) / maps
        worst = max(s["cycles_max"] for s in rows)
        entry = area.get(scheme)
        if entry is None:
            area_text = "not measured: area step not run"
        elif "reason" in entry:
            area_text = f"not measured: {entry['reason']}"
        else:
            area_text = f"{entry['area']:.1f} um^2, {entry['cells']} cells ({entry['shape']})"
        print(f"{scheme:6} {maps:6d} {truth:10d} {repaired:9d} {repaired / max(truth, 1):8.2%} "
              f"{false_claims:6d} {mean:11.1f} {worst:6d}  {area_text}")
    print()
    print(f"{'Lane':10} {'Shape':44} {'Repairable':>10} {'Rate':>8} {'Cycles':>7}")
    for s in summaries:
        print(f"{s['name']:10} {s['shape']:44} {s['allocator']:10d} {s['rate']:8.2%} "
              f"{s['cycles_mean']:7.1f}")
    return 0


def main() -> int:
    parser = argparse.ArgumentParser()
    parser.add_argument("step", choices=("gen", "check", "table"))
    parser.add_argument("--out", required=True)
    parser.add_argument("--maps", type=int, default=2000)
    args = parser.parse_args()
    if args.step == "gen":
        generate(args.out, args.maps)
        return 0
    if args.step == "check":
        return check_all(args.out, args.maps)
    return table(args.out)


if __name__ == "__main__":
    sys.exit(main())
