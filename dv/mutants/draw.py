#!/usr/bin/env python3
# Mutant draw

import argparse
import fnmatch
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
COLUMNS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "status", "note"]

# Unit and testbench of each file, first match wins
FILE_MAP = [
    ("rtl/common/pgn_ram_*.sv", "common", "ram"),
    ("rtl/common/pgn_fifo*.sv", "common", "fifo"),
    ("rtl/common/pgn_skid.sv", "common", "fifo"),
    ("rtl/common/pgn_rr_arb.sv", "common", "arb"),
    ("rtl/common/pgn_credit.sv", "common", "credit"),
    ("rtl/common/pgn_reset_sync.sv", "common", "rstsync"),
    ("rtl/mem/*.sv", "mem", "mem_engine"),
    ("rtl/cache/*.sv", "cache", "enc_cache"),
    ("rtl/cmd/*.sv", "cmd", "cmd_proc"),
    ("rtl/engine/pgn_func_unit.sv", "func", "func"),
    ("rtl/engine/gemm/*.sv", "gemm", "gemm"),
    ("rtl/engine/routed/pgn_scatter.sv", "routed", "scatter"),
    ("rtl/engine/routed/pgn_mpu*.sv", "routed", "mpu"),
    ("rtl/engine/routed/pgn_gather*.sv", "routed", "mpu"),
    ("rtl/engine/routed/*.sv", "routed", "routed"),
    ("rtl/engine/edge/*.sv", "edge", "edge_proc"),
    ("rtl/engine/seq/pgn_feature_buf.sv", "seq", "feature_buf"),
    ("rtl/engine/seq/pgn_gvec_store.sv", "seq", "feature_buf"),
    ("rtl/engine/seq/*.sv", "seq", "engine_seq"),
    ("rtl/engine/pgn_engine_reset.sv", "seq", "engine"),
    ("rtl/engine/pgn_engine.sv", "seq", "engine"),
    ("rtl/host/*.sv", "host", "top_regs"),
    ("rtl/wbuf/*.sv", "host", "top_regs"),
]

# Operators in the order they are tried, each a pattern and its replacement
OPERATORS = [
    ("relational", r"(?<=\s)(==|!=|<=|>=|<|>)(?=\s)",
     lambda match: {"==": "!=", "!=": "==", "<": ">=", ">=": "<", ">": "<=", "<=": ">"}[match[1]]),
    ("logical", r"&&|\|\|", lambda match: "||" if match[0] == "&&" else "&&"),
    ("bitwise", r"(?<=\s)(&|\|)(?=\s)", lambda match: "|" if match[0] == "&" else "&"),
    ("arithmetic", r"(?<=\s)(\+|-)(?=\s)", lambda match: "-" if match[0] == "+" else "+"),
    ("constant", r"(?<![\w'.$])(\d+)(?![\w'.{]|\s*\{)", lambda match: str(int(match[1]) + 1)),
    ("invert", r"^if \((.*)\)(?= begin$|$)", lambda match: f"if (!({match[1]}))"),
    ("flip", r"1'b[01]|'[01](?!\w)", lambda match: match[0][:-1] + "10"[int(match[0][-1])]),
    ("drop", r"\s+(\+|\||\|\|)\s+[\w.]+(?=;$|\)$)", lambda match: ""),
]

CONTROL = re.compile(r"valid|ready|state|count|cnt|ptr|head|tail|grant|req|credit|flag|_en\b|busy|done|"
                     r"full|empty|start|stall|pending|last|first|idle|error|err\b|fault|sel|clear|hit")
DECLARATION = re.compile(r"^(input|output|logic|wire|bit|int|localparam|parameter|typedef|genvar|for|"
                         r"function|return|automatic|assert|assume|cover)\b")
ASSIGNMENT = re.compile(r"^(assign\s+)?([\w.]+)(\[[^=]*\])?\s*(<=|=)\s*(.+);$")
CONDITION = re.compile(r"^(end\s+)?(else\s+)?if \((.*)\)( begin)?$")


def candidates(path):
    """Yield (line number, text, kind, operator, new text) for every line a fault applies to."""
    for number, line in enumerate(path.read_text().split("\n"), start=1):
        text = line.strip()
        if not text or "//" in text or DECLARATION.match(text) or "rst_n" in text:
            continue

        # Find the expression and the kind
        assignment = ASSIGNMENT.match(text)
        condition = CONDITION.match(text)
        if assignment:
            start = assignment.start(5)
            control = bool(CONTROL.search(assignment[2])) or re.fullmatch(r"1'b[01]|'[01]", assignment[5])
        elif condition:
            start = text.index("if (")
            control = True
        else:
            continue

        # Mask bit selects, cast widths and replication counts, where sizes live
        expression = text[start:]
        masked = expression
        for sized in (r"\[[^\]]*\]", r"\([^()]*\)'", r"(?<=\{)[^{}]+(?=\{)"):
            masked = re.sub(sized, lambda match: "\0" * len(match[0]), masked)
        for name, pattern, replace in OPERATORS:
            found = re.search(pattern, masked)
            match = found and re.compile(pattern).match(expression, found.start())
            if match:
                new = text[:start] + expression[:match.start()] + replace(match) + expression[match.end():]
                yield number, text, "control" if control else "data", name, new
                break


def unit_files():
    for path in sorted((ROOT / "rtl").rglob("*.sv")):
        name = path.relative_to(ROOT).as_posix()
        if re.search(r"_checker\.sv$|_pkg\.sv$|/macro_models/", name):
            continue
        if "generated" in path.read_text().split("\n", 1)[0].lower():
            continue
        for pattern, unit, test in FILE_MAP:
            if fnmatch.fnmatch(name, pattern):
                yield name, unit, test
                break


def shuf(lines, count, seed):
    with tempfile.NamedTemporaryFile() as source:
        for counter in range(32768):
            source.write(hashlib.sha256(f"{seed}/{counter}".encode()).digest())
        source.flush()
        return subprocess.run(["shuf", "-n", str(count), f"--random-source={source.name}"],
                              input="\n".join(lines) + "\n", capture_output=True, text=True,
                              check=True).stdout.splitlines()


def escape(text):
    return text.replace("\\", "\\\\").replace("\t", "\\t")


def main():
    parser = argparse.ArgumentParser(description="Draw mutant lines and append them to the table.")
    parser.add_argument("--table", default="dv/mutants/table.tsv")
    parser.add_argument("--control", type=int, default=1, help="control lines to draw")
    parser.add_argument("--data", type=int, default=1, help="data lines to draw")
    parser.add_argument("--seed", default="perugia-gnn-mutants")
    args = parser.parse_args()

    # Read the rows already drawn
    table = ROOT / args.table
    if not table.exists():
        table.write_text("\t".join(COLUMNS) + "\n")
    rows = [line.split("\t") for line in table.read_text().splitlines()[1:] if line.strip()]
    taken = {(row[2], row[6]) for row in rows}
    next_id = 1 + max((int(row[0][1:]) for row in rows), default=0)
    print(f"draw: {len(rows)} rows in {args.table}, next id M{next_id:02d}")

    # Collect the candidate lines of every unit
    top_tests = (ROOT / "dv/top/top.mk").read_text()
    pool = {"control": {}, "data": {}}
    for name, unit, test in unit_files():
        for number, text, kind, operator, new in candidates(ROOT / name):
            if (name, escape(text)) not in taken:
                known = (ROOT / "dv/unit" / test / "tb.f").is_file() or test in top_tests
                status = "joined" if known else "pending"
                pool[kind][f"{name}:{number}"] = [unit, name, str(number), kind, operator,
                                                  escape(text), escape(new), test or "-", status,
                                                  "deliberate test bug"]
    print(f"draw: {len(pool['control'])} control and {len(pool['data'])} data candidates")

    # Draw and append
    with open(table, "a") as stream:
        for kind in ("control", "data"):
            for key in shuf(sorted(pool[kind]), getattr(args, kind), f"{args.seed}/M{next_id:02d}/{kind}"):
                row = [f"M{next_id:02d}"] + pool[kind][key]
                stream.write("\t".join(row) + "\n")
                print(f"draw: {row[0]} {key} {row[5]}: {pool[kind][key][6]}")
                next_id += 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
