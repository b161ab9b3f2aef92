#!/usr/bin/env python3
"""Checks of the bit-exact model against the specifications' own figures and hand results."""

import re
import sys
import time
from pathlib import Path

import numpy as np

import pgn_asm as asm
import pgn_fixed as fx
import pgn_graphs as graphs
import pgn_layout as lay
import pgn_model as model

ROOT = Path(__file__).resolve().parents[2]
results = {"passed": 0, "failed": 0}


def check(name, condition, detail=""):
    if condition:
        results["passed"] += 1
    else:
        results["failed"] += 1
        print(f"  FAIL {name} {detail}")


def table_functions():
    """The accuracy table of the function specification, input by input."""
    wanted = {fx.FUNC_EXP: (176, 15, 65345), fx.FUNC_LOG: (95, 94, 65347),
              fx.FUNC_SQRT: (605, 308, 64623), fx.FUNC_RECIP: (56, 153, 65327)}
    for func, counts in wanted.items():
        low = high = exact = wrong = 0
        for x in range(-32768, 32768):
            value, flag = fx.table_function(func, x)
            right, right_flag = fx.correctly_rounded(func, x)
            if flag != right_flag or (flag and value != right):
                wrong += 1
            elif value == right:
                exact += 1
            elif value == right - 1:
                low += 1
            elif value == right + 1:
                high += 1
            else:
                wrong += 1
        name = fx.FUNC_NAMES[func]
        check(f"{name} accuracy", (low, high, exact) == counts and wrong == 0,
              f"low {low} high {high} exact {exact} wrong {wrong}")
    check("RECIP of -128", fx.table_function(fx.FUNC_RECIP, -128) == (-32768, False))
    check("SQRT of 0", fx.table_function(fx.FUNC_SQRT, 0) == (0, False))
    check("EXP bound", fx.table_function(fx.FUNC_EXP, 1420) == (32767, True)
          and not fx.table_function(fx.FUNC_EXP, 1419)[1])
    print(f"test_model: table functions, {results['passed']} checks passed")


def degree_scalars():
    values = np.array([fx.degree_scalars(d) for d in range(1025)])
    check("s0 range", values[:, 0].min() == 512 and values[:, 0].max() == 16384)
    check("s1 range", values[:, 1].min() == 16 and values[:, 1].max() == 16384)
    check("s2 range", values[:, 2].min() == 0 and values[:, 2].max() == 14198)
    check("isolated node", list(values[0]) == [16384, 16384, 0, 0])


def rounding():
    cases = [((5, 1), 2), ((7, 1), 4), ((-5, 1), -2), ((-7, 1), -4), ((-3, 1), -2),
             ((3, 1), 2), ((6, 2), 2), ((10, 2), 2), ((14, 2), 4), ((1 << 20, 0), 32767),
             ((-(1 << 30), 14), -32768), ((98304, 1), 32767)]
    for (value, shift), want in cases:
        got, _ = fx.round_sat16(value, shift)
        vector = int(model.round_saturate(np.array([value]), shift)[0][0])
        check(f"round_sat16({value}, {shift})", got == want and vector == want,
              f"gives {got} and {vector}, expected {want}")


def struct_fields(name):
    """Bit positions of a packed struct in the shared package, last field at bit 0."""
    text = (ROOT / "rtl/pkg/pgn_pkg.sv").read_text()
    body = re.search(r"typedef struct packed \{(.*?)\}\s*" + name + ";", text, re.S).group(1)
    widths = {"op_t": 20, "agg_e": 3, "pool_e": 2, "operand_e": 4, "opcode_e": 4}
    constants = {"REGION_W": 3, "TILE_W": 10, "UPD_OPS": 12, "MSG_OPS": 8}
    fields = []
    for line in body.strip().splitlines():
        line = line.split("//")[0].strip().rstrip(";")
        if not line:
            continue
        parts = line.split()
        field = parts[-1]
        kind = " ".join(parts[:-1])
        width = 1
        for count in re.findall(r"\[([^\]]+):0\]", kind):
            expression = count
            for key, value in constants.items():
                expression = expression.replace(key, str(value))
            width *= eval(expression) + 1
        base = kind.split("[")[0].strip()
        if base in widths:
            width *= widths[base]
        fields.append((field, width))
    positions = {}
    low = 0
    for field, width in reversed(fields):
        positions[field] = (low, width)
        low += width
    return positions


def layouts():
    """The model's pass word against the shared package's struct."""
    positions = struct_fields("pass_t")
    for name, low, width in lay.PASS_FIELDS:
        check(f"pass_t.{name}", positions.get(name) == (low, width),
              f"model {low}/{width}, package {positions.get(name)}")
    check("pass_t.msg_ops", positions["msg_ops"] == (lay.MSG_OPS_LOW, 160))
    check("pass_t.upd_ops", positions["upd_ops"] == (lay.UPD_OPS_LOW, 240))
    text = "program regions=3 wpn=1 out_kind=node out_region=2 out_width=16\n" \
        "layer image_offset=5 image_tiles=2\n" \
        "pass gemm route gemm_in=0 gemm_out=1 in_width=16 tile=1 shift=3 const=0 out_width=16\n" \
        "    src=1 dst=1 out=2 agg=max\n" \
        "    msg LRELU T2, SRC, C3, 7\n" \
        "    upd SCW T0, AGG, ZERO, 37\n"
    data, _ = asm.assemble(text)
    word = lay.decode_pass(data[64:128])
    header = lay.decode_header(data[:64])
    check("assembler header", header["num_passes"] == 1 and header["layers"][0]["image_offset"] == 5)
    check("assembler pass", word["gemm_en"] == 1 and word["route_en"] == 1 and
          word["layer_end"] == 1 and word["aggregator"] == lay.AGG_MAX and
          word["weight_tile"] == 1 and word["msg_len"] == 1 and word["upd_len"] == 1)
    check("assembler op", word["msg_ops"][0] == {"opcode": lay.OP_LRELU, "dst": 2, "a": 4,
                                                 "b": 14, "imm": 7})


def hand_pass():
    """One routed pass on a three-node graph, against sums worked out by hand."""
    memory = model.Memory()
    features = np.array([[100, -40], [-300, 7], [50, 50]])
    rows = np.zeros((3, 128), dtype=np.int64)
    rows[:, :2] = features
    edges = [(0, 2), (1, 2), (2, 0)]
    rowptr, colidx = graphs.from_edges(3, edges)
    for aggregator, want in ((lay.AGG_SUM, [[50, 50], [0, 0], [-200, -33]]),
                             (lay.AGG_MIN, [[50, 50], [0, 0], [-300, -40]]),
                             (lay.AGG_MAX, [[50, 50], [0, 0], [100, 7]]),
                             (lay.AGG_MEAN, [[50, 50], [0, 0], [-100, -16]])):
        text = "program regions=2 wpn=1 out_kind=node out_region=1 out_width=2\n" \
            "layer image_offset=0 image_tiles=0\n" \
            f"pass route in_width=2 out_width=2 src=0 dst=0 out=1 agg=x\n" \
            "    msg ADD T0, SRC, ZERO\n"
        text = text.replace("agg=x", "agg=" + {0: "sum", 1: "min", 2: "max", 3: "mean"}[aggregator])
        data, _ = asm.assemble(text)
        header = lay.decode_header(data[:64])
        passes = [lay.decode_pass(data[64:128])]
        table = {"node_attr_count": 0, "edge_attr_count": 0, "group_count": 0, "node_width": 2,
                 "edge_row_words": 1, "groups": [], "node_tables": [], "edge_tables": []}
        program = model.Program({"weight_base": 0}, header, passes, table)
        run = model.GraphRun({}, {}, 3, [(u, v, e) for e, (u, v) in enumerate(edges)],
                             [np.zeros((1, 256), dtype=np.int64)], [0, 0, 0], rows)
        model.run_pass(run, memory, program, 0)
        got = run.regions[1][:, :2].tolist()
        check(f"aggregator {aggregator}", got == want, f"gives {got}, expected {want}")
    del rowptr, colidx


HAND_TABLE = {"node_attr_count": 0, "edge_attr_count": 0, "group_count": 0, "node_width": 2,
              "edge_row_words": 1, "groups": [], "node_tables": [], "edge_tables": []}


def _hand_program(text):
    data, _ = asm.assemble(text)
    header = lay.decode_header(data[:64])
    passes = [lay.decode_pass(data[64 * (i + 1):64 * (i + 2)])
              for i in range(header["num_passes"])]
    return header, passes


def gemm_passes():
    """An accumulating pass and an in-place pass on one node, against hand results."""
    memory = model.Memory()
    tiles = np.zeros((2, 16, 32), dtype=np.int64)
    tiles[0, 0, :2] = [1, 1]
    tiles[0, 1, :2] = [2, 0]
    tiles[1, 0, :2] = [1, 0]
    tiles[1, 1, :2] = [0, -1]
    memory.write(0, tiles.astype("<i2").tobytes())
    rows = np.zeros((1, 128), dtype=np.int64)
    rows[0, :2] = [3, -5]
    head = "program regions=3 wpn=1 out_kind=node out_region=1 out_width=2\n" \
        "layer image_offset=0 image_tiles=2\n"
    common = "in_width=2 out_width=2 shift=1"

    # Plain products -2 and 6 give -1 and 3, then -1 x 2 + 3 and 3 x 2 + 5 halve to 0 and 6
    for text, want in (
            (f"pass gemm gemm_in=0 gemm_out=1 tile=0 {common}\n"
             f"pass gemm acc gemm_in=0 gemm_out=1 tile=1 {common}\n", [0, 6]),
            (f"pass gemm gemm_in=0 gemm_out=1 tile=0 {common} dst=1 out=1\n"
             "    upd RELU T0, DST\n", [0, 3]),
            (f"pass gemm gemm_in=0 gemm_out=1 tile=0 {common} dst=1 out=1\n"
             "    upd SUB T0, ZERO, SRC\n", [1, -3])):
        header, passes = _hand_program(head + text)
        check(f"accepted: {text.splitlines()[-1].strip()}",
              not model._check_program(header, passes, HAND_TABLE))
        program = model.Program({"weight_base": 0}, header, passes, HAND_TABLE)
        run = model.GraphRun({}, {}, 1, [], [np.zeros((1, 256), dtype=np.int64)], [], rows)
        for index in range(len(passes)):
            model.run_pass(run, memory, program, index)
        got = run.regions[1][0, :2].tolist()
        check(f"hand GEMM {text.splitlines()[-1].strip()}", got == want,
              f"gives {got}, expected {want}")


def program_checks():
    """Accumulating and in-place passes that the program checks accept or refuse."""
    head = "program regions=4 wpn=1 out_kind=node out_region=1 out_width=16\n" \
        "layer image_offset=0 image_tiles=4\n" \
        "pass gemm gemm_in=0 gemm_out=1 in_width=16 out_width=16\n"
    cases = (
        ("in-place pass", "pass gemm gemm_in=0 gemm_out=2 dst=2 out=2", True),
        ("in-place pass with another dst_region", "pass gemm gemm_in=0 gemm_out=2 dst=1 out=2",
         False),
        ("routed pass into gemm_out_region",
         "pass gemm route gemm_in=0 gemm_out=2 src=1 dst=1 out=2", False),
        ("in-place pass with gemm_acc", "pass gemm acc gemm_in=0 gemm_out=1 dst=1 out=1", False),
        ("accumulating pass", "pass gemm acc gemm_in=0 gemm_out=1 shift=23", True),
        ("accumulating pass with its update", "pass gemm acc gemm_in=0 gemm_out=1 dst=1 out=2",
         True),
        ("gemm_shift 24", "pass gemm acc gemm_in=0 gemm_out=1 shift=24", False),
        ("gemm_acc without gemm_en", "pass acc gemm_in=0 gemm_out=1 dst=1 out=2", False),
        ("gemm_acc with pooling", "pass gemm acc pool=sum gemm_in=0 gemm_out=1", False),
        ("gemm_acc with gemm_in_gvec", "pass gemm acc gvec gemm_in=0 gemm_out=1", False),
        ("update-only pass", "pass gemm_in=0 gemm_out=3 dst=1 out=2", True),
    )
    for name, line, accepted in cases:
        text = head + line + " in_width=16 out_width=16\n"
        if "pool" not in line and ("dst=" in line or "route" in line):
            text += "    upd ADD T0, DST, ZERO\n"
        header, passes = _hand_program(text)
        codes = model._check_program(header, passes, dict(HAND_TABLE, node_width=16))
        want = set() if accepted else {lay.ERR_PROGRAM_FORMAT}
        check(f"program check: {name}", codes == want, f"gives {sorted(codes)}")


def main():
    start = time.time()
    rounding()
    degree_scalars()
    layouts()
    hand_pass()
    gemm_passes()
    program_checks()
    print(f"test_model: pass checks, {results['passed']} checks passed")
    table_functions()
    print(f"test_model: {time.time() - start:.1f} s")
    print(f"{results['passed']} passed, {results['failed']} failed")
    print(f"RESULT: FAIL ({results['failed']} errors)" if results["failed"] else "RESULT: PASS")
    return 1 if results["failed"] else 0


if __name__ == "__main__":
    sys.exit(main())
