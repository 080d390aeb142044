#!/usr/bin/env python3
import argparse
import collections
import pathlib
import re
import subprocess
import sys

KEY_SEPARATOR = "\x01"
VALUE_SEPARATOR = "\x02"


class ReportError(Exception):
    pass


# INPUTS
def read_points(path):
    points = []
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), start=1):
        if not line or line.startswith("#"):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if match is None:
            raise ReportError(f"{path}:{number}: unparsed coverage line")
        fields = {}
        for field in match.group(1).split(KEY_SEPARATOR):
            if not field:
                continue
            key, _, value = field.partition(VALUE_SEPARATOR)
            fields[key] = value
        fields["count"] = int(match.group(2))
        points.append(fields)
    return points


def read_info(path):
    files = {}
    current = None
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        if line.startswith("SF:"):
            current = files.setdefault(line[3:], {"lines": {}, "branches": {}})
        elif line.startswith("DA:"):
            if current is None:
                raise ReportError(f"{path}:{number}: line data outside a file record")
            line_number, count = line[3:].split(",")[:2]
            lines = current["lines"]
            lines[int(line_number)] = lines.get(int(line_number), 0) + int(count)
        elif line.startswith("BRDA:"):
            if current is None:
                raise ReportError(f"{path}:{number}: branch data outside a file record")
            line_number, block, branch, count = line[5:].split(",")
            key = (int(line_number), block, branch)
            taken = 0 if count == "-" else int(count)
            branches = current["branches"]
            branches[key] = branches.get(key, 0) + taken
        elif line in ("end_of_record", "") or line.startswith(("TN:", "FN", "LF:", "LH:", "BR")):
            continue
        else:
            raise ReportError(f"{path}:{number}: unparsed lcov line")
    return files


class Exclusion:
    def __init__(self, source, where, reason, origin):
        self.source = source
        self.where = where
        self.reason = reason
        self.origin = origin
        self.used = 0
        self.reached = []

    def lines(self, text):
        match = re.fullmatch(r"(\d+)(?:-(\d+))?", self.where)
        if match is not None:
            first = int(match.group(1))
            last = int(match.group(2) or first)
            return set(range(first, last + 1))
        # /first/../last/ runs from each line matching first to the next line matching last
        match = re.fullmatch(r"/(.+?)/\.\./(.+)/", self.where)
        if match is not None:
            first = re.compile(match.group(1))
            last = re.compile(match.group(2))
            found = set()
            start = None
            for number, source_line in enumerate(text, start=1):
                if start is None and first.search(source_line):
                    start = number
                if start is not None and last.search(source_line):
                    found.update(range(start, number + 1))
                    start = None
            if start is not None:
                raise ReportError(f"{self.origin}: no line matches /{match.group(2)}/ after line {start}")
            return found
        match = re.fullmatch(r"/(.+)/", self.where)
        if match is None:
            raise ReportError(f"{self.origin}: line range or /pattern/ expected, got {self.where}")
        pattern = re.compile(match.group(1))
        if "\\n" not in match.group(1):
            return {number for number, source_line in enumerate(text, start=1)
                    if pattern.search(source_line)}

        # a pattern with \n spans lines and excludes every line of each match
        whole = "\n".join(text)
        found = set()
        for spanned in pattern.finditer(whole):
            first = whole.count("\n", 0, spanned.start()) + 1
            last = whole.count("\n", 0, spanned.end()) + 1
            found.update(range(first, last + 1))
        return found


def read_exclusions(path):
    exclusions = []
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        parts = text.split(None, 2)
        if len(parts) < 3:
            raise ReportError(f"{path}:{number}: an exclusion needs a file, lines and a reason")
        exclusions.append(Exclusion(parts[0], parts[1], parts[2], f"{path}:{number}"))
    return exclusions


def read_cover_points(path):
    points = []
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        parts = text.split(None, 1)
        if len(parts) < 2:
            raise ReportError(f"{path}:{number}: a cover point needs a name and a description")
        points.append((parts[0], parts[1]))
    return points


# MERGE
def write_points(path, points):
    lines = ["# SystemC::Coverage-3"]
    for fields in points:
        key = "".join(f"{KEY_SEPARATOR}{name}{VALUE_SEPARATOR}{value}"
                      for name, value in fields.items() if name != "count")
        lines.append(f"C '{key}' {fields['count']}")
    path.write_text("\n".join(lines) + "\n")


def collapse(points):
    # Runs write every point per instance, so that each cover property of a generate loop keeps
    # its own name. Line and branch points drop the instance and sum over the module's instances.
    merged = collections.OrderedDict()
    for fields in points:
        if fields.get("t") != "user":
            fields = {name: value for name, value in fields.items() if name != "h"}
        key = tuple((name, value) for name, value in fields.items() if name != "count")
        if key in merged:
            merged[key]["count"] += fields["count"]
        else:
            merged[key] = dict(fields)
    return list(merged.values())


def merge(tool, runs, output):
    missing = [str(run) for run in runs if not (run / "coverage.dat").is_file()]
    if missing:
        raise ReportError("no coverage data from " + ", ".join(missing))
    merged = output / "merged.dat"
    info = output / "merged.info"
    collapsed = output / "runs"
    collapsed.mkdir(exist_ok=True)
    inputs = []
    for run in runs:
        points = read_points(run / "coverage.dat")
        if not points:
            raise ReportError(f"no coverage points in {run / 'coverage.dat'}")
        inputs.append(str(collapsed / f"{run.name}.dat"))
        write_points(pathlib.Path(inputs[-1]), collapse(points))
    for arguments in (["--write", str(merged)], ["--write-info", str(info)],
                      ["--annotate", str(output / "annotated"), "--annotate-min", "1"]):
        result = subprocess.run([tool, *arguments, *inputs], capture_output=True, text=True)
        if result.returncode != 0:
            raise ReportError(f"{tool} {arguments[0]} failed: {result.stderr.strip()}")
    return merged, info


# SUMMARY
def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def summarize(files, sources, exclusions):
    rows = []
    uncovered = collections.OrderedDict()
    excluded_lines = collections.OrderedDict()
    for source in sorted(files):
        if not source.startswith(sources):
            continue
        text = pathlib.Path(source).read_text().splitlines()
        skip = {}
        for exclusion in exclusions:
            if exclusion.source != source:
                continue
            for number in exclusion.lines(text):
                skip.setdefault(number, exclusion)
        lines = files[source]["lines"]
        branches = files[source]["branches"]
        for number in sorted(set(lines) | {key[0] for key in branches}):
            if number in skip:
                skip[number].used += 1
                excluded_lines.setdefault(source, []).append((number, skip[number].reason))
                reached = lines.get(number, 0) + sum(c for k, c in branches.items() if k[0] == number)
                if reached:
                    skip[number].reached.append(number)
        kept_lines = {n: c for n, c in lines.items() if n not in skip}
        kept_branches = {k: c for k, c in branches.items() if k[0] not in skip}
        line_hit = sum(1 for c in kept_lines.values() if c > 0)
        branch_hit = sum(1 for c in kept_branches.values() if c > 0)
        rows.append((source, line_hit, len(kept_lines), branch_hit, len(kept_branches)))
        missed = sorted({n for n, c in kept_lines.items() if c == 0} |
                        {k[0] for k, c in kept_branches.items() if c == 0})
        if missed:
            uncovered[source] = [(n, text[n - 1].strip() if n <= len(text) else "",
                                  sorted(k[2] for k, c in kept_branches.items()
                                         if k[0] == n and c == 0))
                                 for n in missed]
    return rows, uncovered, excluded_lines


def cover_results(points, expected):
    counts = collections.defaultdict(int)
    for point in points:
        if point.get("t") != "user":
            continue
        # the instance path below the bound checker, with Verilator's escapes undone
        name = point.get("h", "").split(".u_cover.", 1)[-1]
        for escape, character in (("__BRA__", "["), ("__KET__", "]"), ("__DOT__", ".")):
            name = name.replace(escape, character)
        counts[name] += point["count"]
    # a * in a listed name stands for any loop index, so one line covers every lane of a build
    results = []
    listed = set()
    for name, description in expected:
        pattern = re.compile(re.escape(name).replace(r"\*", r"\d+"))
        found = sorted((point for point in counts if pattern.fullmatch(point)),
                       key=lambda point: [int(part) if part.isdigit() else part
                                          for part in re.split(r"(\d+)", point)])
        if not found:
            results.append((name, description, None))
        for point in found:
            results.append((point, description, counts[point]))
            listed.add(point)
    unlisted = sorted(set(counts) - listed)
    return results, unlisted


# SELECTION
def hit_set(run):
    path = run / "coverage.dat"
    if not path.is_file():
        raise ReportError(f"no coverage data from {run}")
    points = collapse(read_points(path))
    if not points:
        raise ReportError(f"no coverage points in {path}")
    return {tuple((name, value) for name, value in fields.items() if name != "count")
            for fields in points if fields["count"] > 0}


def read_costs(path):
    costs = {}
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split()
        if len(fields) != 3:
            raise ReportError(f"{path}:{number}: expected a run and two costs")
        if fields[2] != "-":
            costs[fields[0]] = int(fields[2])
    return costs


def select(runs, costs):
    """Runs that together hit every point that any of the runs hits, cheapest cover first."""
    unknown = sorted(run.name for run in runs if run.name not in costs)
    if unknown:
        raise ReportError("no coverage cost for " + ", ".join(unknown))
    sets = {run.name: hit_set(run) for run in runs}
    everything = set().union(*sets.values())
    kept = []
    covered = set()
    while covered != everything:
        name = max(sorted(set(sets) - set(kept)),
                   key=lambda name: len(sets[name] - covered) / max(costs[name], 1))
        kept.append(name)
        covered |= sets[name]

    # a run that the later choices made redundant is dropped, the costliest first
    for name in sorted(kept, key=lambda name: (-costs[name], name)):
        others = [other for other in kept if other != name]
        if set().union(*(sets[other] for other in others)) == everything:
            kept = others
    return sorted(kept), sorted(set(sets) - set(kept)), len(everything)


SELECTION_HEADER = """\
# CI runs that make coverage leaves out, because the other runs of the CI list hit every line,
# branch and cover point that they hit. Written by scripts/coverage_report.py --select from the
# run folders of make coverage COVERAGE_LIST=ci (make coverage-select).
"""


def main_select(arguments):
    try:
        costs = read_costs(arguments.costs)
        kept, dropped, total = select(arguments.runs, costs)
    except (ReportError, OSError) as error:
        print(f"coverage: {error}")
        return 1
    arguments.select.write_text(SELECTION_HEADER + "".join(f"{name}\n" for name in dropped))
    seconds = sum(costs[name] for name in kept)
    print(f"{len(kept)} of {len(arguments.runs)} runs hit all {total} points hit "
          f"({seconds} of {sum(costs[run.name] for run in arguments.runs)} s), "
          f"{len(dropped)} written to {arguments.select}")
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--tool", default="verilator_coverage")
    parser.add_argument("--title", default="coverage")
    parser.add_argument("--target", type=float)
    parser.add_argument("--sources", default="rtl")
    parser.add_argument("--exclusions", type=pathlib.Path)
    parser.add_argument("--cover-points", type=pathlib.Path)
    parser.add_argument("--tests", type=pathlib.Path)
    parser.add_argument("--tests-status", type=pathlib.Path)
    parser.add_argument("--output", type=pathlib.Path)
    parser.add_argument("--select", type=pathlib.Path, help="write the runs that can be left out")
    parser.add_argument("--costs", type=pathlib.Path, default=pathlib.Path("dv/run_costs.txt"))
    parser.add_argument("runs", nargs="+", type=pathlib.Path)
    arguments = parser.parse_args()
    if arguments.select is not None:
        return main_select(arguments)
    for option in ("target", "exclusions", "cover_points", "output"):
        if getattr(arguments, option) is None:
            parser.error(f"--{option.replace('_', '-')} is required")

    arguments.output.mkdir(parents=True, exist_ok=True)
    failures = []
    out = [arguments.title, ""]
    try:
        exclusions = read_exclusions(arguments.exclusions)
        expected = read_cover_points(arguments.cover_points)
        merged, info = merge(arguments.tool, arguments.runs, arguments.output)
        files = read_info(info)
        points = read_points(merged)
        sources = arguments.sources.rstrip("/") + "/"
        rows, uncovered, excluded = summarize(files, sources, exclusions)
        covers, unlisted = cover_results(points, expected)
    except (ReportError, OSError) as error:
        print(f"coverage: {error}")
        return 1

    if not rows:
        failures.append(f"no coverage data for files under {sources}")

    # per file
    out.append(f"{'file':26} {'lines':>11} {'%':>6} {'branches':>11} {'%':>6}")
    totals = [0, 0, 0, 0]
    for source, line_hit, line_total, branch_hit, branch_total in rows:
        out.append(f"{source:26} {line_hit:>5}/{line_total:<5} {percent(line_hit, line_total):6.1f} "
                   f"{branch_hit:>5}/{branch_total:<5} {percent(branch_hit, branch_total):6.1f}")
        for index, value in enumerate((line_hit, line_total, branch_hit, branch_total)):
            totals[index] += value
    line_percent = percent(totals[0], totals[1])
    branch_percent = percent(totals[2], totals[3])
    out.append(f"{'total':26} {totals[0]:>5}/{totals[1]:<5} {line_percent:6.1f} "
               f"{totals[2]:>5}/{totals[3]:<5} {branch_percent:6.1f}")
    if line_percent < arguments.target:
        failures.append(f"line coverage {line_percent:.1f}% is below {arguments.target:g}%")
    if branch_percent < arguments.target:
        failures.append(f"branch coverage {branch_percent:.1f}% is below {arguments.target:g}%")

    # exclusions
    for exclusion in exclusions:
        if exclusion.used == 0:
            failures.append(f"{exclusion.origin}: exclusion matches no instrumented line")
        if exclusion.reached:
            lines = ", ".join(str(number) for number in exclusion.reached)
            failures.append(f"{exclusion.origin}: excluded lines were reached ({exclusion.source} {lines})")
    excluded_count = sum(len(lines) for lines in excluded.values())
    out.append(f"{excluded_count} instrumented lines excluded by {len(exclusions)} exclusions")

    # cover points
    if not covers:
        failures.append(f"no cover points listed in {arguments.cover_points}")
    hit = sum(1 for _, _, count in covers if count)
    out.append("")
    out.append(f"cover points: {hit} of {len(covers)} hit")
    for name, description, count in covers:
        if count is None:
            failures.append(f"cover point {name} is missing from the coverage data")
            out.append(f"  MISSING {name}  ({description})")
        elif count == 0:
            failures.append(f"cover point {name} was never hit")
            out.append(f"  MISSED  {name}  ({description})")
        else:
            out.append(f"  hit     {name} {count}")
    for name in unlisted:
        failures.append(f"cover point {name} is not listed in {arguments.cover_points}")

    # tests
    if arguments.tests is not None:
        out.append("")
        if not arguments.tests.exists():
            failures.append(f"no test summary at {arguments.tests}")
        else:
            out.extend(arguments.tests.read_text().splitlines())
        status = None
        if arguments.tests_status is not None and arguments.tests_status.exists():
            status = arguments.tests_status.read_text().strip()
        if status != "0":
            failures.append("a coverage run failed or ran no test (see the test summary)")

    # uncovered lines
    detail = []
    for source, lines in uncovered.items():
        detail.append(source)
        for number, text, branches in lines:
            taken = f"  [branch {', '.join(branches)} not taken]" if branches else ""
            detail.append(f"  {number:5}: {text}{taken}")
    (arguments.output / "uncovered.txt").write_text("\n".join(detail) + "\n")
    excluded_detail = [f"{source}:{number}: {reason}"
                       for source, lines in excluded.items() for number, reason in lines]
    (arguments.output / "excluded.txt").write_text("\n".join(excluded_detail) + "\n")

    out.append("")
    out.append(f"uncovered lines: {arguments.output / 'uncovered.txt'}")
    for failure in failures:
        out.append(f"FAILED {failure}")
    out.append("coverage " + ("failed" if failures else "passed"))
    text = "\n".join(out) + "\n"
    (arguments.output / "summary.txt").write_text(text)
    sys.stdout.write(text)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
