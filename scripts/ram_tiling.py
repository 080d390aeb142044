#!/usr/bin/env python3
import argparse
import json
import os
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
PACKAGE = ROOT / "dv/unit/ram_tiling/ram_reference_pkg.sv"
WRAPPERS = ("pmd_ram_1p", "pmd_ram_1r1w")

# RULE
# The cost rule of doc/synthesis.rst (Memories): footprint with the placement halo, flops by the
# bit, and the three platform macros that the wrappers leave out.
HALO_NM = 2000
FLOP_BIT_NM2 = 580_000
LEFT_OUT = {"fakeram_256x64", "fakeram7_128x64", "fakeram7_64x256"}

# BUILDS
# The default and swept builds, and the defines of the macros.* unit runs that differ from them
BUILD_FILES = ("bins2", "bins6", "lanes4", "lanes16")
UNIT_BUILDS = {
    "ROW_MAX 8": ["+define+PMD_ROW_MAX=8"],
    "BINS 2, LANES 4": ["+define+PMD_BINS=2", "+define+PMD_LANES=4"],
    "BINS 6": ["+define+PMD_BINS=6"],
    "BINS 5, LANES 16, ROW_MAX 256": ["+define+PMD_BINS=5", "+define+PMD_LANES=16",
                                      "+define+PMD_ROW_MAX=256"],
}

# Shapes besides the builds' memories, so that every kind wins somewhere and each wrapper's choice
# is checked just below and just above the size where macros take less area than flops.
PROBES = [(64, 44), (64, 64), (128, 11), (256, 64), (256, 96), (256, 128), (256, 256), (300, 50),
          (512, 8), (16384, 16), (16, 15), (16, 16), (8, 45), (8, 46)]


def read_lef(path):
    text = path.read_text()
    name = re.search(r"^MACRO (\S+)", text, re.M).group(1)
    size = re.search(r"^\s*SIZE ([\d.]+) BY ([\d.]+) ;", text, re.M)
    pins = {}
    for pin in re.findall(r"^\s*PIN (\w+)(?:\[\d+\])?\s*$", text, re.M):
        pins[pin] = pins.get(pin, 0) + 1
    two_port = "wmask_in" in pins
    data = pins["rdata_out" if two_port else "rd_out"]
    address = pins["raddr_in" if two_port else "addr_in"]
    depth = 1 << address

    # the name, the depth property and the address width must agree
    words = re.search(r"_(\d+)x(\d+)$", name)
    declared = re.search(r"PROPERTY depth (\d+)", text)
    if (int(words.group(1)), int(words.group(2))) != (depth, data) or \
            (declared and int(declared.group(1)) != depth):
        raise SystemExit(f"{path}: pins give {depth} x {data}, not the shape of its name")
    return {"name": name, "depth": depth, "width": data, "two_port": two_port,
            "x": round(float(size.group(1)) * 1000), "y": round(float(size.group(2)) * 1000)}


def footprint(macro):
    return (macro["x"] + 2 * HALO_NM) * (macro["y"] + 2 * HALO_NM)


def tilings(macro, depth, width):
    """(words a row, macros) of every tiling that the macro allows."""
    words = 1
    while words == 1 or (macro["two_port"] and words * width <= macro["width"]):
        rows = -(-depth // words)
        lines = -(-rows // macro["depth"])
        columns = -(-(words * width) // macro["width"])
        yield words, lines * columns
        words *= 2


def choose(macros, depth, width, two_port):
    """Every kind that the wrapper may use, cheapest first, and the cost of flops."""
    costs = []
    for macro in macros:
        if two_port and not macro["two_port"]:
            continue
        count = min(count for _, count in tilings(macro, depth, width))
        words = max(words for words, n in tilings(macro, depth, width) if n == count)
        costs.append((count * footprint(macro), macro["name"], count, words))
    costs.sort()
    return costs, depth * width * FLOP_BIT_NM2


def memory_shapes(build_sources):
    """{(depth, width): [(instance path, port), ...]} of the wrappers of one build."""
    with tempfile.TemporaryDirectory() as folder:
        dump = Path(folder) / "ast.json"
        result = subprocess.run(["slang", "--quiet", *build_sources, "--top", "pmd_top",
                                 "--ast-json", str(dump)], cwd=ROOT, capture_output=True,
                                text=True)
        if result.returncode != 0:
            raise SystemExit(f"slang {' '.join(build_sources)} failed:\n{result.stderr}")
        tree = json.loads(dump.read_text())

    # a body repeated in a generate loop is given once, then by its address
    bodies = {}

    def index(node):
        if isinstance(node, dict):
            if "addr" in node and node.get("kind") == "InstanceBody":
                bodies[str(node["addr"])] = node
            for value in node.values():
                index(value)
        elif isinstance(node, list):
            for item in node:
                index(item)

    shapes = {}

    def walk(node, path):
        if isinstance(node, list):
            for item in node:
                walk(item, path)
            return
        if not isinstance(node, dict):
            return
        name = node.get("name", "")
        if node.get("kind") == "Instance":
            body = node.get("body", {})
            if isinstance(body, str):
                body = bodies[body.split()[0]]
            if body.get("name") in WRAPPERS:
                parameters = {member.get("name"): member.get("value")
                              for member in body.get("members", [])
                              if member.get("kind") == "Parameter"}
                shape = tuple(int(parameters[key].split("'d")[-1]) for key in ("DEPTH", "WIDTH"))
                port = "1r1w" if body["name"] == "pmd_ram_1r1w" else "1p"
                shapes.setdefault(shape, []).append((f"{path}.{name}".split(".", 1)[-1], port))
                return
            path = f"{path}.{name}" if path else name
            walk(body, path)
            return
        if node.get("kind") in ("GenerateBlock", "GenerateBlockArray") and name:
            path = f"{path}.{name}"
        for value in node.values():
            if isinstance(value, (list, dict)):
                walk(value, path)

    index(tree["design"])
    walk(tree["design"], "")
    if not shapes:
        raise SystemExit(f"no RAM wrapper found in {' '.join(build_sources)}")
    return shapes


def all_shapes():
    builds = {"default": ["-f", "rtl/pmd.f"]}
    builds.update({f"build_{name}": ["-f", f"rtl/build_{name}.f"] for name in BUILD_FILES})
    builds.update({name: ["-f", "rtl/pmd.f", *defines] for name, defines in UNIT_BUILDS.items()})
    found = {}
    for build, sources in builds.items():
        for shape, memories in memory_shapes(sources).items():
            found.setdefault(shape, []).extend((build, *memory) for memory in memories)
    for shape in PROBES:
        found.setdefault(shape, []).append(("probe", "", ""))
    return found


def sv_package(macros, shapes):
    kinds = sorted((m for m in macros if m["name"] not in LEFT_OUT),
                   key=lambda m: (m["two_port"], m["depth"], m["width"], m["name"]))
    index = {m["name"]: i for i, m in enumerate(kinds)}
    problems = []
    rows = []
    reached = set()
    default_kinds = set()
    for (depth, width), memories in sorted(shapes.items()):
        row = [str(depth), str(width)]
        notes = []
        for two_port in (False, True):
            costs, flops = choose(macros, depth, width, two_port)
            best, name, count, words = costs[0]
            port = "1r1w" if two_port else "1p"
            if len(costs) > 1 and costs[1][0] == best or best == flops:
                problems.append(f"{depth} x {width} {port}: a tie, which the rule leaves open")
            if best >= flops:
                row += ["-1", "0", "0"]
                notes.append("flops")
                continue
            if name in LEFT_OUT:
                problems.append(f"{depth} x {width} {port}: {name} is cheapest but left out")
                row += ["-2", "0", "0"]
                continue
            reached.add(name)
            if ("default", port) in {(build, used) for build, _, used in memories}:
                default_kinds.add(name)
            row += [str(index[name]), str(count), str(words)]
            notes.append(f"{count} {name}")
        build, path, port = memories[0]
        where = f"{build} {path} ({port})" if path else build
        rows.append((row, f"{', '.join(notes)}; {where}"))
    problems += [f"{m['name']} is the choice of no shape" for m in kinds if m["name"] not in reached]

    # the layout reads the LEFs of the default build's kinds
    config = (ROOT / "syn/config.mk").read_text()
    listed = set(re.findall(r"/lef/(\w+)\.lef", config.split("ADDITIONAL_LIBS")[0]))
    if listed != default_kinds:
        problems.append(f"syn/config.mk names {sorted(listed)}, the default build takes "
                        f"{sorted(default_kinds)}")

    lines = [
        "// Generated by scripts/ram_tiling.py from the platform LEFs and the builds' memories, with",
        "// the cost rule of doc/synthesis.rst. Rewrite with python3 scripts/ram_tiling.py --write,",
        "// and compare with --check, both with FLOW_HOME set and slang on the path.",
        "package ram_reference_pkg;",
        "",
        "  typedef struct {",
        "    string       name;",
        "    int unsigned depth;",
        "    int unsigned width;",
        "    bit          two_port;",
        "    longint      size_x;  // LEF SIZE in nm",
        "    longint      size_y;",
        "  } macro_t;",
        "",
        "  // PLATFORM MACROS",
        f"  localparam int unsigned KINDS = {len(kinds)};",
        "  localparam macro_t MACROS[KINDS] = '{",
        ",\n".join(f"      '{{\"{m['name']}\", {m['depth']}, {m['width']}, 1'b{int(m['two_port'])}, "
                   f"{m['x']}, {m['y']}}}" for m in kinds),
        "  };",
        "",
        "  // CHOICES",
        "  // kind is an index of MACROS, or -1 for flops, words the words of one macro row. The",
        "  // comment gives the one-port and two-port choices and the first memory of the shape.",
        "  typedef struct {",
        "    int unsigned depth;",
        "    int unsigned width;",
        "    int          single_kind;",
        "    int unsigned single_count;",
        "    int unsigned single_words;",
        "    int          dual_kind;",
        "    int unsigned dual_count;",
        "    int unsigned dual_words;",
        "  } shape_t;",
        "",
        f"  localparam int unsigned SHAPES = {len(rows)};",
        "  localparam shape_t SHAPE[SHAPES] = '{",
    ]
    for number, (row, note) in enumerate(rows):
        comma = "," if number < len(rows) - 1 else ""
        lines.append(f"      '{{{', '.join(row)}}}{comma}  // {note}")
    lines += [
        "  };",
        "",
        "  function automatic int shape_index(int unsigned depth, int unsigned width);",
        "    for (int i = 0; i < SHAPES; i++) begin",
        "      if (SHAPE[i].depth == depth && SHAPE[i].width == width) begin",
        "        return i;",
        "      end",
        "    end",
        "    return -1;",
        "  endfunction",
        "",
        "  // the kind, or -1 for flops and for a shape not in the table",
        "  function automatic int cheapest(int unsigned depth, int unsigned width, bit two_port);",
        "    int i;",
        "    i = shape_index(depth, width);",
        "    if (i < 0) begin",
        "      return -1;",
        "    end",
        "    return two_port ? SHAPE[i].dual_kind : SHAPE[i].single_kind;",
        "  endfunction",
        "",
        "  function automatic bit uses_macro(int unsigned depth, int unsigned width, bit two_port);",
        "    return cheapest(depth, width, two_port) >= 0;",
        "  endfunction",
        "",
        "  function automatic longint words_per_row(int kind, int unsigned width);",
        "    for (int i = 0; i < SHAPES; i++) begin",
        "      if (SHAPE[i].width == width && SHAPE[i].dual_kind == kind) begin",
        "        return SHAPE[i].dual_words;",
        "      end",
        "    end",
        "    return 1;",
        "  endfunction",
        "",
        "endpackage",
        "",
    ]
    return "\n".join(lines), problems


def main():
    parser = argparse.ArgumentParser()
    action = parser.add_mutually_exclusive_group(required=True)
    action.add_argument("--write", action="store_true", help="rewrite the committed table")
    action.add_argument("--check", action="store_true", help="compare the committed table")
    parser.add_argument("--lef-dir", type=Path,
                        default=Path(os.environ.get("FLOW_HOME", "")) / "platforms/asap7/lef")
    args = parser.parse_args()

    if "FLOW_HOME" not in os.environ and not args.lef_dir.is_absolute():
        raise SystemExit("FLOW_HOME is not set and no --lef-dir given")
    lefs = sorted(args.lef_dir.glob("fakeram*.lef")) + sorted(args.lef_dir.glob("fakeregfile*.lef"))
    if not lefs:
        raise SystemExit(f"no macro LEF in {args.lef_dir}")
    macros = [read_lef(path) for path in lefs]
    missing = LEFT_OUT - {m["name"] for m in macros}
    if missing:
        raise SystemExit(f"not in the platform: {', '.join(sorted(missing))}")

    text, problems = sv_package(macros, all_shapes())
    for problem in problems:
        print(problem, file=sys.stderr)
    if args.write and problems:
        print(f"{PACKAGE.relative_to(ROOT)} not written", file=sys.stderr)
    elif args.write:
        PACKAGE.write_text(text)
        print(f"wrote {PACKAGE.relative_to(ROOT)}")
    elif PACKAGE.read_text() != text:
        print(f"{PACKAGE.relative_to(ROOT)} differs from the LEFs and builds", file=sys.stderr)
        return 1
    else:
        print(f"{PACKAGE.relative_to(ROOT)} matches the LEFs and builds")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
