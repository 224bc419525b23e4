import argparse
import fnmatch
import os
import re
import sys
from collections import defaultdict

KINDS = ("line", "branch")


def parse_key(key):
    fields = {}
    for item in key.split("\x01"):
        if not item:
            continue
        name, sep, value = item.partition("\x02")
        if not sep:
            raise ValueError(item)
        fields[name] = value
    return fields


def read_points(path):
    points = []
    bad = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", text)
            if not match:
                bad.append(number)
                continue
            try:
                fields = parse_key(match.group(1))
            except ValueError:
                bad.append(number)
                continue
            if "f" in fields:
                fields["f"] = os.path.normpath(fields["f"])
            points.append((fields, int(match.group(2))))
    return points, bad


def read_exclusions(path):
    rules = []
    bad = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            if text.startswith("bin "):
                parts = text.split(None, 2)
                if len(parts) < 3 or len(parts[2]) < 10 or parts[1].count(".") != 2:
                    bad.append(number)
                else:
                    rules.append({"line": number, "bin": parts[1], "reason": parts[2], "used": 0})
                continue
            parts = text.split(None, 4)
            match = re.fullmatch(r"(\d+)(?:-(\d+))?", parts[1]) if len(parts) > 1 else None
            if len(parts) < 5 or not match or len(parts[4]) < 10:
                bad.append(number)
                continue
            try:
                re.compile(parts[2])
            except re.error:
                bad.append(number)
                continue
            first = int(match.group(1))
            last = int(match.group(2) or first)
            rules.append({"line": number, "file": parts[0], "first": first, "last": last,
                          "scope": parts[2], "arm": parts[3], "reason": parts[4], "used": 0})
    return rules, bad


def excluded_by(rules, fields):
    for rule in rules:
        if "bin" in rule:
            continue
        if fields.get("f") != rule["file"]:
            continue
        if not rule["first"] <= int(fields.get("l", "0")) <= rule["last"]:
            continue
        if not re.search(rule["scope"], fields.get("h", "")):
            continue
        if not fnmatch.fnmatchcase(fields.get("o", ""), rule["arm"]):
            continue
        return rule
    return None


def summary_totals(path):
    totals = {}
    with open(path, encoding="utf-8") as handle:
        for text in handle:
            match = re.match(r"\s*(\w+)\s*:\s*[\d.]+%\s*\(\s*(\d+)/\s*(\d+)\)", text)
            if match:
                totals[match.group(1)] = (int(match.group(2)), int(match.group(3)))
    return totals


def read_plan(path):
    """Cover point names (covergroup.coverpoint) in the plan's cover point section."""
    try:
        with open(path, encoding="utf-8") as handle:
            text = handle.read()
    except OSError as error:
        return set(), f"cannot read the plan {path}: {error}"
    match = re.search(r"^Cover points\n-+\n(.*?)(?=^\S[^\n]*\n-{3,}\n|\Z)", text, re.S | re.M)
    if not match:
        return set(), f"{path} has no Cover points section"
    names = set(re.findall(r"``(amb_\w+_cg\.\w+)``", match.group(1)))
    if not names:
        return set(), f"the Cover points section of {path} names no covergroup.coverpoint"
    return names, ""


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--summary", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--missing", type=int, default=0)
    parser.add_argument("--details", required=True)
    parser.add_argument("--plan", default=os.path.join(os.path.dirname(os.path.abspath(__file__)),
                                                       "..", "..", "doc", "verification.rst"))
    args = parser.parse_args()

    failures = []
    points, bad = read_points(args.data)
    for number in bad:
        failures.append(f"unparsed line {number} of {args.data}")
    rules, bad_rules = read_exclusions(args.exclusions)
    for number in bad_rules:
        failures.append(f"unparsed exclusion at line {number} of {args.exclusions}"
                        " (FILE LINES SCOPE ARM REASON or bin GROUP.POINT.BIN REASON)")

    # Cross-check against verilator_coverage's own summary over every file
    mine = defaultdict(lambda: [0, 0])
    for fields, count in points:
        kind = fields.get("t", "")
        mine[kind][1] += 1
        mine[kind][0] += count > 0
    theirs = summary_totals(args.summary)
    for kind in KINDS + ("covergroup",):
        if kind not in theirs:
            failures.append(f"verilator_coverage summary has no {kind} line")
        elif tuple(mine[kind]) != theirs[kind]:
            failures.append(f"{kind} points {mine[kind]} differ from verilator_coverage {theirs[kind]}")

    # RTL line and branch points
    per_file = defaultdict(lambda: {"hit": 0, "total": 0, "excluded": 0})
    details = []
    for fields, count in points:
        kind = fields.get("t", "")
        name = fields.get("f", "")
        if kind not in KINDS or not name.startswith("rtl/"):
            continue
        rule = excluded_by(rules, fields)
        where = f"{name}:{fields.get('l')} {kind} {fields.get('o', '')} {fields.get('h', '')}"
        if rule:
            rule["used"] += 1
            per_file[name]["excluded"] += 1
            details.append(f"excluded {count} {where}")
            if count > 0:
                failures.append(f"excluded point was hit {count} times: {where}"
                                f" (exclusion line {rule['line']})")
            continue
        per_file[name]["total"] += 1
        per_file[name]["hit"] += count > 0
        details.append(f"{'hit' if count else 'MISSED'} {count} {where}")
    # Cover points: bins by covergroup.coverpoint, against the plan's table. A bin that no
    # design state can reach is excluded by name with its reason.
    bin_rules = {rule["bin"]: rule for rule in rules if "bin" in rule}
    cover = defaultdict(list)
    for fields, count in points:
        if fields.get("t") != "covergroup":
            continue
        full = fields.get("h", "")
        group, _, rest = full.partition(".")
        point, _, name = rest.partition(".")
        rule = bin_rules.get(full)
        if rule:
            rule["used"] += 1
            details.append(f"excluded {count} bin {full}")
            if count > 0:
                failures.append(f"excluded bin was hit {count} times: {full}"
                                f" (exclusion line {rule['line']})")
            continue
        cover[f"{group}.{point}"].append((name, count))
    for rule in rules:
        if not rule["used"]:
            failures.append(f"exclusion at line {rule['line']} matches no point")
    plan, plan_failure = read_plan(args.plan)
    if plan_failure:
        failures.append(plan_failure)
    for name in sorted(set(plan) - set(cover)):
        failures.append(f"cover point {name} of the plan has no bins in the coverage data")
    for name in sorted(set(cover) - set(plan)):
        failures.append(f"cover point {name} is not in the plan's cover point table")

    with open(args.details, "w", encoding="utf-8") as handle:
        handle.write("\n".join(sorted(details)) + "\n")
        for name in sorted(cover):
            for bin_name, count in sorted(cover[name]):
                handle.write(f"{'hit' if count else 'MISSED'} {count} bin {name}.{bin_name}\n")

    # REPORT
    hit = sum(entry["hit"] for entry in per_file.values())
    total = sum(entry["total"] for entry in per_file.values())
    excluded = sum(entry["excluded"] for entry in per_file.values())
    for name in sorted(per_file):
        entry = per_file[name]
        print(f"{name:40s} {entry['hit']:5d}/{entry['total']:<5d} {percent(entry['hit'], entry['total']):5.1f}%"
              f"  ({entry['excluded']} excluded)")
    kinds = defaultdict(lambda: [0, 0])
    for fields, count in points:
        if fields.get("t") in KINDS and fields.get("f", "").startswith("rtl/") \
                and not excluded_by(rules, fields):
            kinds[fields["t"]][1] += 1
            kinds[fields["t"]][0] += count > 0
    print(f"{'total rtl/ line and branch points':40s} {hit:5d}/{total:<5d} {percent(hit, total):5.1f}%"
          f"  ({excluded} excluded; line {kinds['line'][0]}/{kinds['line'][1]},"
          f" branch {kinds['branch'][0]}/{kinds['branch'][1]})")
    # The same points merged over instances, as verilator_coverage --annotate shows them
    merged = {}
    for fields, count in points:
        if fields.get("t") in KINDS and fields.get("f", "").startswith("rtl/") \
                and not excluded_by(rules, fields):
            key = (fields["f"], fields.get("l"), fields.get("n"), fields["t"], fields.get("o"))
            merged[key] = merged.get(key, False) or count > 0
    print(f"{'source points (instances merged)':40s} {sum(merged.values()):5d}/{len(merged):<5d}"
          f" {percent(sum(merged.values()), len(merged)):5.1f}%  (for information)")
    lowest = sorted(per_file, key=lambda name: percent(per_file[name]["hit"], per_file[name]["total"]))
    print("lowest: " + ", ".join(
        f"{name.split('/')[-1]} {percent(per_file[name]['hit'], per_file[name]['total']):.1f}%"
        for name in lowest[:10]))
    bins_hit = 0
    bins_total = 0
    for name in sorted(cover):
        bins = sorted(cover[name])
        hit_here = sum(count > 0 for _, count in bins)
        bins_hit += hit_here
        bins_total += len(bins)
        print(f"cover {name} {hit_here}/{len(bins)}: "
              + ", ".join(f"{bin_name} {count}" if count else f"{bin_name} MISSED"
                          for bin_name, count in bins))
        for bin_name, count in bins:
            if not count:
                failures.append(f"cover bin {name}.{bin_name} missed")
    print(f"cover points: {len(cover)} points, {bins_hit}/{bins_total} bins hit")
    if bins_total == 0:
        failures.append("no covergroup bins in the coverage data")
    if args.missing:
        failures.append(f"{args.missing} runs left no coverage data")
    if total == 0:
        failures.append("no rtl/ line or branch points in the coverage data")

    for failure in failures:
        print(f"FAIL {failure}")
    if failures:
        print(f"FAIL coverage check: {percent(hit, total):.1f}% of rtl/ line and branch points,"
              " but the data is incomplete or inconsistent")
        return 1
    if percent(hit, total) >= args.target:
        print(f"PASS coverage {percent(hit, total):.1f}% >= {args.target:g}%")
        return 0
    print(f"FAIL coverage {percent(hit, total):.1f}% < {args.target:g}%")
    return 1


if __name__ == "__main__":
    sys.exit(main())
