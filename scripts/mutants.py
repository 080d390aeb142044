#!/usr/bin/env python3
"""Draw one-line RTL faults into dv/mutants.tsv and run each against its test on a copy."""

import argparse
import concurrent.futures
import fnmatch
import hashlib
import pathlib
import re
import shutil
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants.tsv"
MITERS = ROOT / "formal" / "mutants"
COLUMNS = ["id", "unit", "file", "line", "occurrence", "class", "operator", "test", "old", "new",
           "resolution"]
PER_CLASS = 15
MAX_WAIVERS = 2

# UNITS AND TESTS
# Every RTL unit except the package, the generated log table and the top. A unit is tested by its
# own unit test where the Makefile has one, else by the top-level test that drives it hardest.
EXCLUDED = {"pmd_pkg.sv", "pmd_log_table.sv", "pmd_top.sv"}
UNIT_TESTS = {
    "pmd_ingress": "unit.ingress",
    "pmd_fifo": "unit.ingress",
    "pmd_rate_corr": "unit.rate_corr",
    "pmd_neighbour": "unit.neighbour",
    "pmd_log_unit": "unit.log_unit",
    "pmd_log_norm": "unit.log_norm",
    "pmd_badpix": "unit.log_norm",
    "pmd_ram_1p": "unit.ram_wrappers.macros",
    "pmd_ram_1r1w": "unit.ram_wrappers.macros",
    "pmd_rotator": "unit.coef_store",
    "pmd_coef_store": "unit.coef_store",
    "pmd_distrib": "unit.horner_lane",
    "pmd_horner_lane": "unit.horner_lane",
    "pmd_horner_array": "unit.horner_lane",
    "pmd_crc32": "unit.cal_loader",
    "pmd_cal_fetch": "unit.cal_loader",
    "pmd_cal_groups": "unit.cal_loader",
    "pmd_cal_sink": "unit.cal_loader",
    "pmd_cal_loader": "unit.cal_loader",
    "pmd_out_pack": "top.output_backpressure",
    "pmd_view_seq": "top.malformed_views",
    "pmd_stats": "top.full_scale_counts",
    "pmd_regs": "top.flux_normalization",
    "pmd_reset_sync": "top.random_start",
    "pmd_binning": "unit.binning",
    "pmd_air_drift": "unit.air_drift",
    "pmd_compress": "unit.compress",
}

# CANDIDATE LINES
DECLARATION = re.compile(
    r"^(module|endmodule|import|parameter|localparam|input|output|inout|logic|wire|reg|bit|int|"
    r"integer|genvar|typedef|function|endfunction|task|endtask|always_ff|always_comb|always_latch|"
    r"always|initial|begin|end|endcase|endgenerate|generate|else\s+begin|end\s+else\s+begin|for|"
    r"default\s*:\s*begin|\)|\(|#\()\b|^[);(]"
)
TYPED_DECLARATION = re.compile(r"^[a-z_][a-z0-9_]*_t\s+(\[[^\]]*\]\s*)*[a-z_]\w*(\s*\[[^\]]*\])*\s*[;,]")
CASE_LABEL = re.compile(r"^[\w.:'\s,]+:\s*begin$")
PARAMETER_CONNECTION = re.compile(r"^\.[A-Z][A-Z0-9_]*\s*\(")
INSTANCE = re.compile(r"^\w+\s+(#\(|\w+\s*\()")
CONDITION = re.compile(r"^(end\s+else\s+if|else\s+if|if|case|unique\s+case|priority\s+case)\s*\(")
CONTROL_NAME = re.compile(
    r"valid|ready|fire|take|push|pop|full|empty|wait|open|closing|active|state|ptr|pointer|"
    r"count_q|counter|enable|_en\b|grant|req|busy|pending|commit|start|stop|last|first|hold|stall|"
    r"accept|admit|done|error|irq|seq|index|phase|remaining|idle|swap|select|sel\b|room|free|emit|"
    r"flag|hit|match|live|epoch|kick|issue|retire|credit|slot|page|beat|burst|rst|reset|wr_en|we\b|"
    r"re\b|strobe|pready|pslverr|ack|go\b|run|step|turn|owner|armed|abort|clear|set\b|gap|read|"
    r"write|move|release|replace|wants|fault|quiesce|range|fits|count|outstanding|depth|level",
    re.IGNORECASE,
)


def strip_comment(text):
    index = text.find("//")
    return text if index < 0 else text[:index]


def depth_change(code):
    words = re.findall(r"\b(begin|end|fork|join)\b", code)
    return sum(1 if word in ("begin", "fork") else -1 for word in words)


def candidate_lines(path):
    """Yield (line number, stripped text, class) for every line that carries logic."""
    lines = path.read_text().splitlines()
    in_assertions = False
    conditional = 0
    in_header = False
    in_declaration = False
    depth = 0
    reset_depth = None
    statement_target = None
    statement_open = False
    for number, raw in enumerate(lines, start=1):
        # assertions run from their label to the end of the module
        if raw.strip() == "// ASSERTIONS":
            in_assertions = True
        if raw.strip().startswith("endmodule"):
            in_assertions = False
        code = strip_comment(raw).strip()
        if not code or in_assertions:
            continue

        # preprocessor branches differ between builds, so none of their lines is drawn
        if re.match(r"^`(ifdef|ifndef)\b", code):
            conditional += 1
            continue
        if code.startswith("`endif"):
            conditional -= 1
            continue
        if code.startswith("`") or conditional:
            continue
        if re.search(r"\b(assert|assume|cover)\s+property\b|\$(error|fatal|warning)\b", code):
            continue

        # module header and multi-line declarations
        if code.startswith("module "):
            in_header = True
        if in_header:
            if code.startswith(");"):
                in_header = False
            continue
        if in_declaration:
            if code.endswith(";"):
                in_declaration = False
            continue

        before = depth
        depth += depth_change(code)
        if re.match(r"^if\s*\(\s*!\s*rst_n\w*\s*\)\s*begin$", code):
            reset_depth = before
            continue
        if reset_depth is not None:
            # the reset branch ends at its own end, and an else on that line is logic again
            if code.startswith("end") and before - 1 <= reset_depth:
                reset_depth = None
            else:
                continue

        # generate conditions fix the structure, not the logic
        if re.search(r"\bbegin\s*:\s*g_\w*$", code):
            continue

        starts_statement = not statement_open
        if DECLARATION.match(code) or TYPED_DECLARATION.match(code):
            if re.match(r"^(parameter|localparam|typedef|function)\b", code) and not code.endswith(";"):
                in_declaration = not code.startswith("function")
            if not CONDITION.match(code):
                statement_open = False
                continue
        if CASE_LABEL.match(code) or PARAMETER_CONNECTION.match(code) or INSTANCE.match(code):
            continue

        # statement target for classification
        condition = CONDITION.match(code)
        if condition:
            statement_target = None
        elif starts_statement:
            target = re.match(r"^(?:assign\s+|return\s+|\.)?([\w.\[\]:+\-*'()]+?)\s*(?:<=|=|\()", code)
            statement_target = target.group(1) if target else code.split()[0]
        statement_open = not (code.endswith(";") or code.endswith("begin") or code.endswith(","))

        if not mutations(code):
            continue
        yield number, raw.strip(), classify(code, condition, statement_target)


def classify(code, condition, target):
    """Control: conditions, pure boolean handshakes and state, counters and enables by name.
    Data: arithmetic, shifts and the muxing of payload."""
    if condition:
        return "control"
    expression = code.split("=", 1)[1] if re.search(r"(?<![<>=!])=(?!=)", code) else code
    expression = re.sub(r"\[[^\]]*\]", "", expression)
    boolean = not re.search(r"[+\-*?{]|<<|>>|(?<![&|])[&|^](?![&|])", expression)
    if boolean and re.search(r"&&|\|\||!|==|!=|<|>", expression):
        return "control"
    if re.search(r"data|value|sum|operand|coef|result|mean|crc|addr|flux|product|\bx\b|upper|own",
                 target or "", re.IGNORECASE):
        return "data"
    return "control" if CONTROL_NAME.search(target or "") else "data"


# FAULT OPERATORS
# Tried in this order, starting at an index fixed by a hash of the line text, and the first one
# that applies is the fault. Each changes the first match outside brackets.
OPERATORS = ["relational", "logical", "bitwise", "arithmetic", "ternary", "negation", "constant",
             "drop_term", "shift"]


def outside_brackets(text):
    """Mask of positions that sit outside [] and outside a sized literal's base."""
    mask = []
    depth = 0
    for character in text:
        if character == "[":
            depth += 1
        mask.append(depth == 0)
        if character == "]":
            depth = max(0, depth - 1)
    return mask


def code_span(text):
    index = text.find("//")
    return text if index < 0 else text[:index]


def replace_first(text, pattern, replacement, skip_assignment=False):
    code = code_span(text)
    mask = outside_brackets(code)
    assignment = re.search(r"(?<![<>=!])<=(?!=)", code) if skip_assignment else None
    for match in re.finditer(pattern, code):
        if not mask[match.start()]:
            continue
        if assignment is not None and match.start() == assignment.start():
            continue
        new = replacement(match) if callable(replacement) else replacement
        return text[:match.start()] + new + text[match.end():]
    return None


def op_relational(text):
    swap = {"==": "!=", "!=": "==", "<": ">=", ">=": "<", ">": "<=", "<=": ">"}
    code = code_span(text)
    # the nonblocking assignment of a statement is not a comparison
    statement = re.match(r"^\s*[\w.\[\]:+\-*'{}, ]+?\s*<=(?!=)", code)
    skip = statement.end() - 2 if statement else -1
    mask = outside_brackets(code)
    for match in re.finditer(r"===|!==|==|!=|<=|>=|(?<![<>])<(?![<=])|(?<![<>\-=])>(?![>=])", code):
        if match.start() == skip or not mask[match.start()] or match.group() in ("===", "!=="):
            continue
        return text[:match.start()] + swap[match.group()] + text[match.end():]
    return None


def op_logical(text):
    return replace_first(text, r"&&|\|\|", lambda m: "||" if m.group() == "&&" else "&&")


def op_bitwise(text):
    return replace_first(text, r"(?<![&|])[&|](?![&|])", lambda m: "|" if m.group() == "&" else "&")


def op_arithmetic(text):
    code = code_span(text)
    pattern = r"(?<=[\w)\]'])\s*([+\-])\s*(?=[\w('])"
    mask = outside_brackets(code)
    for match in re.finditer(pattern, code):
        if not mask[match.start(1)]:
            continue
        if code[match.start(1) + 1:match.start(1) + 2] in ("+", "-", ":", "="):
            continue
        position = match.start(1)
        new = "-" if match.group(1) == "+" else "+"
        return text[:position] + new + text[position + 1:]
    return None


def split_ternary(code):
    """Return (start, question, colon, end) of the first complete top-level c ? a : b."""
    question = code.find("?")
    if question < 0:
        return None
    depth = 0
    colon = None
    end = None
    for index in range(question + 1, len(code)):
        character = code[index]
        if character in "([{":
            depth += 1
        elif character in ")]}":
            if depth == 0:
                end = index
                break
            depth -= 1
        elif character == "?" and depth == 0:
            return None
        elif character == ":" and depth == 0 and colon is None:
            colon = index
        elif character in ";," and depth == 0:
            end = index
            break
    if colon is None or end is None:
        return None
    return question, colon, end


def op_ternary(text):
    code = code_span(text)
    parts = split_ternary(code)
    if parts is None:
        return None
    question, colon, end = parts
    first = code[question + 1:colon].strip()
    second = code[colon + 1:end].strip()
    if not first or not second or first == second:
        return None
    return text[:question + 1] + " " + second + " : " + first + text[end:]


def op_negation(text):
    code = code_span(text)
    condition = re.match(r"^(\s*(?:end\s+else\s+if|else\s+if|if)\s*)\((.*)\)(\s*begin\s*)$", code)
    if condition:
        return condition.group(1) + "(!(" + condition.group(2) + "))" + condition.group(3) + text[len(code):]
    return replace_first(text, r"!(?!=)(?=[\w(])", "")


def op_constant(text):
    swap = {"1'b1": "1'b0", "1'b0": "1'b1", "'0": "'1", "'1": "'0"}
    return replace_first(text, r"1'b[01]|(?<![\w'])'[01](?!\w)", lambda m: swap[m.group()])


def op_drop_term(text):
    code = code_span(text)
    operand = r"!?[\w.]+(?:\[[^\]]*\])*"
    for pattern in (r"\s*(?:&&|\|\|)\s*" + operand + r"(?=\s*[;)]|\s*$)",
                    r"\s*[+\-]\s*(?:1'b1|1)(?=\s*[;)])"):
        match = re.search(pattern, code)
        if match:
            return text[:match.start()] + text[match.end():]
    return None


def op_shift(text):
    swap = {"<<": ">>", ">>": "<<", "<<<": ">>>", ">>>": "<<<"}
    return replace_first(text, r"<<<|>>>|<<|>>", lambda m: swap[m.group()])


OPERATOR_FUNCTIONS = {
    "relational": op_relational,
    "logical": op_logical,
    "bitwise": op_bitwise,
    "arithmetic": op_arithmetic,
    "ternary": op_ternary,
    "negation": op_negation,
    "constant": op_constant,
    "drop_term": op_drop_term,
    "shift": op_shift,
}


def mutations(text):
    result = []
    for name in OPERATORS:
        new = OPERATOR_FUNCTIONS[name](text)
        if new is not None and new != text:
            result.append((name, new))
    return result


def pick_fault(path_name, text):
    """The operator rule: hash the file and line text, start there in OPERATORS, take the first hit."""
    start = hashlib.sha256(f"{path_name}:{text}".encode()).digest()[0] % len(OPERATORS)
    for step in range(len(OPERATORS)):
        name = OPERATORS[(start + step) % len(OPERATORS)]
        new = OPERATOR_FUNCTIONS[name](text)
        if new is not None and new != text:
            return name, new
    return None


# TABLE
def read_table():
    rows = []
    if not TABLE.exists():
        return rows
    lines = TABLE.read_text().splitlines()
    header = lines[0].split("\t")
    if header != COLUMNS:
        raise SystemExit(f"{TABLE}: unexpected header {header}")
    for number, line in enumerate(lines[1:], start=2):
        if not line.strip():
            continue
        fields = line.split("\t")
        if len(fields) != len(COLUMNS):
            raise SystemExit(f"{TABLE}:{number}: {len(fields)} fields, expected {len(COLUMNS)}")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def write_table(rows):
    lines = ["\t".join(COLUMNS)]
    for row in rows:
        lines.append("\t".join(row[column] for column in COLUMNS))
    TABLE.write_text("\n".join(lines) + "\n")


# DRAW
def random_source(folder, seed):
    """A fixed byte stream for shuf, from SHA-256 in counter mode over the seed."""
    folder.mkdir(parents=True, exist_ok=True)
    path = folder / f"random_{seed}.bin"
    blocks = [hashlib.sha256(f"{seed}:{counter}".encode()).digest() for counter in range(32768)]
    path.write_bytes(b"".join(blocks))
    return path


def shuffled(items, source):
    result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(items) + "\n",
                            capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def all_candidates():
    found = []
    for path in sorted((ROOT / "rtl").glob("pmd_*.sv")):
        if path.name in EXCLUDED:
            continue
        for number, text, kind in candidate_lines(path):
            found.append((path, number, text, kind))
    return found


def command_list(arguments):
    for path, number, text, kind in all_candidates():
        print(f"{kind:8} rtl/{path.name}:{number}: {text}")


def pick_lines(by_key, kind, want, source, taken, units=None):
    """Keys of want lines of one class from the shuffled candidates, spread across the units:
    one line a unit on the first pass, then more a unit while lines are missing."""
    keys = [key for key, value in by_key.items()
            if value[3] == kind and (units is None or value[0].stem in units)]
    order = shuffled(keys, source)
    counts = {}
    chosen = []
    for cap in (1, 2, 3, 100):
        for key in order:
            if len(chosen) == want:
                break
            path, number, text, _ = by_key[key]
            unit = path.stem
            if key in chosen or (f"rtl/{path.name}", text) in taken:
                continue
            if counts.get(unit, 0) >= cap:
                continue
            counts[unit] = counts.get(unit, 0) + 1
            chosen.append(key)
    return chosen


def new_row(identifier, by_key, key, kind, tests=None):
    path, number, text, _ = by_key[key]
    operator, new = pick_fault(path.name, text)
    return {
        "id": identifier,
        "unit": path.stem.removeprefix("pmd_"),
        "file": f"rtl/{path.name}",
        "line": str(number),
        "occurrence": occurrence(path.read_text().splitlines(), number, text),
        "class": kind,
        "operator": operator,
        "test": (tests or {}).get(path.stem, UNIT_TESTS[path.stem]),
        "old": text,
        "new": new.strip(),
        "resolution": "-",
    }


def changed_lines(commit):
    """Keys of the lines of rtl/ that were added or rewritten since commit. A line that only
    moved within its own text (realigned or reindented) is not a change."""
    command = ["git", "-C", str(ROOT), "diff", "-U0", "-w", "--no-color", commit, "--", "rtl/"]
    result = subprocess.run(command, capture_output=True, text=True, check=True)
    keys = set()
    name = None
    for line in result.stdout.splitlines():
        if line.startswith("+++ "):
            name = line[6:] if line.startswith("+++ b/") else None
            continue
        hunk = re.match(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", line)
        if hunk and name:
            start = int(hunk.group(1))
            count = int(hunk.group(2)) if hunk.group(2) is not None else 1
            keys.update(f"{name}:{number}" for number in range(start, start + count))
    return keys


def lines_written_by(commits, names):
    """Keys of the lines of the named rtl/ files that git blame -w gives to one of commits."""
    wanted = [commit.lower() for commit in commits]
    keys = set()
    for name in names:
        command = ["git", "-C", str(ROOT), "blame", "-w", "--porcelain", "--", name]
        result = subprocess.run(command, capture_output=True, text=True, check=True)
        for line in result.stdout.splitlines():
            header = re.match(r"^([0-9a-f]{40}) \d+ (\d+)", line)
            if header and any(header.group(1).startswith(commit) for commit in wanted):
                keys.add(f"{name}:{header.group(2)}")
    return keys


def draw_rows(rows, wanted, source, units=None, since=None, tests=None, skip_commits=None):
    """Rows for wanted[kind] more lines of each class, numbered after the last id."""
    taken = {(row["file"], row["old"]) for row in rows}
    by_key = {f"rtl/{path.name}:{number}": (path, number, text, kind)
              for path, number, text, kind in all_candidates()}
    if since is not None:
        changed = changed_lines(since)
        by_key = {key: value for key, value in by_key.items() if key in changed}
    if skip_commits:
        names = sorted({key.rsplit(":", 1)[0] for key in by_key})
        skipped = lines_written_by(skip_commits, names)
        by_key = {key: value for key, value in by_key.items() if key not in skipped}
    next_id = max([int(row["id"][1:]) for row in rows], default=0) + 1
    added = []
    for kind in ("control", "data"):
        if wanted.get(kind, 0) <= 0:
            continue
        for key in pick_lines(by_key, kind, wanted[kind], source, taken, units):
            added.append(new_row(f"M{next_id:02d}", by_key, key, kind, tests))
            taken.add((added[-1]["file"], added[-1]["old"]))
            next_id += 1
    return added


def command_draw(arguments):
    rows = read_table()
    source = random_source(pathlib.Path(arguments.build), arguments.seed)
    features = set().union(*(feature_ids(feature) for feature in FEATURE_DRAWS.values()))
    first = [row for row in rows if row_number(row) not in features]
    wanted = {kind: PER_CLASS - sum(1 for row in first if row["class"] == kind)
              for kind in ("control", "data")}
    added = draw_rows(rows, wanted, source)
    write_table(rows + added)
    print(f"{len(added)} rows added to {TABLE.relative_to(ROOT)}, {len(rows) + len(added)} in all")


# FEATURE DRAWS
# A feature that adds or changes units adds rows of its own to the table, drawn from those units
# with the line rules and operators above, half in each class. Its rows are numbered from
# first_id, so that a second run of the same draw adds nothing. A row of the draw that leaves the
# table is replaced by a run with the next seed, as for the first draw, and the id of the new row
# goes into the feature's replacements. Every row outside these ids belongs to the first draw.
# A feature may restrict its lines to those changed since a commit (since), and may give a unit
# a test of its own (tests) where the unit's usual test leaves the feature off.
FEATURE_DRAWS = {
    "charge_sharing": {
        "seed": "pmd_charge_sharing_1",
        "first_id": 34,
        "rows": 10,
        "units": ["pmd_neighbour", "pmd_log_norm", "pmd_log_unit", "pmd_badpix", "pmd_ingress"],
    },
    "pileup": {
        "seed": "pmd_pileup_1",
        "first_id": 44,
        "rows": 10,
        "units": ["pmd_rate_corr", "pmd_cal_loader", "pmd_cal_sink", "pmd_regs", "pmd_view_seq"],
        "replacements": [77],
    },
    # Only the lines that binning added or rewrote since 09eb127 are drawn. The ingress unit test
    # ties the row-mode input low and top.malformed_views leaves binning off, so those units take
    # the top-level tests that run their binning lines.
    "binning": {
        "seed": "pmd_binning_1",
        "first_id": 56,
        "rows": 10,
        "units": ["pmd_binning", "pmd_neighbour", "pmd_log_norm", "pmd_log_unit", "pmd_view_seq",
                  "pmd_cal_loader", "pmd_ingress", "pmd_rate_corr"],
        "since": "09eb127",
        "tests": {"pmd_ingress": "neighbour.row_wide", "pmd_view_seq": "binning.alone"},
    },
    # Only the lines changed since e00705b are drawn, less those that git blame -w gives to the
    # in-flight change of binning, which landed after that commit as well (d738794 and 296bea9
    # in rtl/, the others touch the top only). The loader did not change with drift, and the
    # neighbour unit and the rate corrector only carry the drift bits, so none of the three has a
    # candidate. The registers' and the view sequencer's usual tests leave drift off.
    "drift": {
        "seed": "pmd_drift_1",
        "first_id": 67,
        "rows": 10,
        "units": ["pmd_air_drift", "pmd_log_norm", "pmd_view_seq", "pmd_ingress", "pmd_regs",
                  "pmd_binning", "pmd_neighbour", "pmd_rate_corr"],
        "since": "e00705b",
        "skip_commits": ["d738794", "296bea9", "798e806", "afae4b3"],
        "tests": {"pmd_regs": "drift.register_reads", "pmd_view_seq": "drift.air_reload_under_traffic"},
    },
    # Only the lines changed since c877eac are drawn. The packer, the statistics and the registers
    # keep their usual tests for other draws, but those leave compression off, so their rows run
    # the compression runs that read the changed lines.
    "compress": {
        "seed": "pmd_compress_1",
        "first_id": 78,
        "rows": 10,
        "units": ["pmd_compress", "pmd_out_pack", "pmd_stats", "pmd_regs"],
        "since": "c877eac",
        "tests": {"pmd_out_pack": "compress.mode_toggle_backpressure",
                  "pmd_stats": "compress.register_reads", "pmd_regs": "compress.register_reads"},
    },
}


def row_number(row):
    return int(row["id"][1:])


def feature_ids(feature):
    first = feature["first_id"]
    return set(range(first, first + feature["rows"])) | set(feature.get("replacements", []))


def command_draw_feature(arguments):
    feature = FEATURE_DRAWS[arguments.feature]
    rows = read_table()
    units = set(feature["units"])
    ids = feature_ids(feature)
    own = [row for row in rows if row_number(row) in ids]
    later = [row for row in rows if row_number(row) >= feature["first_id"] and row not in own]
    if later and not own:
        raise SystemExit(f"rows {' '.join(row['id'] for row in later)} follow the first id of "
                         f"{arguments.feature}, so its draw cannot be completed in place")
    half = feature["rows"] // 2
    wanted = {"control": half, "data": feature["rows"] - half}
    for row in own:
        wanted[row["class"]] -= 1
    seed = arguments.seed or feature["seed"]
    source = random_source(pathlib.Path(arguments.build), seed)
    added = draw_rows(rows, wanted, source, units, feature.get("since"), feature.get("tests"),
                      feature.get("skip_commits"))
    if added and int(added[0]["id"][1:]) < feature["first_id"]:
        raise SystemExit(f"the table ends below M{feature['first_id']:02d}, the first id of "
                         f"{arguments.feature}")
    write_table(rows + added)
    print(f"{arguments.feature}: {len(added)} rows added with the seed {seed}, "
          f"{len(own) + len(added)} of {feature['rows']} drawn")
    outside = [row["id"] for row in added if row_number(row) not in ids]
    if outside:
        print(f"add {' '.join(outside)} to the replacements of {arguments.feature}")


# RUN
COPIED = ["Makefile", "tools", "rtl", "dv", "scripts"]


def copy_tree(destination):
    if destination.exists():
        shutil.rmtree(destination)
    destination.mkdir(parents=True)
    ignore = shutil.ignore_patterns("__pycache__", "*.pyc", "sim_build", "results.xml")
    for name in COPIED:
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, destination / name, ignore=ignore)
        else:
            shutil.copy2(source, destination / name)
    # the copy needs the mutant test targets even where the Makefile does not include them yet
    makefile = destination / "Makefile"
    if "dv/mutants.mk" not in makefile.read_text():
        with makefile.open("a") as stream:
            stream.write("\ninclude dv/mutants.mk\n")


def occurrence(lines, number, text):
    """Ordinal of the line among identical lines of its file, as k/n."""
    matches = [index for index, line in enumerate(lines, start=1) if line.strip() == text]
    return f"{matches.index(number) + 1}/{len(matches)}"


def locate(lines, row):
    """Line index of the row's old text, or None if gone. The line is the same ordinal among
    identical lines while their count is unchanged, else the one nearest the recorded line."""
    matches = [index for index, line in enumerate(lines) if line.strip() == row["old"]]
    if not matches:
        return None
    ordinal, count = (int(part) for part in row["occurrence"].split("/"))
    if len(matches) == count:
        return matches[ordinal - 1]
    recorded = int(row["line"]) - 1
    return min(matches, key=lambda index: abs(index - recorded))


def apply_fault(repo, row):
    path = repo / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = locate(lines, row)
    if index is None:
        return False
    line = lines[index]
    indent = line[:len(line) - len(line.lstrip())]
    ending = "\n" if line.endswith("\n") else ""
    lines[index] = indent + row["new"] + ending
    path.write_text("".join(lines))
    return True


# Self-checking SystemVerilog testbenches, judged by exit status; every other test is cocotb.
SV_TESTS = {"unit.ram_wrappers", "unit.ram_wrappers.macros", "mutants.ram_tiling", "unit.binning",
            "unit.binning.row4", "unit.binning.bins6", "macros.unit.binning"}


def judge(test, run_folder, log_text):
    """Outcome of one test run: passed, failed, no build, timeout or error, with a detail."""
    status_file = run_folder / "exit_status"
    status = int(status_file.read_text().strip()) if status_file.exists() else None
    results = run_folder / "results.xml"
    if status is None:
        return "error", "no exit status"
    if status in (124, 137):
        return "timeout", f"wall-clock limit (exit status {status})"
    compile_error = re.search(r"^\S+:\d+: error: .*$", log_text, re.MULTILINE)
    runtime_error = re.search(r"^ERROR: .*$", log_text, re.MULTILINE)
    if test in SV_TESTS:
        if status == 0:
            return "passed", "exit status 0"
        if compile_error and not runtime_error:
            return "no build", compile_error.group(0).strip()
        detail = runtime_error.group(0).strip() if runtime_error else f"exit status {status}"
        return "failed", detail
    if not results.exists():
        if compile_error:
            return "no build", compile_error.group(0).strip()
        return "error", f"no results file (exit status {status})"
    try:
        root = ElementTree.parse(results).getroot()
    except ElementTree.ParseError as error:
        return "error", f"unreadable results file ({error})"
    failures = []
    cases = 0
    for element in root.iter("testcase"):
        cases += 1
        found = element.find("failure")
        if found is None:
            found = element.find("error")
        if found is not None:
            message = (found.get("message") or "failed").splitlines()
            failures.append(f"{element.get('name')}: {message[0] if message else 'failed'}")
        elif element.find("skipped") is not None:
            failures.append(f"{element.get('name')}: skipped")
    if cases == 0:
        return "error", "no test case ran"
    if failures:
        return "failed", failures[0]
    if status != 0:
        # the simulator reports a failed assertion or $error in its exit status and its log only
        detail = runtime_error.group(0).strip() if runtime_error else f"simulator exit status {status}"
        return "failed", detail
    return "passed", f"{cases} cases passed"


def run_test(repo, test, wall_limit):
    command = ["make", "-s", "-C", str(repo), f"run-{test}", "BUILD=build",
               f"SIM_WALL_LIMIT={wall_limit}"]
    started = time.monotonic()
    result = subprocess.run(command, capture_output=True, text=True)
    elapsed = time.monotonic() - started
    run_folder = repo / "build" / "test" / test
    log_file = run_folder / "sim.log"
    log_text = log_file.read_text(errors="replace") if log_file.exists() else result.stdout + result.stderr
    if result.returncode != 0 and not (run_folder / "exit_status").exists():
        return "error", f"make failed: {(result.stdout + result.stderr).strip()[-200:]}", elapsed
    outcome, detail = judge(test, run_folder, log_text)
    return outcome, detail, elapsed


def run_baseline(build, test, wall_limit):
    repo = build / f"base.{test}" / "repo"
    copy_tree(repo)
    return run_test(repo, test, wall_limit)


def run_row(build, row, wall_limit):
    repo = build / row["id"] / "repo"
    copy_tree(repo)
    if not apply_fault(repo, row):
        return "line gone", "old text not found", 0.0
    outcome, detail, elapsed = run_test(repo, row["test"], wall_limit)
    verdict = {
        "failed": "killed",
        "passed": "survived",
        "no build": "no build",
        "timeout": "timeout",
        "error": "error",
    }[outcome]
    return verdict, detail, elapsed


def resolution_kind(row):
    return row["resolution"].split(":", 1)[0]


# Rows settled by a proof rather than by their test.
PROOFS = ("eqy", "miter")


def read_known(path):
    """Known issues as {pattern: reason}, one line each, the same list as make test reads."""
    known = {}
    if not path.exists():
        raise SystemExit(f"{path}: known-issue list is missing")
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        parts = text.split(None, 1)
        if len(parts) < 2:
            raise SystemExit(f"{path}:{number}: a known issue needs a reason")
        known[parts[0]] = parts[1]
    return known


def known_reason(known, identifier):
    for pattern, reason in known.items():
        if fnmatch.fnmatchcase(identifier, pattern):
            return reason
    return None


def command_run(arguments):
    rows = read_table()
    build = pathlib.Path(arguments.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    held = set(arguments.hold or [])
    if arguments.ids:
        selected = [row for row in rows if row["id"] in arguments.ids]
        missing = set(arguments.ids) - {row["id"] for row in selected}
        if missing:
            raise SystemExit(f"no such rows: {' '.join(sorted(missing))}")
    else:
        selected = [row for row in rows if row["id"] not in held]
    if arguments.first_draw:
        features = set().union(*(feature_ids(feature) for feature in FEATURE_DRAWS.values()))
        selected = [row for row in selected if row_number(row) not in features]
    started = time.monotonic()

    # every test once on the unchanged copy, so that a failing test is never taken for a kill
    tests = sorted({row["test"] for row in selected if resolution_kind(row) not in PROOFS})
    baseline = {}
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        futures = {}
        if not arguments.no_baseline:
            for test in tests:
                futures[pool.submit(run_baseline, build, test, arguments.wall_limit)] = ("base", test)
        for row in selected:
            kind = resolution_kind(row)
            if kind == "eqy":
                futures[pool.submit(run_proof, build, row)] = ("row", row["id"])
            elif kind == "miter":
                futures[pool.submit(run_miter, build, row, rows, arguments.wall_limit)] = ("row", row["id"])
            else:
                futures[pool.submit(run_row, build, row, arguments.wall_limit)] = ("row", row["id"])
        for future in concurrent.futures.as_completed(futures):
            kind, key = futures[future]
            try:
                value = future.result()
            except Exception as error:  # a crash of the runner is a failed row
                value = ("error", f"runner crashed: {error}", 0.0)
            if kind == "base":
                baseline[key] = value
                print(f"  BASE  {key:28} {value[0]:9} {value[2]:6.1f}s  {value[1]}", flush=True)
            else:
                results[key] = value
                print(f"  MUT   {key:28} {value[0]:9} {value[2]:6.1f}s  {value[1]}", flush=True)

    # judge
    known = read_known(pathlib.Path(arguments.known)) if arguments.known else {}
    bad = []
    counts = {}
    lines = []
    for test, (outcome, detail, _) in sorted(baseline.items()):
        if outcome != "passed":
            bad.append(f"baseline of {test} did not pass: {outcome}, {detail}")
    for row in selected:
        verdict, detail, _ = results[row["id"]]
        if verdict == "survived" and resolution_kind(row) == "waived":
            verdict, detail = "waived", row["resolution"].split(":", 1)[1].strip()
        base = baseline.get(row["test"])
        if verdict == "killed" and base is not None and base[0] != "passed":
            verdict = "unjudged"
        reason = known_reason(known, f"mutants.{row['id']}")
        if verdict == "survived" and reason is not None:
            # a listed survivor is reported, and fails no run
            verdict, detail = "known issue", reason
        counts[verdict] = counts.get(verdict, 0) + 1
        lines.append(f"{row['id']}\t{row['unit']}\t{row['test']}\t{verdict}\t{detail}")
        if verdict not in ("killed", "equivalent", "waived", "known issue"):
            bad.append(f"{row['id']} {verdict}: {detail}")

    waivers = [row["id"] for row in rows if resolution_kind(row) == "waived"]
    if len(waivers) > MAX_WAIVERS:
        bad.append(f"{len(waivers)} rows waived ({' '.join(waivers)}), at most {MAX_WAIVERS} allowed")

    report = build / "results.tsv"
    report.write_text("id\tunit\ttest\toutcome\tdetail\n" + "\n".join(lines) + "\n")
    for message in bad:
        print(f"FAILED {message}")
    named = [("killed", "killed"), ("equivalent", "proved"), ("waived", "waived"),
             ("known issue", "known issues"), ("survived", "survived")]
    summary = ", ".join(f"{counts.pop(key, 0)} {name}" for key, name in named)
    summary += "".join(f", {count} {name}" for name, count in sorted(counts.items()))
    elapsed = time.monotonic() - started
    print(f"mutants: {len(selected)} rows, {summary} in {elapsed:.0f} s")
    return 1 if bad or not selected else 0


# EQUIVALENCE
def run_proof(build, row):
    """Prove the mutated unit equal to the original with eqy; the proof script sits in the table."""
    folder = build / row["id"] / "eqy"
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    gold = folder / "gold"
    gate = folder / "gate"
    for side in (gold, gate):
        (side / "rtl").mkdir(parents=True)
        shutil.copy2(ROOT / "rtl" / "pmd_pkg.sv", side / "rtl" / "pmd_pkg.sv")
        shutil.copy2(ROOT / row["file"], side / row["file"])
    if not apply_fault(gate, row):
        return "line gone", "old text not found", 0.0
    # assertions drive no logic and not all of them parse in the proof front end, so both
    # sides lose the same assertion section
    for side in (gold, gate):
        path = side / row["file"]
        kept = []
        skipping = False
        for line in path.read_text().splitlines(keepends=True):
            if line.strip() == "// ASSERTIONS":
                skipping = True
            if line.strip().startswith("endmodule"):
                skipping = False
            if not skipping:
                kept.append(line)
        path.write_text("".join(kept))
    top = pathlib.Path(row["file"]).stem
    script = folder / "mutant.eqy"
    script.write_text(
        "[gold]\n"
        f"read_slang -D SYNTHESIS {gold}/rtl/pmd_pkg.sv {gold}/{row['file']} --top {top}\n"
        "prep -top " + top + "\n\n"
        "[gate]\n"
        f"read_slang -D SYNTHESIS {gate}/rtl/pmd_pkg.sv {gate}/{row['file']} --top {top}\n"
        "prep -top " + top + "\n\n"
        "[strategy sby]\nuse sby\ndepth 10\nengine smtbmc bitwuzla\n"
    )
    started = time.monotonic()
    result = subprocess.run(["eqy", "-f", "-d", str(folder / "work"), str(script)],
                            capture_output=True, text=True)
    elapsed = time.monotonic() - started
    text = result.stdout + result.stderr
    if result.returncode == 0 and re.search(r"Successfully proved designs equivalent", text):
        return "equivalent", "eqy proved the mutated unit equal to the original", elapsed
    return "error", f"eqy did not prove equivalence (exit status {result.returncode})", elapsed


# MITER PROOFS
# A row whose eqy run cannot close is proved with a miter of its own under formal/mutants/<id>/:
# a harness that holds the original unit as gold and the mutated copy, renamed with the suffix
# _mutant, and one SymbiYosys file named after the row. Its control row, a fault in the same file
# that a test kills, must not be proved by the same miter, so that a harness that proves anything
# is caught.
MITER_CONTROLS = {"M01": "M18", "M41": "M28", "M52": "M46"}

# Where the mutated unit is proved inside the unit that instantiates it, the runner also writes a
# copy of that parent, renamed with the suffix _mutant, that instantiates the mutated unit.
MITER_PARENTS = {"M41": ["pmd_log_norm"]}


def prepare_miter(folder, row, fault, harness):
    if folder.exists():
        shutil.rmtree(folder)
    shutil.copytree(harness, folder)
    shutil.copytree(ROOT / "rtl", folder / "rtl")
    mutated = folder / "mutant"
    (mutated / "rtl").mkdir(parents=True)
    shutil.copy2(ROOT / row["file"], mutated / row["file"])
    if not apply_fault(mutated, fault):
        return None
    top = pathlib.Path(row["file"]).stem
    text, renamed = re.subn(rf"^module {top}\b", f"module {top}_mutant", (mutated / row["file"]).read_text(),
                            count=1, flags=re.MULTILINE)
    if renamed != 1:
        return None
    copy = folder / "rtl" / f"{top}_mutant.sv"
    copy.write_text(text)
    for parent in MITER_PARENTS.get(row["id"], []):
        text, renamed = re.subn(rf"^module {parent}\b", f"module {parent}_mutant",
                                (ROOT / "rtl" / f"{parent}.sv").read_text(), count=1, flags=re.MULTILINE)
        text, instances = re.subn(rf"^(\s*){top}(\s*#\s*\()", rf"\g<1>{top}_mutant\g<2>", text,
                                  flags=re.MULTILINE)
        if renamed != 1 or instances != 1:
            return None
        (folder / "rtl" / f"{parent}_mutant.sv").write_text(text)
    return copy


def run_sby(folder, script, wall_limit):
    """Status of every task of the file, one DONE line each."""
    command = ["timeout", "--kill-after=30", str(wall_limit), "sby", "-f", script.name]
    result = subprocess.run(command, cwd=folder, capture_output=True, text=True)
    (folder / "sby.log").write_text(result.stdout + result.stderr)
    if result.returncode in (124, 137):
        return ["timeout"]
    statuses = re.findall(r"DONE \((\w+), rc=\d+\)", result.stdout)
    return statuses or [f"no result (exit status {result.returncode})"]


def run_miter(build, row, rows, wall_limit):
    """Prove the mutated unit equal to the original with the row's miter, by induction."""
    name = row["id"].lower()
    harness = MITERS / name
    script = harness / f"{name}.sby"
    if not script.exists():
        return "error", f"{script.relative_to(ROOT)} is missing", 0.0
    control_id = MITER_CONTROLS.get(row["id"])
    control = next((other for other in rows if other["id"] == control_id), None)
    if control is None or control["file"] != row["file"]:
        return "error", f"no control row in {row['file']} for the miter", 0.0
    started = time.monotonic()
    folder = build / row["id"] / "miter"
    if prepare_miter(folder, row, row, harness) is None:
        return "line gone", "old text not found", 0.0
    statuses = run_sby(folder, script, wall_limit)
    control_folder = build / row["id"] / f"control.{control_id}"
    if prepare_miter(control_folder, row, control, harness) is None:
        return "error", f"control {control_id}: old text not found", 0.0
    control_statuses = run_sby(control_folder, script, wall_limit)
    elapsed = time.monotonic() - started
    # the control must fail in every task, and the row must pass in every task
    if not all(status in ("FAIL", "UNKNOWN") for status in control_statuses):
        return "error", f"control {control_id} gave {' '.join(control_statuses)}", elapsed
    control_text = f"control {control_id} {' '.join(sorted(set(control_statuses)))}"
    if all(status == "PASS" for status in statuses):
        return "equivalent", f"miter proved by induction in {len(statuses)} builds, {control_text}", elapsed
    if "timeout" in statuses:
        return "timeout", "miter proof hit the wall-clock limit", elapsed
    return "error", f"miter proof gave {' '.join(statuses)}", elapsed

def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    listing = commands.add_parser("list")
    listing.set_defaults(function=command_list)
    draw = commands.add_parser("draw")
    draw.add_argument("--seed", default="pmd_mutants_1")
    draw.add_argument("--build", default=str(ROOT / "build" / "mutants"))
    draw.set_defaults(function=command_draw)
    feature = commands.add_parser("draw-feature")
    feature.add_argument("feature", choices=sorted(FEATURE_DRAWS))
    feature.add_argument("--seed", help="the feature's seed unless a replacement row is drawn")
    feature.add_argument("--build", default=str(ROOT / "build" / "mutants"))
    feature.set_defaults(function=command_draw_feature)
    run = commands.add_parser("run")
    run.add_argument("ids", nargs="*")
    run.add_argument("--build", default=str(ROOT / "build" / "mutants"))
    run.add_argument("--jobs", type=int, default=6)
    run.add_argument("--wall-limit", type=int, default=900)
    run.add_argument("--hold", nargs="*", help="rows kept out of the run")
    run.add_argument("--no-baseline", action="store_true")
    run.add_argument("--first-draw", action="store_true", help="only the rows of the first draw")
    run.add_argument("--known", help="known-issue list; a survivor listed as mutants.ID fails no run")
    run.set_defaults(function=command_run)
    arguments = parser.parse_args()
    return arguments.function(arguments) or 0


if __name__ == "__main__":
    sys.exit(main())
