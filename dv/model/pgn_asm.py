"""Perugia-GNN microcode assembler.

A program is written one statement a line:

    program regions=6 wpn=2 out_kind=graph out_region=0 out_width=10
    layer image_offset=0 image_tiles=12 edge_word_offset=0 edge_words=2
    pass gemm route gemm_in=0 gemm_out=1 in_width=40 tile=0 shift=12 const=8
         out_width=56 src=1 dst=1 out=2 edge_chunk=0 agg=sum
    msg ADD T0, SRC, EDGE
    msg MUL T0, T0, T1, 14
    upd SCW T0, T1, ZERO, 5

A pass continues on lines that start with white space. Its flags gemm, route, gvec and
acc set gemm_en, route_en, gemm_in_gvec and gemm_acc. An op names its destination,
operand A, optional operand B and an optional immediate. The last pass of each layer
gets its layer_end bit. Comments start with '#'.
"""

import re

import pgn_layout as lay

PASS_KEYS = {
    "gemm_in": "gemm_in_region", "gemm_out": "gemm_out_region", "in_width": "in_width",
    "tile": "weight_tile", "shift": "gemm_shift", "const": "const_tile",
    "out_width": "out_width", "src": "src_region", "dst": "dst_region", "out": "out_region",
    "edge_chunk": "edge_chunk", "agg_shift": "agg_shift",
}
PASS_FLAGS = {"gemm": "gemm_en", "route": "route_en", "gvec": "gemm_in_gvec", "acc": "gemm_acc"}
AGGREGATORS = {"sum": lay.AGG_SUM, "min": lay.AGG_MIN, "max": lay.AGG_MAX, "mean": lay.AGG_MEAN,
               "std": lay.AGG_STD}
POOLS = {"none": lay.POOL_NONE, "sum": lay.POOL_SUM, "mean": lay.POOL_MEAN}
OUT_KINDS = {"node": lay.OUT_NODE, "graph": lay.OUT_GRAPH}


class AsmError(Exception):
    pass


def parse_op(text):
    """'MUL T0, T0, T1, 14' to an encoded 20-bit op."""
    match = re.fullmatch(r"\s*(\w+)\s*(.*)", text)
    if not match:
        raise AsmError(f"bad op: {text}")
    name = match.group(1).upper()
    if name not in lay.OPCODES:
        raise AsmError(f"unknown opcode {name}")
    args = [arg.strip() for arg in match.group(2).split(",") if arg.strip()]
    dst = 0
    operands = []
    imm = 0
    for position, arg in enumerate(args):
        if position == 0:
            if arg.upper() not in ("T0", "T1", "T2", "T3"):
                raise AsmError(f"destination must be a temporary: {text}")
            dst = int(arg[1])
        elif arg.upper() in lay.OPERANDS:
            operands.append(lay.OPERANDS[arg.upper()])
        else:
            imm = int(arg, 0)
    if not 0 <= imm < 64:
        raise AsmError(f"immediate out of range: {text}")
    src_a = operands[0] if operands else lay.OPD_ZERO
    src_b = operands[1] if len(operands) > 1 else lay.OPD_ZERO
    return lay.encode_op(lay.OPCODES[name], dst, src_a, src_b, imm)


def _settings(tokens):
    values = {}
    flags = set()
    for token in tokens:
        if "=" in token:
            key, value = token.split("=", 1)
            values[key] = value
        else:
            flags.add(token)
    return values, flags


def assemble(text):
    """Assemble program text to its bytes (header then pass words) and a summary."""
    header = None
    layers = []
    passes = []
    lines = []
    for raw in text.splitlines():
        line = raw.split("#", 1)[0].rstrip()
        if not line.strip():
            continue
        if line[0].isspace() and lines and lines[-1][0] == "pass" and \
                line.split()[0] not in ("msg", "upd"):
            lines[-1][1].extend(line.split())
            continue
        words = line.split(None, 1)
        lines.append([words[0], words[1].split() if len(words) > 1 else [], line])

    for keyword, tokens, line in lines:
        if keyword == "program":
            values, _ = _settings(tokens)
            header = {
                "num_regions": int(values["regions"], 0), "region_wpn": int(values["wpn"], 0),
                "out_kind": OUT_KINDS[values.get("out_kind", "node")],
                "out_region": int(values.get("out_region", "0"), 0),
                "out_width": int(values["out_width"], 0),
            }
        elif keyword == "layer":
            values, _ = _settings(tokens)
            if passes and layers:
                passes[-1]["fields"]["layer_end"] = 1
            layers.append({
                "image_offset": int(values.get("image_offset", "0"), 0),
                "image_tiles": int(values.get("image_tiles", "0"), 0),
                "edge_word_offset": int(values.get("edge_word_offset", "0"), 0),
                "edge_words": int(values.get("edge_words", "0"), 0),
            })
        elif keyword == "pass":
            if not layers:
                raise AsmError("pass before its layer")
            values, flags = _settings(tokens)
            fields = {"const_tile": lay.NO_CONST_TILE}
            for flag in flags:
                if flag not in PASS_FLAGS:
                    raise AsmError(f"unknown pass flag {flag}")
                fields[PASS_FLAGS[flag]] = 1
            for key, value in values.items():
                if key == "agg":
                    fields["aggregator"] = AGGREGATORS[value]
                elif key == "pool":
                    fields["pool"] = POOLS[value]
                elif key in PASS_KEYS:
                    fields[PASS_KEYS[key]] = int(value, 0)
                else:
                    raise AsmError(f"unknown pass setting {key}")
            passes.append({"fields": fields, "msg": [], "upd": []})
        elif keyword in ("msg", "upd"):
            if not passes:
                raise AsmError(f"op before its pass: {line}")
            passes[-1][keyword].append(parse_op(" ".join(tokens)))
        else:
            raise AsmError(f"unknown statement: {line}")

    if header is None or not passes:
        raise AsmError("program needs a program line and at least one pass")
    passes[-1]["fields"]["layer_end"] = 1
    words = []
    for entry in passes:
        fields = dict(entry["fields"])
        fields["msg_len"] = len(entry["msg"])
        fields["upd_len"] = len(entry["upd"])
        words.append(lay.encode_pass(fields, entry["msg"], entry["upd"]))
    head = lay.encode_header(len(passes), header["num_regions"], header["region_wpn"],
                             header["out_kind"], header["out_region"], header["out_width"],
                             layers)
    return head + b"".join(words), {"header": header, "layers": layers, "passes": passes}


def disassemble(data):
    """Text of a program's header and passes, for logs."""
    header = lay.decode_header(data[:64])
    lines = [f"program passes={header['num_passes']} regions={header['num_regions']} "
             f"wpn={header['region_wpn']} out_kind={header['out_kind']} "
             f"out_region={header['out_region']} out_width={header['out_width']}"]
    for index in range(header["num_passes"]):
        word = lay.decode_pass(data[64 * (index + 1):64 * (index + 2)])
        settings = " ".join(f"{name}={word[name]}" for name, _, _ in lay.PASS_FIELDS)
        lines.append(f"pass {settings}")
        for kind, count in (("msg", word["msg_len"]), ("upd", word["upd_len"])):
            for op in word[f"{kind}_ops"][:count]:
                name = [key for key, value in lay.OPCODES.items() if value == op["opcode"]][0]
                lines.append(f"  {kind} {name} T{op['dst']}, {lay.OPERAND_NAMES[op['a']]}, "
                             f"{lay.OPERAND_NAMES[op['b']]}, {op['imm']}")
    return "\n".join(lines)
