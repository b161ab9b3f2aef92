"""Perugia-GNN memory formats and register map."""

import struct

WORD_BYTES = 64
TILE_BYTES = 1024

# Register map
REG_ID = 0x000
REG_VERSION = 0x004
REG_CONFIG = 0x008
REG_CTRL = 0x010
REG_STATUS = 0x014
REG_GENERATION = 0x018
REG_EPOCH = 0x01C
REG_RING_BASE_LO = (0x020, 0x040)
REG_RING_BASE_HI = (0x024, 0x044)
REG_RING_SIZE = (0x028, 0x048)
REG_RING_HEAD = (0x02C, 0x04C)
REG_RING_TAIL = (0x030, 0x050)
REG_CQ_BASE_LO = 0x060
REG_CQ_BASE_HI = 0x064
REG_CQ_SIZE = 0x068
REG_CQ_PROD = 0x06C
REG_CQ_CONS = 0x070
REG_IRQ_STATUS = 0x080
REG_IRQ_MASK = 0x084
REG_IRQ_COAL_COUNT = 0x088
REG_IRQ_COAL_TIMER = 0x08C
REG_WDOG_MEM_TERM = 0x090
WDOG_MEM_TERM_RESET = 40960
REG_BARRIER_LEAD = 0x094
BARRIER_LEAD_MAX = 15
REG_ERRLOG_COUNT = 0x0A0
REG_ERRLOG_OVERFLOW = 0x0A4
REG_ERRLOG_POP = 0x0A8
REG_ERRLOG_JOB = 0x0B0
REG_ERRLOG_GRAPH = 0x0B4
REG_ERRLOG_CODE = 0x0B8
REG_ERRLOG_DETAIL = 0x0BC
REG_PERF_CTRL = 0x0FC
REG_PERF_BASE = 0x100
PERF_COUNTERS = 15

BLOCK_ID = 0x50474E31
BLOCK_VERSION = 0x00010000
STATUS_VALID = 0x53544154
COMPLETION_VALID = 0x434F4D50
PROGRAM_MAGIC = 0x4750
PROGRAM_VERSION = 1

# Error codes
ERR_NONE = 0x00
ERR_NODE_COUNT = 0x01
ERR_EDGE_COUNT = 0x02
ERR_SLOT_COUNT = 0x03
ERR_GRAPH_ALIGN = 0x04
ERR_OUTPUT_SIZE = 0x05
ERR_DESC_BUS = 0x06
ERR_ROWPTR_START = 0x10
ERR_ROWPTR_ORDER = 0x11
ERR_ROWPTR_END = 0x12
ERR_COL_RANGE = 0x13
ERR_COL_ORDER = 0x14
ERR_NODE_CODE = 0x15
ERR_EDGE_CODE = 0x16
ERR_SLOT_OVERFLOW = 0x17
ERR_LOAD_SLVERR = 0x20
ERR_LOAD_DECERR = 0x21
ERR_WRITE_SLVERR = 0x22
ERR_WRITE_DECERR = 0x23
ERR_FILL_SLVERR = 0x24
ERR_FILL_DECERR = 0x25
ERR_WEIGHT_BUS = 0x26
ERR_WATCHDOG = 0x30
ERR_JOB_BUS = 0x40
ERR_PROGRAM_BUS = 0x41
ERR_PROGRAM_FORMAT = 0x42
ERR_FOOTPRINT = 0x43
ERR_WIDTH = 0x44
ERR_JOB_ALIGN = 0x45
ERR_TABLE_CONFIG = 0x46
ERR_IMAGE_SIZE = 0x47
ERR_TABLE_BUS = 0x48

ERROR_NAMES = {
    value: name[4:] for name, value in globals().items() if name.startswith("ERR_")
}

# Error-log sources
SRC_COMMAND = 0
SRC_EDGE = 1
SRC_MEMORY = 2
SRC_CACHE = 3
SRC_ENGINE = 4

RESP_OKAY = 0
RESP_SLVERR = 2
RESP_DECERR = 3

# Opcodes
OP_NOP = 0
OP_ADD = 1
OP_SUB = 2
OP_MUL = 3
OP_RELU = 4
OP_LRELU = 5
OP_MIN = 6
OP_MAX = 7
OP_BCAST = 8
OP_SHR = 9
OP_SHL = 10
OP_EXP = 11
OP_LOG = 12
OP_SQRT = 13
OP_RECIP = 14
OP_SCW = 15

OPCODES = {
    "NOP": OP_NOP, "ADD": OP_ADD, "SUB": OP_SUB, "MUL": OP_MUL, "RELU": OP_RELU,
    "LRELU": OP_LRELU, "MIN": OP_MIN, "MAX": OP_MAX, "BCAST": OP_BCAST, "SHR": OP_SHR,
    "SHL": OP_SHL, "EXP": OP_EXP, "LOG": OP_LOG, "SQRT": OP_SQRT, "RECIP": OP_RECIP,
    "SCW": OP_SCW,
}

# Operands
OPD_T0 = 0
OPD_SRC = 4
OPD_DST = 5
OPD_EDGE = 6
OPD_AGG = 7
OPD_SSC = 8
OPD_DSC = 9
OPD_GVEC = 10
OPD_C0 = 11
OPD_ZERO = 15

OPERANDS = {
    "T0": 0, "T1": 1, "T2": 2, "T3": 3, "SRC": 4, "DST": 5, "EDGE": 6, "AGG": 7,
    "SSC": 8, "DSC": 9, "GVEC": 10, "C0": 11, "C1": 12, "C2": 13, "C3": 14, "ZERO": 15,
}
OPERAND_NAMES = {value: name for name, value in OPERANDS.items()}

AGG_SUM = 0
AGG_MIN = 1
AGG_MAX = 2
AGG_MEAN = 3
AGG_STD = 4

POOL_NONE = 0
POOL_SUM = 1
POOL_MEAN = 2

OUT_NODE = 0
OUT_GRAPH = 1

NO_CONST_TILE = 1023
ACC_SHIFT_MAX = 23


def ceil_div(value, divisor):
    return -(-value // divisor)


def bits(value, low, width):
    return (value >> low) & ((1 << width) - 1)


def field(value, low, width):
    if value < 0 or value >= (1 << width):
        raise ValueError(f"value {value} does not fit {width} bits")
    return value << low


# Element-wise op and pass word


def encode_op(opcode, dst=0, src_a=OPD_ZERO, src_b=OPD_ZERO, imm=0):
    return (
        field(opcode, 0, 4) | field(dst, 4, 2) | field(src_a, 6, 4) | field(src_b, 10, 4)
        | field(imm, 14, 6)
    )


def decode_op(word):
    return {
        "opcode": bits(word, 0, 4), "dst": bits(word, 4, 2), "a": bits(word, 6, 4),
        "b": bits(word, 10, 4), "imm": bits(word, 14, 6),
    }


PASS_FIELDS = (
    ("gemm_en", 0, 1), ("route_en", 1, 1), ("layer_end", 2, 1), ("pool", 3, 2),
    ("gemm_in_gvec", 5, 1), ("gemm_in_region", 6, 3), ("gemm_out_region", 9, 3),
    ("in_width", 12, 8), ("weight_tile", 20, 10), ("gemm_shift", 30, 6),
    ("const_tile", 36, 10), ("out_width", 46, 8), ("src_region", 54, 3),
    ("dst_region", 57, 3), ("out_region", 60, 3), ("edge_chunk", 63, 6),
    ("aggregator", 69, 3), ("agg_shift", 72, 6), ("msg_len", 78, 4), ("upd_len", 82, 4),
    ("gemm_acc", 486, 1),
)
MSG_OPS_LOW = 86
UPD_OPS_LOW = 246
MSG_OPS = 8
UPD_OPS = 12


def encode_pass(fields, msg_ops=(), upd_ops=()):
    word = 0
    for name, low, width in PASS_FIELDS:
        word |= field(fields.get(name, 0), low, width)
    if len(msg_ops) > MSG_OPS or len(upd_ops) > UPD_OPS:
        raise ValueError("too many ops")
    for index, op in enumerate(msg_ops):
        word |= field(op, MSG_OPS_LOW + 20 * index, 20)
    for index, op in enumerate(upd_ops):
        word |= field(op, UPD_OPS_LOW + 20 * index, 20)
    return word.to_bytes(64, "little")


def decode_pass(data):
    word = int.from_bytes(data, "little")
    result = {name: bits(word, low, width) for name, low, width in PASS_FIELDS}
    result["msg_ops"] = [decode_op(bits(word, MSG_OPS_LOW + 20 * i, 20)) for i in range(MSG_OPS)]
    result["upd_ops"] = [decode_op(bits(word, UPD_OPS_LOW + 20 * i, 20)) for i in range(UPD_OPS)]
    result["reserved"] = bits(word, 487, 25)
    return result


# Program header


def encode_header(num_passes, num_regions, region_wpn, out_kind, out_region, out_width, layers,
                  magic=PROGRAM_MAGIC, version=PROGRAM_VERSION, num_layers=None):
    data = bytearray(64)
    struct.pack_into("<HBBBBBBBB", data, 0, magic, version, num_passes, num_regions, region_wpn,
                     out_kind, out_region, out_width,
                     len(layers) if num_layers is None else num_layers)
    for index, layer in enumerate(layers):
        entry = (
            field(layer["image_offset"], 0, 24) | field(layer["image_tiles"], 24, 13)
            | field(layer.get("edge_word_offset", 0), 37, 5) | field(layer.get("edge_words", 0), 42, 3)
        )
        data[16 + 6 * index:22 + 6 * index] = entry.to_bytes(6, "little")
    return bytes(data)


def decode_header(data):
    magic, version, num_passes, num_regions, region_wpn, out_kind, out_region, out_width, \
        num_layers = struct.unpack_from("<HBBBBBBBB", data, 0)
    layers = []
    for index in range(8):
        entry = int.from_bytes(data[16 + 6 * index:22 + 6 * index], "little")
        layers.append({
            "image_offset": bits(entry, 0, 24), "image_tiles": bits(entry, 24, 13),
            "edge_word_offset": bits(entry, 37, 5), "edge_words": bits(entry, 42, 3),
        })
    return {
        "magic": magic, "version": version, "num_passes": num_passes,
        "num_regions": num_regions, "region_wpn": region_wpn, "out_kind": out_kind,
        "out_region": out_region, "out_width": out_width, "num_layers": num_layers,
        "layers": layers,
    }


# Descriptors


def encode_job(job_id, generation, program_addr, table_cfg_addr, graph_desc_addr, graph_count,
               output_stride, output_base, status_base, weight_base):
    return struct.pack("<IIQQQIIQQQ", job_id, generation, program_addr, table_cfg_addr,
                       graph_desc_addr, graph_count, output_stride, output_base, status_base,
                       weight_base)


def decode_job(data):
    names = ("job_id", "generation", "program_addr", "table_cfg_addr", "graph_desc_addr",
             "graph_count", "output_stride", "output_base", "status_base", "weight_base")
    return dict(zip(names, struct.unpack_from("<IIQQQIIQQQ", data, 0)))


def encode_graph(num_nodes, num_edges, num_slots, rowptr_addr, colidx_addr, node_attr_addr,
                 edge_attr_addr):
    data = bytearray(64)
    struct.pack_into("<HHB3xQQQQ", data, 0, num_nodes, num_edges, num_slots, rowptr_addr,
                     colidx_addr, node_attr_addr, edge_attr_addr)
    return bytes(data)


def decode_graph(data):
    names = ("num_nodes", "num_edges", "num_slots", "rowptr_addr", "colidx_addr",
             "node_attr_addr", "edge_attr_addr")
    return dict(zip(names, struct.unpack_from("<HHB3xQQQQ", data, 0)))


def encode_table_cfg(node_attr_count, edge_attr_count, group_count, node_width, edge_row_words,
                     groups, node_tables, edge_tables):
    """groups: lists of attribute indices; tables: (base, vocab) pairs."""
    data = bytearray(256)
    struct.pack_into("<BBBBB", data, 0, node_attr_count, edge_attr_count, group_count, node_width,
                     edge_row_words)
    for index, attrs in enumerate(groups):
        value = field(len(attrs), 16, 3)
        for position, attr in enumerate(attrs):
            value |= field(attr, 4 * position, 4)
        data[10 + 3 * index:13 + 3 * index] = value.to_bytes(3, "little")
    for index, (base, vocab) in enumerate(node_tables):
        struct.pack_into("<Q", data, 64 + 8 * index, field(base, 0, 48) | field(vocab, 48, 16))
    for index, (base, vocab) in enumerate(edge_tables):
        struct.pack_into("<Q", data, 192 + 8 * index, field(base, 0, 48) | field(vocab, 48, 16))
    return bytes(data)


def decode_table_cfg(data):
    node_attr_count, edge_attr_count, group_count, node_width, edge_row_words = \
        struct.unpack_from("<BBBBB", data, 0)
    groups = []
    for index in range(8):
        value = int.from_bytes(data[10 + 3 * index:13 + 3 * index], "little")
        count = bits(value, 16, 3)
        groups.append({"count": count, "attrs": [bits(value, 4 * p, 4) for p in range(4)]})
    node_tables = []
    for index in range(16):
        value = struct.unpack_from("<Q", data, 64 + 8 * index)[0]
        node_tables.append((bits(value, 0, 48), bits(value, 48, 16)))
    edge_tables = []
    for index in range(4):
        value = struct.unpack_from("<Q", data, 192 + 8 * index)[0]
        edge_tables.append((bits(value, 0, 48), bits(value, 48, 16)))
    return {
        "node_attr_count": node_attr_count, "edge_attr_count": edge_attr_count,
        "group_count": group_count, "node_width": node_width, "edge_row_words": edge_row_words,
        "groups": groups, "node_tables": node_tables, "edge_tables": edge_tables,
    }


def encode_status(graph_index, job_id, code, flags):
    return struct.pack("<IIBBHI", graph_index, job_id, code, flags, 0, STATUS_VALID)


def encode_completion(job_id, code, graphs_faulted):
    return struct.pack("<IB3xII", job_id, code, graphs_faulted, COMPLETION_VALID)
