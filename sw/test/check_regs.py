#!/usr/bin/env python3
"""Register header check."""

import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]


def package_constants():
    text = (ROOT / "rtl/pkg/pgn_pkg.sv").read_text()
    regs = {m.group(1): int(m.group(2), 16)
            for m in re.finditer(r"localparam logic \[15:0\] (REG_\w+) = 16'h([0-9A-Fa-f_]+);",
                                 text.replace("_", "_"))}
    errors = {m.group(1): int(m.group(2), 16)
              for m in re.finditer(r"(ERR_\w+)\s*=\s*8'h([0-9A-Fa-f]+)", text)}
    perf = {m.group(1): int(m.group(2))
            for m in re.finditer(r"localparam int unsigned (PERF_\w+) = (\d+);", text)}
    return regs, errors, perf


def header_constants():
    text = (ROOT / "sw/pgn_regs.h").read_text()
    return {m.group(1): int(m.group(2), 0)
            for m in re.finditer(r"#define (PGN_\w+)\s+\(?(0x[0-9A-Fa-f]+|\d+)u\)?", text)}


def struct_sizes():
    source = '#include "pgn_regs.h"\n#include <stdio.h>\n#include <stddef.h>\n' \
             'int main(void){printf("%zu %zu %zu %zu %zu %zu\\n",' \
             'sizeof(struct pgn_job_desc),sizeof(struct pgn_graph_desc),' \
             'sizeof(struct pgn_status_record),sizeof(struct pgn_completion),' \
             'offsetof(struct pgn_graph_desc,rowptr_addr),offsetof(struct pgn_job_desc,weight_base));return 0;}\n'
    with tempfile.TemporaryDirectory() as folder:
        program = Path(folder) / "sizes"
        (Path(folder) / "sizes.c").write_text(source)
        subprocess.run(["cc", "-std=c11", "-Wall", "-Werror", "-I", str(ROOT / "sw"),
                        "-o", str(program), str(Path(folder) / "sizes.c")], check=True)
        return [int(x) for x in subprocess.run([str(program)], check=True, capture_output=True,
                                               text=True).stdout.split()]


def main():
    failures = 0
    checks = 0
    regs, errors, perf = package_constants()
    header = header_constants()
    print(f"check_regs: {len(regs)} registers, {len(errors)} error codes, {len(perf)} counters")
    for group, prefix in ((regs, "PGN_"), (errors, "PGN_"), (perf, "PGN_")):
        for name, value in group.items():
            checks += 1
            key = prefix + name
            if key not in header:
                print(f"check_regs: {key} missing from the header")
                failures += 1
            elif header[key] != value:
                print(f"check_regs: {key} is {header[key]:#x} in the header, {value:#x} in the package")
                failures += 1
    sizes = struct_sizes()
    for got, want, name in zip(sizes, [64, 64, 16, 16, 8, 56],
                               ["job descriptor", "graph descriptor", "status record",
                                "completion entry", "rowptr offset", "weight_base offset"]):
        checks += 1
        if got != want:
            print(f"check_regs: {name} is {got}, expected {want}")
            failures += 1
    print(f"check_regs: {checks - failures} passed, {failures} failed")
    print("RESULT: FAIL ({} errors)".format(failures) if failures else "RESULT: PASS")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
