#!/usr/bin/env python3
"""Print where a drawn line sits now: follow it through git from the commit that set its row."""
import re
import subprocess
import sys


TABLE = "dv/mutants/mutants.tsv"


def git(root, *args):
    return subprocess.run(["git", "-C", root, *args], capture_output=True, text=True, check=True).stdout


def main():
    root, row, path, line = sys.argv[1], sys.argv[2], sys.argv[3], int(sys.argv[4])
    # The first commit whose table holds this row with its present file and line, so that a row
    # moved to another file is followed from the commit that moved it
    base = None
    prefix = row.lstrip("\n")
    for commit in git(root, "log", "--reverse", "--format=%H", "--", TABLE).split():
        for entry in git(root, "show", f"{commit}:{TABLE}").splitlines():
            fields = entry.split("\t")
            if entry.startswith(prefix) and fields[3:5] == [path, str(line)]:
                base = commit
                break
        if base:
            break
    if base is None:
        print(line)
        return 0
    diff = git(root, "diff", "-U0", base, "--", path)
    shift = 0
    for match in re.finditer(r"^@@ -(\d+)(?:,(\d+))? \+(\d+)(?:,(\d+))? @@", diff, re.M):
        old_start = int(match.group(1))
        old_count = int(match.group(2)) if match.group(2) is not None else 1
        new_count = int(match.group(4)) if match.group(4) is not None else 1
        if old_count == 0:
            # Pure insertion after old_start
            if old_start < line:
                shift += new_count
            continue
        if old_start + old_count - 1 < line:
            shift += new_count - old_count
        elif old_start <= line:
            # The line itself was changed or removed
            print(0)
            return 0
    print(line + shift)
    return 0


if __name__ == "__main__":
    sys.exit(main())
