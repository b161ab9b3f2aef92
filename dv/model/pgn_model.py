"""Perugia-GNN bit-exact transaction-level model."""

import multiprocessing
import os
from dataclasses import dataclass, field
from functools import lru_cache

import numpy as np

import pgn_fixed as fx
import pgn_layout as lay
from pgn_layout import ceil_div

MAX_FEATURES = 128
LANES = 16
CHUNKS = MAX_FEATURES // LANES
FEAT_WORDS = 1024


# Raised where the specification leaves the outcome open, so that no test is built on it.
# Where it allows several outcomes, the model lists them all instead.
class Ambiguous(Exception):
    """The specification does not fix the outcome of this case."""


# Memory


class Memory:
    """Sparse memory of 64-byte words with injected read and write errors."""

    def __init__(self):
        self.words = {}
        self.read_errors = []
        self.write_errors = []
        self.withheld = []
        self.cache = {}

    def copy(self):
        other = Memory()
        other.words = {addr: bytearray(data) for addr, data in self.words.items()}
        other.read_errors = list(self.read_errors)
        other.write_errors = list(self.write_errors)
        other.withheld = list(self.withheld)
        return other

    def write(self, addr, data):
        self.cache.clear()
        data = bytes(data)
        offset = 0
        while offset < len(data):
            base = (addr + offset) & ~63
            start = (addr + offset) & 63
            take = min(64 - start, len(data) - offset)
            word = self.words.setdefault(base, bytearray(64))
            word[start:start + take] = data[offset:offset + take]
            offset += take

    def read(self, addr, length):
        out = bytearray()
        offset = 0
        while offset < length:
            base = (addr + offset) & ~63
            start = (addr + offset) & 63
            take = min(64 - start, length - offset)
            word = self.words.get(base)
            if word is None:
                raise Ambiguous(f"read of unloaded memory at {addr + offset:#x}")
            out += word[start:start + take]
            offset += take
        return bytes(out)

    def read_u16(self, addr, count):
        if count == 0:
            return np.zeros(0, dtype=np.int64)
        return np.frombuffer(self.read(addr, 2 * count), dtype="<u2").astype(np.int64)

    def read_i16(self, addr, count):
        if count == 0:
            return np.zeros(0, dtype=np.int64)
        return np.frombuffer(self.read(addr, 2 * count), dtype="<i2").astype(np.int64)

    def cached_i16(self, addr, count):
        """INT16 values that stay cached until the next write, as a read-only array."""
        values = self.cache.get((addr, count))
        if values is None:
            values = self.read_i16(addr, count)
            values.setflags(write=False)
            self.cache[(addr, count)] = values
        return values

    def tile_i16(self, addr):
        """A weight tile as 16 rows of 32 INT16 values."""
        return self.cached_i16(addr, lay.TILE_BYTES // 2).reshape(LANES, 32)

    @staticmethod
    def _span(addr, length):
        low = addr & ~63
        high = (addr + length + 63) & ~63
        return low, high

    def _fault(self, ranges, addr, length):
        if length <= 0:
            return None
        low, high = self._span(addr, length)
        kinds = {kind for start, end, kind in ranges if start < high and low < end}
        if len(kinds) > 1:
            raise Ambiguous(f"both error kinds in one span at {addr:#x}")
        return kinds.pop() if kinds else None

    def read_fault(self, addr, length):
        if self._fault([(s, e, 0) for s, e in self.withheld], addr, length) is not None:
            return "withheld"
        return self._fault(self.read_errors, addr, length)

    def write_fault(self, addr, length):
        return self._fault(self.write_errors, addr, length)

    def write_fault_kinds(self, addr, length):
        """Every error kind that a write of the span can meet."""
        low, high = self._span(addr, length)
        return sorted({kind for start, end, kind in self.write_errors
                       if start < high and low < end})

    def read_fault_details(self, addr, length):
        """Detail words that a failed read of the span can log.

        The detail names the first beat whose response failed. Beats of one burst return
        in order, but bursts return in any order, so each burst of the read offers its
        first failing beat. The read is taken as cut where a burst must end, at a 4 KiB
        boundary and after 16 beats.
        """
        low, high = self._span(addr, length)
        failing = [word for word in range(low, high, 64)
                   if any(start <= word < end for start, end, _ in self.read_errors)]
        details = []
        piece_start = low
        for word in range(low, high, 64):
            if word != low and (word % 4096 == 0 or (word - piece_start) // 64 >= 16):
                piece_start = word
            if word in failing and not any(piece_start <= seen < word for seen in failing):
                details.append(bus_detail(word))
        return details


def bus_detail(addr):
    """Detail word of a bus error, address bits [37:6]."""
    return (addr >> 6) & 0xFFFF_FFFF


# Expected outcomes


@dataclass
class Outcome:
    """One outcome that the specification allows for a graph."""

    code: int
    flag: object = None
    writes: bool = False


@dataclass
class GraphExpect:
    index: int
    status_addr: int
    outcomes: list
    out_low: int = 0
    out_high: int = 0
    desc_addr: int = 0
    words: dict = field(default_factory=dict)


@dataclass
class LogExpect:
    graph: int
    code: int
    sources: tuple
    detail: object = None
    required: bool = True
    extra: bool = False
    alternatives: tuple = ()


@dataclass
class JobExpect:
    job_id: int
    code: int
    graphs: list = field(default_factory=list)
    records: bool = True
    log: list = field(default_factory=list)
    max_optional_faults: object = None
    generation: object = None
    table_key: object = None
    started: bool = False


class GraphFault(Exception):
    def __init__(self, code, detail=None, source=lay.SRC_EDGE, alternatives=()):
        super().__init__(lay.ERROR_NAMES.get(code, hex(code)))
        self.code = code
        self.detail = detail
        self.source = source
        self.alternatives = tuple(alternatives)


def _bus_fault(details, code, source):
    """A bus error whose detail is any one of the given detail words."""
    details = sorted(set(details))
    return GraphFault(code, details[0], source, details[1:])


# Detail of a failed write: the burst whose error response returned first, which only the
# testbench sees
FIRST_FAILED_WRITE = -2


def _bus_code(kind, slverr, decerr):
    return slverr if kind == lay.RESP_SLVERR else decerr


# Vector arithmetic on INT16 lanes


def shift_rne(values, shift):
    values = np.asarray(values, dtype=np.int64)
    if shift == 0:
        return values.copy()
    if shift >= 62:
        if np.any(np.abs(values) >= (1 << 61)):
            raise Ambiguous("shift of a value out of range")
        return np.zeros_like(values)
    quotient = values >> shift
    rest = values & ((1 << shift) - 1)
    half = 1 << (shift - 1)
    up = (rest > half) | ((rest == half) & ((quotient & 1) == 1))
    return quotient + up.astype(np.int64)


def saturate(values):
    clipped = np.minimum(np.maximum(values, fx.INT16_MIN), fx.INT16_MAX)
    return clipped, clipped != values


def round_saturate(values, shift):
    return saturate(shift_rne(values, shift))


_FUNCTION_CACHE = [dict() for _ in range(4)]


def apply_function(func, values):
    cache = _FUNCTION_CACHE[func]
    flat = values.reshape(-1)
    unique, inverse = np.unique(flat, return_inverse=True)
    results = np.empty(len(unique), dtype=np.int64)
    flags = np.empty(len(unique), dtype=bool)
    for position, value in enumerate(unique.tolist()):
        if value not in cache:
            cache[value] = fx.table_function(func, value)
        results[position], flags[position] = cache[value]
    return results[inverse].reshape(values.shape), flags[inverse].reshape(values.shape)


# Graph state and pass execution


@lru_cache(maxsize=None)
def _degree_scalars(degree):
    return tuple(fx.degree_scalars(degree))


class GraphRun:
    """One graph going through the program."""

    def __init__(self, job, graph, nodes, edges, slot_vectors, slot_of_edge, encodings):
        self.job = job
        self.graph = graph
        self.nodes = nodes
        self.sources = np.array([u for u, _, _ in edges], dtype=np.int64)
        self.targets = np.array([v for _, v, _ in edges], dtype=np.int64)
        self.slot_of_edge = np.array(slot_of_edge, dtype=np.int64)
        self.slot_vectors = slot_vectors
        self.degree = np.bincount(self.targets, minlength=nodes).astype(np.int64)
        self.regions = {0: encodings}
        self.widths = {0: MAX_FEATURES}
        initial = np.array([_degree_scalars(int(d)) for d in self.degree], dtype=np.int64)
        self.scalars = np.repeat(initial[:, None, :], CHUNKS, axis=1)
        self.gvec = None
        self.flag = False

    def note(self, flags):
        if not self.flag and np.asarray(flags).any():
            self.flag = True

    def region(self, index, width):
        """Rows of a region, read up to a width within the chunks last written there."""
        if index not in self.regions:
            raise Ambiguous(f"region {index} read before it was written")
        if ceil_div(width, LANES) > ceil_div(self.widths[index], LANES):
            raise Ambiguous(f"region {index} read to width {width}, last written to "
                            f"{self.widths[index]}")
        return self.regions[index]

    def write_region(self, index, rows, width):
        rows = rows.copy()
        rows[:, width:] = 0
        self.regions[index] = rows
        self.widths[index] = width


def run_sequence(run, ops, kind, chunks, operand, scalar):
    """Run an op sequence on all items of several chunks at once and return T0.

    Operands hold the chunks side by side, 16 lanes each. Saturations in every lane set the
    overflow flag, those at and beyond out_width included. Scalar operands come from
    scalar(), which gives one value per item and chunk as they were when the sequence
    started. No op mixes chunks, so running them together equals running them in turn.
    """
    count = len(chunks)
    items = operand("ZERO").shape[0]
    temps = [np.zeros((items, count * LANES), dtype=np.int64) for _ in range(4)]

    def fetch(code, imm):
        if code < 4:
            return temps[code]
        name = lay.OPERAND_NAMES[code]
        if name in ("SSC", "DSC"):
            values = scalar(name, imm & 3)
            return np.repeat(values, LANES, axis=1)
        return operand(name)

    for op in ops:
        opcode = op["opcode"]
        imm = op["imm"]
        if opcode == lay.OP_NOP:
            continue
        a = fetch(op["a"], imm)
        binary = opcode in (lay.OP_ADD, lay.OP_SUB, lay.OP_MUL, lay.OP_LRELU, lay.OP_MIN,
                            lay.OP_MAX)
        b = fetch(op["b"], imm) if binary else None
        flags = None
        if opcode == lay.OP_ADD:
            result, flags = saturate(a + b)
        elif opcode == lay.OP_SUB:
            result, flags = saturate(a - b)
        elif opcode == lay.OP_MUL:
            result, flags = round_saturate(a * b, imm)
        elif opcode == lay.OP_RELU:
            result = np.maximum(a, 0)
        elif opcode == lay.OP_LRELU:
            scaled, scaled_flags = round_saturate(a * b, imm)
            result = np.where(a >= 0, a, scaled)
            flags = scaled_flags & (a < 0)
        elif opcode == lay.OP_MIN:
            result = np.minimum(a, b)
        elif opcode == lay.OP_MAX:
            result = np.maximum(a, b)
        elif opcode == lay.OP_BCAST:
            lane = np.asarray(a).reshape(items, count, LANES)[:, :, imm & 15]
            result = np.repeat(lane, LANES, axis=1)
        elif opcode == lay.OP_SHR:
            result, flags = round_saturate(a, imm)
        elif opcode == lay.OP_SHL:
            if imm >= 40:
                result = np.where(a > 0, fx.INT16_MAX, np.where(a < 0, fx.INT16_MIN, 0))
                flags = a != 0
            else:
                result, flags = saturate(a * (1 << imm))
        elif lay.OP_EXP <= opcode <= lay.OP_RECIP:
            result, flags = apply_function(opcode - lay.OP_EXP, np.asarray(a))
        elif opcode == lay.OP_SCW:
            if kind == "pool":
                continue
            if kind not in ("update", "bypass"):
                raise Ambiguous(f"SCW in a {kind} sequence")
            lane = np.asarray(a).reshape(items, count, LANES)[:, :, (imm >> 2) & 15]
            run.scalars[:, list(chunks), imm & 3] = lane
            continue
        else:
            raise Ambiguous(f"opcode {opcode}")
        if flags is not None:
            run.note(flags)
        temps[op["dst"]] = np.array(result, dtype=np.int64)
    return temps[0]


class Program:
    """Decoded program, table configuration and job descriptor."""

    def __init__(self, job, header, passes, table_cfg):
        self.job = job
        self.header = header
        self.passes = passes
        self.table = table_cfg
        self.layer_of_pass = []
        layer = 0
        for word in passes:
            self.layer_of_pass.append(layer)
            if word["layer_end"]:
                layer += 1

    def image_base(self, layer):
        return self.job["weight_base"] + lay.TILE_BYTES * self.header["layers"][layer]["image_offset"]

    def output_words_per_row(self):
        return ceil_div(self.header["out_width"], 32)

    def output_bytes(self, nodes):
        rows = nodes if self.header["out_kind"] == lay.OUT_NODE else 1
        return rows * 64 * self.output_words_per_row()


def _weights(memory, program, layer, word, groups, steps):
    base = program.image_base(layer)
    image_tiles = program.header["layers"][layer]["image_tiles"]
    weights = np.zeros((groups * LANES, steps * 32), dtype=np.int64)
    for group in range(groups):
        for step in range(steps):
            tile = word["weight_tile"] + group * steps + step
            if tile >= image_tiles:
                raise Ambiguous("weight tile beyond the layer image")
            rows = memory.tile_i16(base + lay.TILE_BYTES * tile)
            weights[LANES * group:LANES * group + LANES, 32 * step:32 * step + 32] = rows
    return weights


def _exact_product(left, right):
    """Integer matrix product, in float64 where every sum is an integer below 2^53."""
    inner = left.shape[1]
    limit = max(int(np.abs(left).max(initial=0)), int(np.abs(right).max(initial=0)))
    if inner == 0 or limit * limit * inner >= 1 << 53:
        return left @ right
    return (left.astype(np.float64) @ right.astype(np.float64)).astype(np.int64)


def _constants(memory, program, layer, word):
    constants = np.zeros((4, MAX_FEATURES), dtype=np.int64)
    if word["const_tile"] == lay.NO_CONST_TILE:
        return constants
    if word["const_tile"] >= program.header["layers"][layer]["image_tiles"]:
        raise Ambiguous("constant tile beyond the layer image")
    # Word r of the tile holds features 32 (r mod 4) onwards of vector r / 4
    tile = memory.tile_i16(program.image_base(layer) + lay.TILE_BYTES * word["const_tile"])
    constants[:, :] = tile.reshape(4, MAX_FEATURES)
    return constants


def run_pass(run, memory, program, index):
    word = program.passes[index]
    layer = program.layer_of_pass[index]
    out_width = word["out_width"]
    chunks = ceil_div(out_width, LANES)
    nodes = run.nodes
    constants = _constants(memory, program, layer, word)
    pooled = None
    gemm_rows = None

    # GEMM stage
    if word["gemm_en"]:
        in_width = word["in_width"]
        steps = ceil_div(in_width, 32)
        groups = chunks
        if word["gemm_in_gvec"]:
            if run.gvec is None:
                raise Ambiguous("graph vector read before it was written")
            inputs = run.gvec[None, :].copy()
        else:
            inputs = run.region(word["gemm_in_region"], in_width).copy()
        inputs[:, in_width:] = 0
        weights = _weights(memory, program, layer, word, groups, steps)
        acc = _exact_product(inputs[:, :steps * 32], weights.T)
        inside = np.arange(groups * LANES) < out_width

        # Start each output from the region's value, lanes beyond out_width from zero
        if word["gemm_acc"]:
            start = run.region(word["gemm_out_region"], out_width)[:, :groups * LANES].copy()
            start[:, out_width:] = 0
            acc = acc + start * (1 << word["gemm_shift"])

        # Saturations at and beyond out_width never count in the GEMM stage
        if word["pool"] == lay.POOL_NONE:
            values, flags = round_saturate(acc, word["gemm_shift"])
            run.note(flags[:, inside])
            rows = np.zeros((acc.shape[0], MAX_FEATURES), dtype=np.int64)
            rows[:, :groups * LANES] = values
            rows[:, out_width:] = 0
            if word["gemm_in_gvec"]:
                if word["route_en"] or word["upd_len"]:
                    raise Ambiguous("graph-vector GEMM with a route or update stage")
                run.gvec = rows[0]
            elif in_place(word):
                gemm_rows = rows
            else:
                run.write_region(word["gemm_out_region"], rows, out_width)
        else:
            total = acc.sum(axis=0)
            if word["pool"] == lay.POOL_SUM:
                values, flags = round_saturate(total, word["gemm_shift"])
            elif word["pool"] == lay.POOL_MEAN:
                values, flags = round_saturate(total * fx.inverse_count(nodes),
                                               word["gemm_shift"] + 14)
            else:
                raise Ambiguous("pool mode 3")
            run.note(flags[inside])
            pooled = np.zeros(MAX_FEATURES, dtype=np.int64)
            pooled[:groups * LANES] = values
            pooled[out_width:] = 0
    elif word["pool"] != lay.POOL_NONE or word["gemm_in_gvec"]:
        raise Ambiguous("pooling or graph-vector input without the GEMM stage")

    # Pooled result, with its own update sequence only in a bypass pass
    if pooled is not None:
        if word["route_en"] or word["upd_len"] == 0:
            run.gvec = pooled
        else:
            run.gvec = _pool_update(run, word, constants, pooled)

    # Route stage
    if word["route_en"]:
        _routed(run, memory, program, word, layer, constants)
    elif pooled is None and word["upd_len"]:
        _bypass_update(run, program, word, constants, gemm_rows)


def _gvec_rows(run, items):
    if run.gvec is None:
        raise Ambiguous("GVEC read before the graph vector was written")
    return run.gvec


def _pool_update(run, word, constants, pooled):
    out_width = word["out_width"]
    result = np.zeros(MAX_FEATURES, dtype=np.int64)
    ops = word["upd_ops"][:word["upd_len"]]
    for chunk in range(ceil_div(out_width, LANES)):
        lanes = slice(LANES * chunk, LANES * chunk + LANES)
        piece = pooled[None, lanes]

        def operand(name, piece=piece, lanes=lanes):
            if name in ("DST", "SRC", "GVEC"):
                return piece
            if name in ("ZERO", "AGG", "EDGE"):
                return np.zeros((1, LANES), dtype=np.int64)
            if name.startswith("C"):
                return constants[int(name[1]), lanes][None, :]
            raise Ambiguous(f"{name} in a pooling update")

        def scalar(name, value):
            return np.zeros((1, 1), dtype=np.int64)

        result[lanes] = run_sequence(run, ops, "pool", [chunk], operand, scalar)[0]
    result[out_width:] = 0
    return result


def in_place(word):
    """A pass whose GEMM results reach only its own update, which writes their region."""
    return (word["gemm_en"] and not word["route_en"] and word["upd_len"] != 0
            and word["pool"] == lay.POOL_NONE and not word["gemm_in_gvec"]
            and not word["gemm_acc"]
            and word["dst_region"] == word["out_region"] == word["gemm_out_region"])


def _bypass_update(run, program, word, constants, gemm_rows=None):
    out_width = word["out_width"]
    chunks = range(ceil_div(out_width, LANES))
    width = len(chunks) * LANES
    nodes = run.nodes
    if gemm_rows is not None:
        source = gemm_rows
    elif word["out_region"] == word["dst_region"]:
        raise Ambiguous("bypass update writes its own input region")
    else:
        source = run.region(word["dst_region"], out_width)
    result = np.zeros((nodes, MAX_FEATURES), dtype=np.int64)
    ops = word["upd_ops"][:word["upd_len"]]
    start = run.scalars[:, :len(chunks), :].copy()

    def operand(name):
        if name in ("DST", "SRC"):
            return source[:, :width]
        if name in ("ZERO", "AGG", "EDGE"):
            return np.zeros((nodes, width), dtype=np.int64)
        if name == "GVEC":
            return np.broadcast_to(_gvec_rows(run, nodes)[:width], (nodes, width))
        if name.startswith("C"):
            return np.broadcast_to(constants[int(name[1]), :width], (nodes, width))
        raise Ambiguous(f"{name} in a bypass update")

    def scalar(name, value):
        return start[:, :, value]

    result[:, :width] = run_sequence(run, ops, "bypass", chunks, operand, scalar)
    run.write_region(word["out_region"], result, out_width)


def _edge_pieces(run, layer, window, first_chunk, count):
    """EDGE of every edge for chunks first_chunk onwards, zero beyond the layer's window."""
    edges = len(run.sources)
    pieces = np.zeros((edges, count * LANES), dtype=np.int64)
    if edges == 0:
        return pieces
    vectors = run.slot_vectors[layer][run.slot_of_edge]
    for index in range(count):
        start = LANES * (first_chunk + index)
        if start < window:
            pieces[:, LANES * index:LANES * index + LANES] = vectors[:, start:start + LANES]
    return pieces


def _routed(run, memory, program, word, layer, constants):
    out_width = word["out_width"]
    chunks = range(ceil_div(out_width, LANES))
    width = len(chunks) * LANES
    nodes = run.nodes
    sources = run.sources
    targets = run.targets
    edges = len(sources)
    src_rows = run.region(word["src_region"], out_width)
    dst_rows = run.region(word["dst_region"], out_width)
    if word["out_region"] in (word["src_region"], word["dst_region"]):
        raise Ambiguous("routed pass writes a region that it reads")
    layer_entry = program.header["layers"][layer]
    window = layer_entry["edge_words"] * 32
    result = np.zeros((nodes, MAX_FEATURES), dtype=np.int64)
    degree = run.degree
    msg_ops = word["msg_ops"][:word["msg_len"]]
    upd_ops = word["upd_ops"][:word["upd_len"]]

    # Every chunk at once, since each chunk's messages and update touch only that chunk
    def message_operand(name):
        if name == "SRC":
            return src_rows[sources][:, :width]
        if name == "DST":
            return dst_rows[targets][:, :width]
        if name == "EDGE":
            return _edge_pieces(run, layer, window, word["edge_chunk"], len(chunks))
        if name == "ZERO":
            return np.zeros((edges, width), dtype=np.int64)
        if name == "GVEC":
            return np.broadcast_to(_gvec_rows(run, edges)[:width], (edges, width))
        if name.startswith("C"):
            return np.broadcast_to(constants[int(name[1]), :width], (edges, width))
        raise Ambiguous(f"{name} in a message sequence")

    def message_scalar(name, value):
        nodes_of = sources if name == "SSC" else targets
        return run.scalars[nodes_of, :len(chunks), value]

    messages = run_sequence(run, msg_ops, "message", chunks, message_operand, message_scalar)

    # Aggregate exactly at each destination
    total = np.zeros((nodes, width), dtype=np.int64)
    np.add.at(total, targets, messages)
    aggregator = word["aggregator"]
    if aggregator == lay.AGG_SUM:
        agg, flags = saturate(total)
        run.note(flags)
    elif aggregator in (lay.AGG_MIN, lay.AGG_MAX):
        fill = np.iinfo(np.int64).max if aggregator == lay.AGG_MIN else np.iinfo(np.int64).min
        agg = np.full((nodes, width), fill, dtype=np.int64)
        if aggregator == lay.AGG_MIN:
            np.minimum.at(agg, targets, messages)
        else:
            np.maximum.at(agg, targets, messages)
        agg[degree == 0] = 0
    elif aggregator == lay.AGG_MEAN:
        inverse = np.array([fx.inverse_count(int(d)) for d in degree], dtype=np.int64)
        agg, flags = round_saturate(total * inverse[:, None], 14)
        run.note(flags)
    elif aggregator == lay.AGG_STD:
        inverse = np.array([fx.inverse_count(int(d)) for d in degree], dtype=np.int64)
        squares = np.zeros((nodes, width), dtype=np.int64)
        np.add.at(squares, targets, messages * messages)
        mean = shift_rne(total * inverse[:, None], 14)
        mean_square = shift_rne(squares * inverse[:, None], 14)
        variance = np.maximum(mean_square - mean * mean, 0)
        scaled, flags = round_saturate(variance, word["agg_shift"])
        run.note(flags)
        agg, flags = apply_function(fx.FUNC_SQRT, scaled)
        run.note(flags)
    else:
        raise Ambiguous(f"aggregator {aggregator}")
    agg = np.where((degree == 0)[:, None], 0, agg)

    # Update each node, with SRC the destination's chunk and both scalars its own
    if not upd_ops:
        piece = agg
    else:
        start = run.scalars[:, :len(chunks), :].copy()

        def update_operand(name):
            if name == "AGG":
                return agg
            if name in ("DST", "SRC"):
                return dst_rows[:, :width]
            if name in ("ZERO", "EDGE"):
                return np.zeros((nodes, width), dtype=np.int64)
            if name == "GVEC":
                return np.broadcast_to(_gvec_rows(run, nodes)[:width], (nodes, width))
            if name.startswith("C"):
                return np.broadcast_to(constants[int(name[1]), :width], (nodes, width))
            raise Ambiguous(f"{name} in an update sequence")

        def update_scalar(name, value):
            return start[:, :, value]

        piece = run_sequence(run, upd_ops, "update", chunks, update_operand, update_scalar)
    result[:, :width] = piece
    run.write_region(word["out_region"], result, out_width)


# Job processing


def _job_level(job_id, code):
    """A job that fails before its graphs, whose detail word is not checked."""
    expect = JobExpect(job_id=job_id, code=code, records=False)
    expect.log.append(LogExpect(graph=0xFFFFFFFF, code=code, sources=(lay.SRC_COMMAND,)))
    return expect


def _writes_gemm_output(word):
    """Whether the route stage writes the region that the pass's GEMM stage writes.

    A pooling or graph-vector GEMM writes the graph vector store, and so does its bypass
    update. Whether the rule holds for the gemm_out_region field of a pass without a GEMM
    stage, or for the routed stage of a pooling pass, is left open.
    """
    route_writes = word["route_en"] or word["upd_len"]
    if word["out_region"] != word["gemm_out_region"] or not route_writes:
        return False
    if not word["gemm_en"]:
        raise Ambiguous("pass without a GEMM stage writes the region named by gemm_out_region")
    if word["pool"] != lay.POOL_NONE or word["gemm_in_gvec"]:
        if word["route_en"]:
            raise Ambiguous("pooling or graph-vector pass routes into gemm_out_region")
        return False
    return True


def _check_program(header, passes, table):
    """Job-level format checks, returning every violated code."""
    codes = set()
    if (header["magic"] != lay.PROGRAM_MAGIC or header["version"] != lay.PROGRAM_VERSION
            or not 1 <= header["num_passes"] <= 31 or not 2 <= header["num_regions"] <= 8
            or not 1 <= header["num_layers"] <= 8):
        codes.add(lay.ERR_PROGRAM_FORMAT)
    if passes is not None and 1 <= header["num_layers"] <= 8:
        marks = sum(word["layer_end"] for word in passes)
        if marks != header["num_layers"] or not passes[-1]["layer_end"]:
            codes.add(lay.ERR_PROGRAM_FORMAT)
    wpn = header["region_wpn"]
    if not 1 <= wpn <= 4:
        raise Ambiguous("region_wpn outside 1 to 4")
    if header["out_kind"] > lay.OUT_GRAPH or header["out_region"] >= header["num_regions"]:
        codes.add(lay.ERR_PROGRAM_FORMAT)
    region_fields = ("gemm_in_region", "gemm_out_region", "src_region", "dst_region",
                     "out_region")
    for word in passes or ():
        if (any(word[name] >= header["num_regions"] for name in region_fields)
                or word["msg_len"] > 8 or word["upd_len"] > 12 or word["aggregator"] > 4
                or word["pool"] == 3):
            codes.add(lay.ERR_PROGRAM_FORMAT)
        if word["route_en"] and word["out_region"] in (word["src_region"], word["dst_region"]):
            codes.add(lay.ERR_PROGRAM_FORMAT)
        if (word["gemm_en"] and not word["gemm_in_gvec"] and word["pool"] == lay.POOL_NONE
                and (word["route_en"] or word["upd_len"] != 0)
                and word["out_region"] == word["gemm_in_region"]):
            codes.add(lay.ERR_PROGRAM_FORMAT)
        if word["gemm_en"] and word["gemm_out_region"] == word["gemm_in_region"]:
            # A GEMM pass that writes the graph vector store has no output region
            if word["gemm_in_gvec"] or word["pool"] != lay.POOL_NONE:
                raise Ambiguous("graph-vector or pooling GEMM pass with equal region fields")
            codes.add(lay.ERR_PROGRAM_FORMAT)
        if _writes_gemm_output(word) and not in_place(word):
            codes.add(lay.ERR_PROGRAM_FORMAT)
        if word["gemm_acc"] and (not word["gemm_en"] or word["pool"] != lay.POOL_NONE
                                 or word["gemm_in_gvec"]
                                 or word["gemm_shift"] > lay.ACC_SHIFT_MAX):
            codes.add(lay.ERR_PROGRAM_FORMAT)
    if header["num_regions"] + 2 > FEAT_WORDS // (64 * wpn):
        codes.add(lay.ERR_FOOTPRINT)
    widths = [header["out_width"], table["node_width"]]
    for word in passes or ():
        widths += [word["in_width"], word["out_width"]]
    if any(width == 0 or width > MAX_FEATURES or width > 32 * wpn for width in widths):
        codes.add(lay.ERR_WIDTH)
    if table["node_width"] == 0:
        raise Ambiguous("node_width 0 is both a width and a table configuration error")
    if (table["node_attr_count"] > 16 or table["edge_attr_count"] > 4
            or not 1 <= table["edge_row_words"] <= 20
            or (table["node_attr_count"] and not 1 <= table["group_count"] <= 8)):
        codes.add(lay.ERR_TABLE_CONFIG)
    elif table["node_attr_count"]:
        seen = []
        for group in table["groups"][:table["group_count"]]:
            if not 1 <= group["count"] <= 4:
                codes.add(lay.ERR_TABLE_CONFIG)
                break
            attrs = group["attrs"][:group["count"]]
            if any(attr >= table["node_attr_count"] for attr in attrs):
                raise Ambiguous("group names an attribute beyond node_attr_count")
            seen += attrs
        else:
            if sorted(seen) != list(range(table["node_attr_count"])):
                raise Ambiguous("node attributes not in exactly one group")
    num_layers = header["num_layers"]
    if 1 <= num_layers <= 8:
        tiles = [header["layers"][layer]["image_tiles"] for layer in range(num_layers)]
        if any(count > 512 for count in tiles) or sum(tiles) > 1024:
            codes.add(lay.ERR_IMAGE_SIZE)
        for layer in range(num_layers):
            entry = header["layers"][layer]
            if entry["edge_words"] > 4:
                raise Ambiguous("edge_words over 4")
            if entry["edge_words"] and (entry["edge_word_offset"] + entry["edge_words"]
                                        > table["edge_row_words"]):
                raise Ambiguous("layer edge window beyond the edge row")
    return codes


def _graph_checks(memory, program, desc, index):
    """The first descriptor limit broken, as (code, detail), or None."""
    if not 1 <= desc["num_nodes"] <= 64:
        return lay.ERR_NODE_COUNT, desc["num_nodes"]
    if desc["num_edges"] > 1024:
        return lay.ERR_EDGE_COUNT, desc["num_edges"]
    if desc["num_slots"] > 32:
        return lay.ERR_SLOT_COUNT, desc["num_slots"]
    for name in ("rowptr_addr", "colidx_addr", "node_attr_addr", "edge_attr_addr"):
        if desc[name] & 63:
            return lay.ERR_GRAPH_ALIGN, desc[name] & 0xFFFFFFFF
    size = program.output_bytes(desc["num_nodes"])
    if size > program.job["output_stride"]:
        return lay.ERR_OUTPUT_SIZE, size
    return None


def _load_graph(memory, program, desc):
    """Graph load and the edge processor's checks, in the specified order."""
    table = program.table
    nodes = desc["num_nodes"]
    edge_count = desc["num_edges"]
    addr_mask = (1 << 48) - 1

    # Read faults on the graph's arrays
    spans = [
        (desc["rowptr_addr"] & addr_mask, 2 * (nodes + 1)),
        (desc["colidx_addr"] & addr_mask, 2 * edge_count),
        (desc["node_attr_addr"] & addr_mask, 32 * nodes if table["node_attr_count"] else 0),
        (desc["edge_attr_addr"] & addr_mask, 8 * edge_count if table["edge_attr_count"] else 0),
    ]
    for addr, length in spans:
        kind = memory.read_fault(addr, length)
        if kind == "withheld":
            raise GraphFault(lay.ERR_WATCHDOG, None, lay.SRC_ENGINE)
        if kind is not None:
            details = []
            for other, other_length in spans:
                if memory.read_fault(other, other_length) == kind:
                    details += memory.read_fault_details(other, other_length)
            raise _bus_fault(details, _bus_code(kind, lay.ERR_LOAD_SLVERR, lay.ERR_LOAD_DECERR),
                             None)
    for name, (addr, length) in zip(("colidx", "node_attr", "edge_attr"), spans[1:]):
        if length == 0 and memory.read_fault(addr, 64) is not None:
            raise Ambiguous(f"error on an empty {name} array")

    # Row pointer
    rowptr = memory.read_u16(spans[0][0], nodes + 1)
    if rowptr[0] != 0:
        raise GraphFault(lay.ERR_ROWPTR_START, 0)
    for node in range(1, nodes + 1):
        if rowptr[node] < rowptr[node - 1]:
            raise GraphFault(lay.ERR_ROWPTR_ORDER, None)
    if rowptr[nodes] != edge_count:
        raise GraphFault(lay.ERR_ROWPTR_END, None)

    # Column indices
    colidx = memory.read_u16(spans[1][0], edge_count)
    edges = []
    for node in range(nodes):
        previous = -1
        for edge in range(rowptr[node], rowptr[node + 1]):
            target = int(colidx[edge])
            out_of_range = target >= nodes
            out_of_order = target <= previous
            if out_of_range and out_of_order:
                raise Ambiguous("edge both out of range and out of order")
            if out_of_range:
                raise GraphFault(lay.ERR_COL_RANGE, int(edge))
            if out_of_order:
                raise GraphFault(lay.ERR_COL_ORDER, int(edge))
            previous = target
            edges.append((node, target, int(edge)))

    # Node attributes
    node_attr_count = table["node_attr_count"]
    node_codes = None
    if node_attr_count:
        node_codes = memory.read_u16(spans[2][0], 16 * nodes).reshape(nodes, 16)
        for node in range(nodes):
            for attr in range(node_attr_count):
                if node_codes[node, attr] >= table["node_tables"][attr][1]:
                    raise GraphFault(lay.ERR_NODE_CODE, node)

    # Edge attributes and slots
    edge_attr_count = table["edge_attr_count"]
    combinations = {}
    slot_of_edge = [0] * edge_count
    if edge_count:
        edge_codes = (memory.read_u16(spans[3][0], 4 * edge_count).reshape(edge_count, 4)
                      if edge_attr_count else np.zeros((edge_count, 4), dtype=np.int64))
        for edge in range(edge_count):
            key = tuple(int(code) for code in edge_codes[edge, :edge_attr_count])
            for attr, code in enumerate(key):
                if code >= table["edge_tables"][attr][1]:
                    raise GraphFault(lay.ERR_EDGE_CODE, edge)
            if key not in combinations:
                if len(combinations) >= desc["num_slots"]:
                    raise GraphFault(lay.ERR_SLOT_OVERFLOW, edge)
                combinations[key] = len(combinations)
        for position, (_, _, edge) in enumerate(edges):
            key = tuple(int(code) for code in edge_codes[edge, :edge_attr_count])
            slot_of_edge[position] = combinations[key]
    return edges, node_codes, combinations, slot_of_edge


def _table_reads(program, nodes, node_codes, combinations):
    """Every table row that the graph's lookups read, as (address, length)."""
    table = program.table
    reads = set()
    if table["node_attr_count"]:
        row_bytes = 64 * ceil_div(table["node_width"], 32)
        for group in table["groups"][:table["group_count"]]:
            for attr in group["attrs"][:group["count"]]:
                base = table["node_tables"][attr][0]
                for node in range(nodes):
                    reads.add((base + int(node_codes[node, attr]) * row_bytes, row_bytes))
    row_bytes = 64 * table["edge_row_words"]
    for key in combinations:
        for attr, code in enumerate(key):
            reads.add((table["edge_tables"][attr][0] + code * row_bytes, row_bytes))
    return sorted(reads)


def _fill_faults(memory, program, nodes, node_codes, combinations):
    """Fault of a graph any of whose table reads fails, with every detail it may log.

    Which failed lookup reaches the graph first depends on timing, so the detail may name
    any failed read of the graph, and waiters that merged into a fill log the same one.
    """
    kinds = set()
    details = []
    for addr, length in _table_reads(program, nodes, node_codes, combinations):
        kind = memory.read_fault(addr, length)
        if kind == "withheld":
            raise Ambiguous("withheld table read")
        if kind is not None:
            kinds.add(kind)
            details += memory.read_fault_details(addr, length)
    if len(kinds) > 1:
        raise Ambiguous("table reads of one graph fail with both error kinds")
    if kinds:
        code = _bus_code(kinds.pop(), lay.ERR_FILL_SLVERR, lay.ERR_FILL_DECERR)
        raise _bus_fault(details, code, lay.SRC_CACHE)


def _encode_nodes(memory, program, nodes, node_codes, run_flags):
    """Node encodings from table reads that succeed."""
    table = program.table
    width = table["node_width"]
    row_bytes = 64 * ceil_div(width, 32)
    encodings = np.zeros((nodes, MAX_FEATURES), dtype=np.int64)
    if not table["node_attr_count"]:
        return encodings
    total = np.zeros((nodes, width), dtype=np.int64)
    for group in table["groups"][:table["group_count"]]:
        for attr in group["attrs"][:group["count"]]:
            base = table["node_tables"][attr][0]
            for node in range(nodes):
                addr = base + int(node_codes[node, attr]) * row_bytes
                total[node] += memory.cached_i16(addr, width)
    values, flags = saturate(total)
    if np.any(flags):
        run_flags.append(True)
    encodings[:, :width] = values
    return encodings


def _slot_vectors(memory, program, combinations, run_flags):
    table = program.table
    header = program.header
    row_words = table["edge_row_words"]
    row_features = 32 * row_words
    vectors = np.zeros((max(len(combinations), 1), row_features), dtype=np.int64)
    for key, slot in combinations.items():
        total = np.zeros(row_features, dtype=np.int64)
        for attr, code in enumerate(key):
            addr = table["edge_tables"][attr][0] + code * 64 * row_words
            total += memory.cached_i16(addr, row_features)
        values, flags = saturate(total)
        windows = np.zeros(row_features, dtype=bool)
        for layer in range(header["num_layers"]):
            entry = header["layers"][layer]
            start = 32 * entry["edge_word_offset"]
            windows[start:start + 32 * entry["edge_words"]] = True
        if np.any(flags & windows):
            run_flags.append(True)
        elif np.any(flags):
            raise Ambiguous("edge sum saturates outside every layer's window")
        vectors[slot] = values
    per_layer = []
    for layer in range(header["num_layers"]):
        entry = header["layers"][layer]
        start = 32 * entry["edge_word_offset"]
        layer_vectors = np.zeros((vectors.shape[0], MAX_FEATURES * 2), dtype=np.int64)
        width = 32 * entry["edge_words"]
        layer_vectors[:, :width] = vectors[:, start:start + width]
        per_layer.append(layer_vectors)
    return per_layer


def run_graph(memory, program, desc):
    """Result of one valid-looking graph: (outcome code, detail, source, flag, words)."""
    nodes = desc["num_nodes"]
    flags = []
    edges, node_codes, combinations, slot_of_edge = _load_graph(memory, program, desc)
    _fill_faults(memory, program, nodes, node_codes, combinations)
    encodings = _encode_nodes(memory, program, nodes, node_codes, flags)
    slot_vectors = _slot_vectors(memory, program, combinations, flags)
    run = GraphRun(program.job, desc, nodes, edges, slot_vectors, slot_of_edge, encodings)
    run.flag = bool(flags)
    for index in range(len(program.passes)):
        run_pass(run, memory, program, index)

    # Output rows
    header = program.header
    out_width = header["out_width"]
    per_row = program.output_words_per_row()
    if header["out_kind"] == lay.OUT_NODE:
        rows = run.region(header["out_region"], out_width)[:, :32 * per_row].copy()
    else:
        if run.gvec is None:
            raise Ambiguous("graph-level output without a graph vector")
        rows = run.gvec[None, :32 * per_row].copy()
    rows[:, out_width:] = 0
    return rows, run.flag, run


def output_words(rows, slot_addr):
    words = {}
    per_row = rows.shape[1] // 32
    for row in range(rows.shape[0]):
        for word in range(per_row):
            values = rows[row, 32 * word:32 * word + 32].astype("<i2").tobytes()
            words[slot_addr + 64 * (row * per_row + word)] = values
    return words


class Block:
    """State that lasts across jobs: generation, epoch, and the model's memory."""

    def __init__(self, memory):
        self.memory = memory
        self.generation = 0
        self.epoch_changes = 0
        self.previous_key = None

    def reset(self):
        """Reset of the block: GENERATION and EPOCH read 0, and the cache is empty."""
        self.generation = 0
        self.epoch_changes = 0
        self.previous_key = None

    def run_job(self, desc_addr):
        memory = self.memory
        kind = memory.read_fault(desc_addr, 64)
        if kind is not None:
            if kind == "withheld":
                raise Ambiguous("withheld job descriptor")
            expect = _job_level(0, lay.ERR_JOB_BUS)
            return expect
        job = lay.decode_job(memory.read(desc_addr, 64))
        job_id = job["job_id"]
        addr_mask = (1 << 48) - 1
        addresses = [job[name] for name in ("program_addr", "table_cfg_addr", "graph_desc_addr",
                                            "output_base", "status_base", "weight_base")]
        if any(addr & 63 for addr in addresses) or job["output_stride"] % 64:
            return _job_level(job_id, lay.ERR_JOB_ALIGN)
        for name in ("program_addr", "table_cfg_addr", "graph_desc_addr", "output_base",
                     "status_base", "weight_base"):
            job[name] &= addr_mask

        # Program and table configuration
        codes = set()
        header_fault = memory.read_fault(job["program_addr"], 64)
        header = passes = None
        if header_fault is None:
            header = lay.decode_header(memory.read(job["program_addr"], 64))
            count = header["num_passes"]
            if 1 <= count <= 31:
                if memory.read_fault(job["program_addr"] + 64, 64 * count) is not None:
                    codes.add(lay.ERR_PROGRAM_BUS)
                else:
                    passes = [lay.decode_pass(memory.read(job["program_addr"] + 64 * (i + 1), 64))
                              for i in range(count)]
        else:
            codes.add(lay.ERR_PROGRAM_BUS)
        table = None
        if memory.read_fault(job["table_cfg_addr"], 256) is not None:
            codes.add(lay.ERR_TABLE_BUS)
        else:
            table = lay.decode_table_cfg(memory.read(job["table_cfg_addr"], 256))
        if header is not None and table is not None:
            codes |= _check_program(header, passes, table)
        if len(codes) > 1:
            raise Ambiguous(f"several job-level errors: {sorted(codes)}")
        if codes:
            return _job_level(job_id, codes.pop())

        # Generation and epoch of a started job
        key = (job["generation"], memory.read(job["table_cfg_addr"], 256))
        expect = JobExpect(job_id=job_id, code=lay.ERR_NONE, started=True,
                           generation=job["generation"])
        if self.previous_key is None or key != self.previous_key:
            self.epoch_changes += 1
        self.previous_key = key
        self.generation = job["generation"]

        program = Program(job, header, passes, table)
        weight_fault = None
        for layer in range(header["num_layers"]):
            entry = header["layers"][layer]
            kind = memory.read_fault(program.image_base(layer), lay.TILE_BYTES * entry["image_tiles"])
            if kind == "withheld":
                raise Ambiguous("withheld layer image")
            if kind is not None:
                weight_fault = kind
        if weight_fault is not None:
            expect.code = lay.ERR_WEIGHT_BUS

        # Graph descriptor faults reach every graph of the failed burst
        desc_faults = []
        for index in range(job["graph_count"]):
            kind = memory.read_fault(job["graph_desc_addr"] + 64 * index, 64)
            if kind == "withheld":
                raise Ambiguous("withheld graph descriptor")
            if kind is not None:
                desc_faults.append(index)

        results = _run_graphs(memory, program, job, desc_faults)
        for index in range(job["graph_count"]):
            graph_expect = self._graph(memory, program, job, index, desc_faults,
                                       weight_fault is not None, expect, results.get(index))

            # List a neighbour's optional DESC_BUS after its own outcome
            outcomes = graph_expect.outcomes
            if (index not in desc_faults and len(outcomes) > 1
                    and outcomes[0].code == lay.ERR_DESC_BUS):
                outcomes.append(outcomes.pop(0))
            expect.graphs.append(graph_expect)
        return expect

    def _graph(self, memory, program, job, index, desc_faults, weight_fault, expect,
               result=None):
        status_addr = job["status_base"] + 16 * index
        slot_addr = job["output_base"] + index * job["output_stride"]
        desc_addr = job["graph_desc_addr"] + 64 * index
        graph_expect = GraphExpect(index=index, status_addr=status_addr, outcomes=[],
                                   desc_addr=desc_addr)
        outcomes = graph_expect.outcomes

        def fault(code, detail=None, sources=(lay.SRC_COMMAND,), required=True,
                  alternatives=()):
            outcomes.append(Outcome(code=code))
            expect.log.append(LogExpect(graph=index, code=code, sources=sources, detail=detail,
                                        required=required, alternatives=alternatives))

        # A failed layer image records the graph unless its own record came first. The
        # graph's own fault can still reach the error log.
        def weight_alternative():
            if weight_fault:
                for entry in expect.log:
                    if entry.graph == index and not entry.extra:
                        entry.required = False
                outcomes.append(Outcome(code=lay.ERR_WEIGHT_BUS))
                expect.log.append(LogExpect(graph=index, code=lay.ERR_WEIGHT_BUS,
                                            sources=ALL_SOURCES, required=False))

        if index in desc_faults:
            fault(lay.ERR_DESC_BUS)
            weight_alternative()
            return graph_expect
        burst_neighbour = any(abs(index - bad) < 16 and
                              (desc_addr >> 12) == ((job["graph_desc_addr"] + 64 * bad) >> 12)
                              for bad in desc_faults)
        if burst_neighbour:
            fault(lay.ERR_DESC_BUS, required=False)

        desc = lay.decode_graph(memory.read(desc_addr, 64))
        broken = _graph_checks(memory, program, desc, index)
        if broken is not None:
            fault(*broken)
            weight_alternative()
            return graph_expect
        try:
            if result is None:
                rows, flag, _ = run_graph(memory, program, desc)
            else:
                rows, flag = _replay(result)
        except GraphFault as error:
            sources = (error.source,) if error.source is not None else LOAD_SOURCES
            if error.code == lay.ERR_WATCHDOG:
                sources = ALL_SOURCES
            fault(error.code, error.detail, sources, alternatives=error.alternatives)
            weight_alternative()
            return graph_expect

        # Output and its write faults
        words = output_words(rows, slot_addr)
        graph_expect.words = words
        graph_expect.out_low = slot_addr
        graph_expect.out_high = slot_addr + program.output_bytes(desc["num_nodes"])
        kinds = memory.write_fault_kinds(slot_addr, graph_expect.out_high - slot_addr)
        for kind in kinds:
            code = _bus_code(kind, lay.ERR_WRITE_SLVERR, lay.ERR_WRITE_DECERR)
            expect.log.append(LogExpect(graph=index, code=code, sources=WRITE_SOURCES,
                                        detail=FIRST_FAILED_WRITE))
            outcomes.append(Outcome(code=code, writes=True))
        if not kinds:
            outcomes.append(Outcome(code=lay.ERR_NONE, flag=flag, writes=True))
        weight_alternative()
        kind = memory.write_fault(status_addr, 16)
        if kind is not None:
            expect.log.append(LogExpect(graph=index, sources=(lay.SRC_COMMAND,), extra=True,
                                        code=_bus_code(kind, lay.ERR_WRITE_SLVERR,
                                                       lay.ERR_WRITE_DECERR)))
        return graph_expect


# Parallel graph runs

# A job of at least this many graphs is modelled in worker processes, one graph at a time,
# which is exact because no graph's result depends on another graph
PARALLEL_GRAPHS = 64

# Memory, program and job of the job being modelled, inherited by forked workers
_worker_job = None


def _worker_count():
    setting = os.environ.get("PGN_MODEL_WORKERS")
    if setting:
        return max(int(setting), 1)
    return len(os.sched_getaffinity(0))


def _graph_worker(index):
    memory, program, job, desc_faults = _worker_job
    if index in desc_faults:
        return index, None
    try:
        desc = lay.decode_graph(memory.read(job["graph_desc_addr"] + 64 * index, 64))
        if _graph_checks(memory, program, desc, index) is not None:
            return index, None
        rows, flag, _ = run_graph(memory, program, desc)
    except GraphFault as error:
        return index, ("fault", error.code, error.detail, error.source, error.alternatives)
    except Ambiguous as error:
        return index, ("ambiguous", str(error))
    except Exception:  # noqa: BLE001
        # Left to the parent, which runs the graph again and raises the error itself
        return index, None
    return index, ("done", rows, flag)


def _run_graphs(memory, program, job, desc_faults):
    """Results of run_graph for a large job, by graph index, from worker processes."""
    global _worker_job
    count = job["graph_count"]
    workers = min(_worker_count(), count)
    if count < PARALLEL_GRAPHS or workers < 2:
        return {}

    # A caller that wraps run_pass to trace layers sees only what runs in its own process
    if run_pass is not _RUN_PASS:
        return {}
    _worker_job = (memory, program, job, set(desc_faults))
    try:
        with multiprocessing.get_context("fork").Pool(workers) as pool:
            results = dict(pool.imap_unordered(_graph_worker, range(count), chunksize=8))
    finally:
        _worker_job = None
    return {index: result for index, result in results.items() if result is not None}


_RUN_PASS = run_pass


def _replay(result):
    """The outcome of run_graph from a worker's result."""
    if result[0] == "fault":
        raise GraphFault(result[1], result[2], result[3], result[4])
    if result[0] == "ambiguous":
        raise Ambiguous(result[1])
    return result[1], result[2]


ALL_SOURCES = (lay.SRC_COMMAND, lay.SRC_EDGE, lay.SRC_MEMORY, lay.SRC_CACHE, lay.SRC_ENGINE)
LOAD_SOURCES = (lay.SRC_EDGE, lay.SRC_MEMORY)
WRITE_SOURCES = (lay.SRC_MEMORY, lay.SRC_ENGINE)
