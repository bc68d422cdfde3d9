#!/usr/bin/env python3
import argparse
import csv
import json
import re
import subprocess
import sys
import tempfile
from pathlib import Path

SEED = 4021
HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
OPERATORS = HERE / "operators.tsv"
COLUMNS = ["id", "unit", "kind", "file", "line", "operator", "old", "new", "test", "ci", "result",
           "waiver"]
TITLE = [
    "# Deliberate test bugs. Every row is a one-line fault that run.sh applies to a copy of the",
    "# design under the build folder. None of them is ever applied to rtl/ itself.",
]
DEFAULT_TEST = "random_small"
BUILDS = [["-GPPC=4", "-GITERS=3"], ["-GPPC=4", "-GITERS=1"], ["-GPPC=2", "-GITERS=3"]]

CODEC_UNITS = {
    "assembler": ["rtl/assembler/gfbc_assembler.sv"],
    "palette": sorted(str(path.relative_to(ROOT)) for path in (ROOT / "rtl/palette").glob("*.sv")),
    "predict": sorted(str(path.relative_to(ROOT)) for path in (ROOT / "rtl/predict").glob("*.sv")),
    "packer": ["rtl/packer/gfbc_packer.sv"],
    "arbiter": ["rtl/arbiter/gfbc_arbiter.sv"],
    "decoder": sorted(str(path.relative_to(ROOT)) for path in (ROOT / "rtl/decoder").glob("*.sv")),
    "control": ["rtl/control/gfbc_control.sv"],
    "fifo": ["rtl/common/gfbc_fifo.sv"],
    "ram": ["rtl/common/gfbc_ram_sp.sv"],
}

REPROJECT_UNITS = {
    name: [f"rtl/reproject/gfbc_reproject_{name}.sv"]
    for name in ("control", "timing", "ring", "mesh", "coord", "filter")
}
REPROJECT_UNITS["transform"] = ["rtl/reproject/gfbc_reproject_reciprocal.sv",
                                "rtl/reproject/gfbc_reproject_transform.sv"]
REPROJECT_UNITS["fetch"] = ["rtl/reproject/gfbc_reproject_fetch.sv",
                            "rtl/reproject/gfbc_reproject_fetch_channel.sv"]

# each block has its own table, seed, test builds and default test
BLOCKS = {
    "codec": {
        "table": HERE / "mutants.tsv", "seed": SEED, "units": CODEC_UNITS,
        "top": "tb_gfbc", "files": ["-f", "rtl/gfbc.f", "-f", "dv/tb/tb.f"],
        "builds": BUILDS, "test": DEFAULT_TEST, "prefix": "m",
    },
    "reproject": {
        "table": HERE / "reproject.tsv", "seed": 6151, "units": REPROJECT_UNITS,
        "top": "tb_reproject", "files": ["-f", "rtl/reproject/reproject.f", "-f",
                                         "dv/reproject/tb/tb.f"],
        "builds": [["-GPPC=4", "-GRING_LINES=32"], ["-GPPC=2", "-GRING_LINES=16"],
                   ["-GPPC=4", "-GRING_LINES=64", "-GMAX_WIDTH=2560", "-GMAX_HEIGHT=1600"]],
        "test": "identity_enabled", "prefix": "r",
    },
}

# line classes
# A line is control when one of its names has a handshake, state or framing word in it, else
# datapath when a name carries data, else control when a name has a weaker control word. The
# control unit is all control, and the arbiter, the fifo and the ram wrapper are control unless
# a name carries data.
HANDSHAKE_WORDS = {
    "valid", "ready", "state", "count", "pointer", "push", "pop", "accept", "taken", "pending",
    "armed", "full", "empty", "cancel", "issue", "handover", "release", "stale", "abandon",
    "owner", "grant", "irq", "overrun", "underrun", "geometry", "frame", "line", "remaining",
}
CONTROL_WORDS = {
    "valid", "ready", "state", "count", "pointer", "full", "empty", "enable", "pending", "armed",
    "commit", "push", "pop", "accept", "taken", "stall", "hold", "cancel", "issue", "fetch",
    "release", "handover", "line", "frame", "beat", "vsync", "hsync", "de", "request", "free",
    "load", "irq", "overrun", "underrun", "geometry", "live", "active", "bank", "remaining",
    "stale", "abandon", "req", "last", "first", "done", "owner", "grant", "trail",
}
DATA_WORDS = {
    "data", "rdata", "fill", "pixel", "storage", "memory", "mask", "head", "sum", "error",
    "distance", "centroid", "residual", "recon", "color", "index", "entry", "difference",
    "magnitude", "range", "spread", "base", "lane",
}
CONTROL_UNITS = {"control", "arbiter", "fifo", "ram"}
DECLARATION = re.compile(
    r"^\s*(input|output|inout|logic|wire|reg|bit|int|integer|genvar|typedef|parameter|localparam|"
    r"import|module|endmodule|function|endfunction|return|struct|enum|\}|\)|\.)"
    r"|^\s*[\w:]+(\s*\[[^\]]*\])*\s+\w+(\s*\[[^\]]*\])*\s*[,;]\s*$")
SKIPPED = re.compile(r"\$error|begin : gen_|^\s*for \(|^\s*case|^\s*//|^\s*/\*|if \(!rst_ni?\)")
ASSIGNMENT = re.compile(r"^(\s*(?:assign\s+)?[\w.\[\]+:'\-]+\s*(?:<=|=)\s)")


def line_kind(unit, text):
    words = {word for name in re.findall(r"[A-Za-z_]\w*", text) for word in name.lower().split("_")}
    if unit == "control":
        return "control"
    if words & HANDSHAKE_WORDS:
        return "control"
    if words & DATA_WORDS:
        return "datapath"
    return "control" if unit in CONTROL_UNITS or words & CONTROL_WORDS else "datapath"


def elaborated_lines(block):
    # generate branches that no test build elaborates can hold no useful fault
    lines = set()
    top = block["top"]
    with tempfile.TemporaryDirectory() as folder:
        for parameters in block["builds"]:
            subprocess.run(
                ["verilator", "--json-only", "-Wno-fatal", "-Wno-lint", "-Wno-style", "--timing",
                 "--top-module", top, "--Mdir", folder, *parameters, *block["files"]],
                cwd=ROOT, check=True, capture_output=True)
            files = json.loads((Path(folder) / f"V{top}.tree.meta.json").read_text())["files"]
            tree = (Path(folder) / f"V{top}.tree.json").read_text()
            for code, first, last in re.findall(r'"loc":"(\w+),(\d+):\d+,(\d+):\d+"', tree):
                name = files[code]["filename"]
                lines.update((name, number) for number in range(int(first), int(last) + 1))
    return lines


def read_operators():
    with open(OPERATORS, newline="") as handle:
        rows = list(csv.reader(handle, delimiter="\t", quoting=csv.QUOTE_NONE))
    return [(name, re.compile(pattern), replacement) for name, pattern, replacement in rows[1:]]


def mutate(text, operator):
    name, pattern, replacement = operator
    if name == "invert_condition":
        prefix, region = "", text
    else:
        match = ASSIGNMENT.match(text)
        prefix = match.group(1) if match else ""
        region = text[len(prefix):]
    if not pattern.search(region):
        return None

    def substitute(match):
        if "N+1" in replacement:
            return replacement.replace("N+1", str(int(match.group(1)) + 1))
        # an index steps down, or up from zero, to stay inside the range
        if "N-1" in replacement:
            number = int(match.group(1))
            return replacement.replace("N-1", str(number - 1 if number else 1))
        return match.expand(replacement)

    mutated = prefix + pattern.sub(substitute, region, count=1)
    return mutated if mutated != text else None


def candidates(operators, block):
    live = elaborated_lines(block)
    found = []
    for unit, files in block["units"].items():
        for name in files:
            in_assertions = False
            in_constant_function = False
            in_declaration = False
            for number, text in enumerate((ROOT / name).read_text().splitlines(), start=1):
                if text.startswith("`ifndef SYNTHESIS"):
                    in_assertions = True
                if text.startswith("`endif"):
                    in_assertions = False
                    continue
                # functions of integers only run at elaboration
                if re.match(r"^\s*function automatic int unsigned", text):
                    in_constant_function = True
                if re.match(r"^\s*endfunction", text):
                    in_constant_function = False
                    continue
                if in_declaration:
                    in_declaration = not text.rstrip().endswith(";")
                    continue
                if in_assertions or in_constant_function or not text.strip():
                    continue
                if DECLARATION.search(text):
                    in_declaration = not text.rstrip().endswith((";", ",", "(", "#("))
                    continue
                if SKIPPED.search(text) or (name, number) not in live:
                    continue
                applicable = [op[0] for op in operators if mutate(text, op)]
                if applicable:
                    found.append((unit, line_kind(unit, text), name, number, text, applicable))
    return found


def table_rows(table):
    if not table.exists():
        return []
    lines = [line for line in table.read_text().splitlines() if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t", quoting=csv.QUOTE_NONE))


def drawn_lines(rows):
    # Edits above a row move its line, so a row holds the line with its old text nearest to the
    # recorded number, as run.sh finds it. Every operator of that line counts as drawn.
    lines = set()
    for row in rows:
        path = ROOT / row["file"]
        if not path.exists():
            continue
        found = [number for number, text in enumerate(path.read_text().splitlines(), start=1)
                 if text.strip() == row["old"]]
        if found:
            lines.add((row["file"], min(found, key=lambda number: abs(number - int(row["line"])))))
    return lines


def shuffled(items, seed):
    if not items:
        return []
    result = subprocess.run(
        ["bash", "-c", f"shuf --random-source=<(yes {seed})"],
        input="\n".join(items) + "\n", capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--add", type=int, help="rows added to an existing table, half of each kind")
    parser.add_argument("--block", choices=sorted(BLOCKS), default="codec")
    parser.add_argument("--kind", choices=["control", "datapath"],
                        help="draw every added row of this kind, to replace rows of that kind")
    arguments = parser.parse_args()
    block = BLOCKS[arguments.block]
    table = block["table"]
    seed = block["seed"]
    if table.exists() != (arguments.add is not None):
        parser.error("the first draw makes the table, later draws need --add N")
    if arguments.kind and arguments.add is None:
        parser.error("--kind only applies to a later draw")
    count = arguments.add or 30

    operators = read_operators()
    by_name = {op[0]: op for op in operators}
    rows = table_rows(table)
    drawn = set()
    for other in BLOCKS.values():
        drawn |= drawn_lines(table_rows(other["table"]))
    pool = [entry for entry in candidates(operators, block) if (entry[2], entry[3]) not in drawn]
    keyed = {f"{entry[2]}:{entry[3]}": entry for entry in pool}

    # round robin over the units in shuffled order, each unit's lines in shuffled order
    units = shuffled(list(block["units"]), seed)
    picked = []
    for kind in ("control", "datapath"):
        queues = {unit: shuffled([f"{e[2]}:{e[3]}" for e in pool if e[0] == unit and e[1] == kind],
                                 seed)
                  for unit in units}
        if arguments.kind:
            wanted = count if kind == arguments.kind else 0
        else:
            wanted = count // 2 if kind == "control" else count - count // 2
        taken = 0
        while taken < wanted and any(queues.values()):
            for unit in units:
                if taken < wanted and queues[unit]:
                    picked.append(keyed[queues[unit].pop(0)])
                    taken += 1

    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    for unit, kind, name, number, text, applicable in picked:
        operator = shuffled(applicable, seed)[0]
        mutated = mutate(text, by_name[operator])
        rows.append({
            "id": f"{block['prefix']}{next_id:02d}", "unit": unit, "kind": kind, "file": name, "line": str(number),
            "operator": operator, "old": text.strip(), "new": mutated.strip(),
            "test": block["test"], "ci": "yes", "result": "not run", "waiver": "",
        })
        next_id += 1

    with open(table, "w", newline="") as handle:
        handle.write("\n".join(TITLE) + "\n")
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, delimiter="\t",
                                quoting=csv.QUOTE_NONE, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    print(f"{len(picked)} rows drawn, {len(rows)} in {table.relative_to(ROOT)}")


if __name__ == "__main__":
    sys.exit(main())
