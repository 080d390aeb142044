import argparse
import fnmatch
import pathlib
import sys
import xml.etree.ElementTree as ElementTree


class Case:
    def __init__(self, identifier, passed, reason=""):
        self.identifier = identifier
        self.passed = passed
        self.reason = reason


def read_known(path):
    known = {}
    if path is None or not path.exists():
        return known
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        parts = text.split(None, 1)
        if len(parts) < 2:
            raise SystemExit(f"{path}:{number}: a known issue needs a reason")
        known[parts[0]] = parts[1]
    return known


def read_exit_status(folder):
    status_file = folder / "exit_status"
    if not status_file.exists():
        return None
    text = status_file.read_text().strip()
    try:
        return int(text)
    except ValueError:
        return None


def junit_cases(kind, name, folder):
    results_file = folder / "results.xml"
    if not results_file.exists():
        return [Case(name, False, "no results file")]
    try:
        root = ElementTree.parse(results_file).getroot()
    except ElementTree.ParseError as error:
        return [Case(name, False, f"unreadable results file ({error})")]

    cases = []
    for element in root.iter("testcase"):
        test_name = element.get("name", "")
        if kind == "pytest":
            identifier = f"{name}.{element.get('classname', '')}.{test_name}"
        else:
            identifier = f"{name}.{test_name}"
        failure = element.find("failure")
        error = element.find("error")
        skipped = element.find("skipped")
        if failure is not None or error is not None:
            found = failure if failure is not None else error
            message = (found.get("message") or found.get("type") or "failed").splitlines()
            cases.append(Case(identifier, False, message[0] if message else "failed"))
        elif skipped is not None:
            cases.append(Case(identifier, False, "skipped"))
        else:
            cases.append(Case(identifier, True))

    if not cases:
        return [Case(name, False, "no test ran")]
    return cases


def run_cases(kind, name, folder):
    status = read_exit_status(folder)
    if kind == "sv":
        if status is None:
            return [Case(name, False, "no exit status")]
        return [Case(name, status == 0, f"exit status {status}" if status else "")]

    # The simulator reports failed assertions and $error only in its exit status, not in the
    # results file, so a bad status fails every case of the run.
    cases = junit_cases(kind, name, folder)
    if status is None:
        for case in cases:
            if case.passed:
                case.passed = False
                case.reason = "no exit status"
    elif kind == "cocotb" and status != 0:
        for case in cases:
            if case.passed:
                case.passed = False
                case.reason = f"simulator exit status {status} (assertion, error or time-out)"
    elif kind == "pytest" and status not in (0, 1):
        for case in cases:
            if case.passed:
                case.passed = False
                case.reason = f"pytest exit status {status}"
    return cases


def known_reason(known, identifier):
    if identifier in known:
        return known[identifier]
    for pattern, reason in known.items():
        if fnmatch.fnmatchcase(identifier, pattern):
            return reason
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--known", type=pathlib.Path)
    parser.add_argument("--summary", type=pathlib.Path)
    parser.add_argument("runs", nargs="*")
    arguments = parser.parse_args()

    known = read_known(arguments.known)
    passed = []
    failed = []
    known_failed = []
    known_passed = []

    for run in arguments.runs:
        kind, name, folder = run.split(":", 2)
        for case in run_cases(kind, name, pathlib.Path(folder)):
            reason = known_reason(known, case.identifier)
            if case.passed:
                passed.append(case)
                if reason is not None:
                    known_passed.append(case)
            elif reason is not None:
                known_failed.append((case, reason))
            else:
                failed.append(case)

    lines = []
    for case in failed:
        lines.append(f"FAILED {case.identifier}: {case.reason}")
    for case, reason in known_failed:
        lines.append(f"KNOWN  {case.identifier}: {case.reason} [{reason}]")
    for case in known_passed:
        lines.append(f"NOTE   {case.identifier} is listed as a known issue but passed")
    total = len(passed) + len(failed) + len(known_failed)
    if total == 0:
        lines.append("FAILED no test ran")
    lines.append(f"{len(known_failed)} known issues")
    lines.append(f"{len(passed)} passed, {len(failed)} failed")

    text = "\n".join(lines) + "\n"
    sys.stdout.write(text)
    if arguments.summary is not None:
        arguments.summary.parent.mkdir(parents=True, exist_ok=True)
        arguments.summary.write_text(text)

    return 1 if failed or total == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
