#!/usr/bin/env python3
import argparse
import os
import pathlib
import re
import subprocess
import sys

HEADER = """\
# Wall-clock seconds of one run under make test and make coverage, and the process seconds of one
# proof (formal.JOB, from its log), longest first. Written by scripts/run_costs.py from the folders
# of a finished make test, make regression, make coverage or make formal; the Makefile starts runs
# and proofs in this order. A dash is a run with no coverage form.
"""


def birth_time(path):
    # Python's os.stat has no creation time on Linux, so ask stat(1) for it
    text = subprocess.run(["stat", "-c", "%W", str(path)], capture_output=True, text=True).stdout
    try:
        return int(text.strip())
    except ValueError:
        return 0


def run_seconds(folder):
    """Seconds from the creation of a run folder to its exit status, or None."""
    status = folder / "exit_status"
    if not status.exists():
        return None
    start = birth_time(folder)
    if start <= 0:
        raise SystemExit(f"{folder}: the file system gives no creation time")
    return max(0, round(os.stat(status).st_mtime - start))


def measured(root):
    costs = {}
    if root.is_dir():
        for folder in sorted(root.iterdir()):
            if folder.is_dir():
                seconds = run_seconds(folder)
                if seconds is not None:
                    costs[folder.name] = seconds
    return costs


def proof_seconds(root):
    """Process seconds of each finished proof, from the summary line of its log."""
    costs = {}
    if root.is_dir():
        for log in sorted(root.glob("*/logfile.txt")):
            found = re.findall(r"summary: Elapsed process time \[H:MM:SS \(secs\)\]: \S+ \((\d+)\)",
                               log.read_text(errors="replace"))
            if found:
                costs[f"formal.{log.parent.name}"] = int(found[-1])
    return costs


def read_table(path):
    table = {}
    if not path.exists():
        return table
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split()
        if len(fields) != 3:
            raise SystemExit(f"{path}:{number}: expected a run and two costs")
        table[fields[0]] = [None if value == "-" else int(value) for value in fields[1:]]
    return table


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", type=pathlib.Path, default=pathlib.Path("dv/run_costs.txt"))
    parser.add_argument("--build", type=pathlib.Path, default=pathlib.Path("build"))
    arguments = parser.parse_args()

    table = read_table(arguments.table)
    sources = ((0, arguments.build / "test"), (1, arguments.build / "coverage" / "runs"))
    updated = 0
    for column, root in sources:
        for name, seconds in measured(root).items():
            table.setdefault(name, [None, None])[column] = seconds
            updated += 1
    for name, seconds in proof_seconds(arguments.build / "formal").items():
        table.setdefault(name, [None, None])[0] = seconds
        updated += 1
    if not updated:
        print(f"no finished run under {arguments.build}")
        return 1

    width = max(len(name) for name in table) + 2
    lines = [HEADER.rstrip("\n")]
    order = sorted(table.items(), key=lambda item: (-(item[1][0] or 0), item[0]))
    for name, costs in order:
        values = ["-" if value is None else str(value) for value in costs]
        lines.append(f"{name:<{width}}{values[0]:>6}{values[1]:>10}")
    arguments.table.write_text("\n".join(lines) + "\n")
    print(f"{updated} costs written to {arguments.table}, {len(table)} runs")
    return 0


if __name__ == "__main__":
    sys.exit(main())
