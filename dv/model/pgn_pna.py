"""PNA program, its parameters, and the float64 PNA layer.

The layer is equation 12 of the appendix of "GN-Drive: Accelerating GNN Inference for
Graph Prediction over Numerous Small Graphs",

    m_uv = W_d h_v + W_s h_u + e_uv,
    h_v' = ReLU(U [h_v, s(d_v) agg_a(m_uv over u) for every a and s] + b),

with the aggregators mean, maximum, minimum and standard deviation, the scalers identity,
amplification log(d + 1) / delta and attenuation delta / log(d + 1) with d clamped to at
least 1, and every aggregate 0 on a node without incoming edges. U is a dense matrix over
the node's features and its twelve scaled aggregates, drawn in full at random. The
program splits it into thirteen K-pieces of one region each, and each piece is a GEMM
pass that accumulates into one region, so the sum is rounded once per piece.
"""

from dataclasses import dataclass

import numpy as np

import pgn_asm as asm
import pgn_gcn as gcn
from pgn_bounded import Bounded, gemm, reciprocal, relu, square_root
from pgn_layout import ceil_div

FEATURE_BITS = 8
WIDTH = 64
LAYERS = 2
WORDS_PER_LAYER = 2
EDGE_ROW_WORDS = WORDS_PER_LAYER * LAYERS
LN2_Q11 = 1420
AGGREGATORS = ("mean", "max", "min", "std")
SCALERS = ("identity", "amplification", "attenuation")
PIECES = 1 + len(AGGREGATORS) * len(SCALERS)

# The variance is kept in Q.10, so the standard deviation comes out of SQRT in Q.12
STD_SHIFT = 6
STD_BITS = (2 * FEATURE_BITS - STD_SHIFT) // 2 + 7

# Regions of the layer input, the projections, the running sum of U and the scaled
# aggregates. The layer's output goes to the spare region, which is the next layer's input.
REGION_INPUT = (0, 4)
REGION_SOURCE = 1
REGION_DEST = 2
REGION_SUM = 3
REGION_SCALED = 5


@dataclass
class PnaConfig:
    layers: int = LAYERS
    weight_bits: int = 12
    delta: float = 1.25
    weight_gain: float = 1.0

    @property
    def node_width(self):
        return WIDTH

    @property
    def inverse_delta_int(self):
        return int(round((1 << 14) / self.delta))

    @property
    def delta_int(self):
        return int(round(self.delta * (1 << 12)))

    @property
    def out_region(self):
        return REGION_INPUT[self.layers % 2]


def random_config(rng, **overrides):
    cfg = PnaConfig(weight_bits=int(rng.choice([11, 12, 13])),
                    delta=float(rng.uniform(1.0, 1.6)))
    for key, value in overrides.items():
        setattr(cfg, key, value)
    return cfg


def _quantize(values, bits):
    return np.clip(np.rint(values * (1 << bits)), -32767, 32767).astype(np.int64)


def make_params(rng, cfg):
    params = {
        "node_tables": [_quantize(rng.normal(0.0, 0.3, size=(vocab, WIDTH)), FEATURE_BITS)
                        for vocab in gcn.NODE_VOCABS],
    }

    # One window of two words per layer
    edge_tables = []
    for vocab in gcn.EDGE_VOCABS:
        table = np.zeros((vocab, 32 * EDGE_ROW_WORDS), dtype=np.int64)
        for layer in range(LAYERS):
            start = 32 * WORDS_PER_LAYER * layer
            table[:, start:start + WIDTH] = _quantize(rng.normal(0.0, 0.2, size=(vocab, WIDTH)),
                                                      FEATURE_BITS)
        edge_tables.append(table)
    params["edge_tables"] = edge_tables

    gain = cfg.weight_gain / np.sqrt(WIDTH)
    for layer in range(LAYERS):
        for name in ("w_dst", "w_src"):
            params[f"{name}{layer}"] = _quantize(rng.normal(0.0, gain, size=(WIDTH, WIDTH)),
                                                 cfg.weight_bits)
        params[f"update{layer}"] = _quantize(
            rng.normal(0.0, cfg.weight_gain / np.sqrt(PIECES * WIDTH),
                       size=(WIDTH, PIECES * WIDTH)), cfg.weight_bits)
        params[f"bias{layer}"] = _quantize(rng.normal(0.0, 0.1, size=WIDTH), FEATURE_BITS)
    return params


def piece_names():
    """The K-pieces of U in the program's order."""
    return ["features"] + [f"{aggregator} {scaler}" for aggregator in AGGREGATORS
                           for scaler in SCALERS]


def piece(params, layer, index):
    return params[f"update{layer}"][:, WIDTH * index:WIDTH * (index + 1)]


# Weight images


def images(rng, cfg, params):
    layers = []
    for layer in range(cfg.layers):
        data = bytearray()
        entry = {}
        for name in ("w_dst", "w_src"):
            entry[name] = len(data) // 1024
            data += gcn.gemm_tiles(rng, params[f"{name}{layer}"])
        entry["pieces"] = []
        for index in range(PIECES):
            entry["pieces"].append(len(data) // 1024)
            data += gcn.gemm_tiles(rng, piece(params, layer, index))
        entry["const"] = len(data) // 1024
        data += gcn.const_tile(rng, [params[f"bias{layer}"], np.full(WIDTH, cfg.inverse_delta_int),
                                     np.full(WIDTH, LN2_Q11), np.full(WIDTH, cfg.delta_int)],
                               WIDTH)
        entry["data"] = bytes(data)
        layers.append(entry)
    return layers


# Program

# Amplification in s0 (Q.12) and attenuation in s1 (Q.13), written in layer 0. A node
# without incoming edges gets zero aggregates, so neither needs a mask for it.
SCALER_UPDATE = """\
    upd ADD T2, DSC, ZERO, 2
    upd MAX T3, T2, C2
    upd RECIP T3, T3
    upd MUL T3, T3, C3, 10
    upd MUL T2, T2, C1, 13
    upd SCW T1, T2, ZERO, 0
    upd SCW T1, T3, ZERO, 1
"""

MESSAGE = """\
    msg ADD T0, SRC, DST
    msg ADD T0, T0, EDGE
"""


def program_text(cfg, layer_images, offsets):
    """PNA layers of fifteen passes: the projections and thirteen K-pieces of U.

    Each aggregator's routed pass writes its aggregate, the next two passes accumulate
    the identity and amplification pieces while their updates scale the aggregate by the
    next scaler, and the attenuation piece rides on the next aggregator's routed pass.
    """
    text = f"program regions=6 wpn=2 out_kind=node out_region={cfg.out_region} " \
        f"out_width={WIDTH}\n"
    for layer, image in enumerate(layer_images[:cfg.layers]):
        tiles = ceil_div(len(image["data"]), 1024)
        text += f"layer image_offset={offsets[layer]} image_tiles={tiles} " \
            f"edge_word_offset={WORDS_PER_LAYER * layer} edge_words={WORDS_PER_LAYER}\n"
        source = REGION_INPUT[layer % 2]
        spare = REGION_INPUT[(layer + 1) % 2]
        pieces = image["pieces"]
        common = f"in_width={WIDTH} out_width={WIDTH} const={image['const']}"
        shift = cfg.weight_bits

        # Node features piece in place, with the bias and in layer 0 the scalers
        text += f"pass gemm gemm_in={source} gemm_out={REGION_SUM} tile={pieces[0]} " \
            f"shift={shift} {common} dst={REGION_SUM} out={REGION_SUM}\n"
        if layer == 0:
            text += SCALER_UPDATE
        text += "    upd ADD T0, DST, C0\n"

        # Source projection, then the destination projection under the first routed stage
        text += f"pass gemm gemm_in={source} gemm_out={REGION_SOURCE} tile={image['w_src']} " \
            f"shift={shift} {common}\n"
        gemm = f"gemm gemm_in={source} gemm_out={REGION_DEST} tile={image['w_dst']} " \
            f"shift={shift}"
        for index, aggregator in enumerate(AGGREGATORS):
            agg_bits = STD_BITS if aggregator == "std" else FEATURE_BITS
            agg_shift = f" agg_shift={STD_SHIFT}" if aggregator == "std" else ""
            text += f"pass {gemm} route {common} src={REGION_SOURCE} dst={REGION_DEST} " \
                f"out={spare} edge_chunk=0 agg={aggregator}{agg_shift}\n"
            text += MESSAGE
            first = 1 + 3 * index
            piece_shift = shift + agg_bits - FEATURE_BITS
            text += f"pass gemm acc gemm_in={spare} gemm_out={REGION_SUM} tile={pieces[first]} " \
                f"shift={piece_shift} {common} dst={spare} out={REGION_SCALED}\n"
            text += "    upd MUL T0, DST, DSC, 12\n"
            text += f"pass gemm acc gemm_in={REGION_SCALED} gemm_out={REGION_SUM} " \
                f"tile={pieces[first + 1]} shift={piece_shift} {common} dst={spare} " \
                f"out={source}\n"
            text += "    upd MUL T0, DST, DSC, 13\n"
            gemm = f"gemm acc gemm_in={source} gemm_out={REGION_SUM} tile={pieces[first + 2]} " \
                f"shift={piece_shift}"

        # Last piece, then ReLU into the spare region
        text += f"pass {gemm} {common} dst={REGION_SUM} out={spare}\n"
        text += "    upd RELU T0, DST\n"
    return text


def place(case, rng, cfg, params):
    """Tables, weights and program of a PNA model in a case's memory."""
    table_addr, _, _ = case.tables(params["node_tables"], params["edge_tables"], WIDTH,
                                   EDGE_ROW_WORDS, gcn.NODE_GROUPS)
    layer_images = images(rng, cfg, params)
    weight_base, offsets = case.weights(layer_images)
    text = program_text(cfg, layer_images, offsets)
    program, _ = asm.assemble(text)
    return {"table_addr": table_addr, "weight_base": weight_base,
            "program_addr": case.program(program), "stride": 64 * 64 * ceil_div(WIDTH, 32),
            "text": text, "width": WIDTH, "params": params, "cfg": cfg}


# Float64 layer


def encodings(graph, params, cfg):
    values = np.zeros((graph.nodes, WIDTH))
    for attr, table in enumerate(params["node_tables"]):
        values += table[graph.node_codes[:graph.nodes, attr]]
    return values / float(1 << FEATURE_BITS)


def _edges(graph):
    pairs = np.array(graph.edge_list(), dtype=np.int64).reshape(-1, 2)
    return pairs[:, 0], pairs[:, 1]


def edge_vectors(graph, params, layer):
    start = 32 * WORDS_PER_LAYER * layer
    vectors = np.zeros((graph.edges, WIDTH))
    for attr, table in enumerate(params["edge_tables"]):
        vectors += table[graph.edge_codes[:graph.edges, attr], start:start + WIDTH]
    return vectors / float(1 << FEATURE_BITS)


def _aggregate(values, targets, nodes, aggregator):
    out = np.zeros((nodes, values.shape[1]))
    for v in range(nodes):
        rows = values[targets == v]
        if not len(rows):
            continue
        if aggregator == "mean":
            out[v] = rows.mean(axis=0)
        elif aggregator == "max":
            out[v] = rows.max(axis=0)
        elif aggregator == "min":
            out[v] = rows.min(axis=0)
        else:
            out[v] = np.sqrt(np.maximum((rows * rows).mean(axis=0) - rows.mean(axis=0) ** 2, 0))
    return out


def _scalers(degree, cfg):
    logs = np.log(np.maximum(degree, 1.0) + 1.0)
    return [np.ones_like(logs), logs / cfg.delta, cfg.delta / logs]


def layer_value(graph, params, cfg, layer, h):
    """One PNA layer in float64 as the appendix writes it."""
    sources, targets = _edges(graph)
    degree = np.bincount(targets, minlength=graph.nodes).astype(np.float64)
    weight = float(1 << cfg.weight_bits)
    messages = (h @ (params[f"w_dst{layer}"] / weight).T)[targets] + \
        (h @ (params[f"w_src{layer}"] / weight).T)[sources] + edge_vectors(graph, params, layer)
    inputs = [h]
    scalers = _scalers(degree, cfg)
    for aggregator in AGGREGATORS:
        aggregate = _aggregate(messages, targets, graph.nodes, aggregator)
        inputs += [aggregate * scale[:, None] for scale in scalers]
    out = np.concatenate(inputs, axis=1) @ (params[f"update{layer}"] / weight).T + \
        params[f"bias{layer}"] / float(1 << FEATURE_BITS)
    return np.maximum(out, 0.0)


def forward(graph, params, cfg):
    h = encodings(graph, params, cfg)
    for layer in range(cfg.layers):
        h = layer_value(graph, params, cfg, layer, h)
    return h


def _bounded_aggregate(values, targets, nodes, aggregator, inverse_degree):
    """An aggregator of the gather unit on Bounded messages, as the specification computes it."""
    if aggregator in ("max", "min"):
        value = _aggregate(values.value, targets, nodes, aggregator)
        bound = np.zeros_like(value)
        for v in range(nodes):
            into = targets == v
            if np.any(into):
                bound[v] = values.bound[into].max(axis=0)
        return Bounded(value, bound)
    total = Bounded(np.zeros((nodes, WIDTH)), np.zeros((nodes, WIDTH)))
    np.add.at(total.value, targets, values.value)
    np.add.at(total.bound, targets, values.bound)
    mean = (total * inverse_degree).rounded(FEATURE_BITS)
    if aggregator == "mean":
        return mean
    squares = values * values
    total_squares = Bounded(np.zeros((nodes, WIDTH)), np.zeros((nodes, WIDTH)))
    np.add.at(total_squares.value, targets, squares.value)
    np.add.at(total_squares.bound, targets, squares.bound)
    mean_square = (total_squares * inverse_degree).rounded(2 * FEATURE_BITS)
    variance = (mean_square - mean * mean).rounded(2 * FEATURE_BITS - STD_SHIFT)
    return square_root(variance, STD_BITS)


def layer_bounded(graph, params, cfg, layer, h):
    """One PNA layer with the bound of the program's result, carried pass by pass."""
    nodes = graph.nodes
    sources, targets = _edges(graph)
    degree = np.bincount(targets, minlength=nodes).astype(np.float64)
    inverse_degree = Bounded(1.0 / np.maximum(degree, 1.0), 2.0 ** -15)[:, None]
    weight = float(1 << cfg.weight_bits)

    # Scaler values written in layer 0, whose value without edges meets only zero aggregates
    logs = Bounded(np.log(degree + 1.0), np.where(degree > 0, 2.0 ** -12, 0.0))
    amplification = (logs * Bounded(1.0 / cfg.delta, 2.0 ** -15)).rounded(12)
    inverse_log = reciprocal(Bounded(np.log(np.maximum(degree, 1.0) + 1.0), 2.0 ** -12), 11)
    attenuation = (inverse_log * Bounded(cfg.delta, 2.0 ** -13)).rounded(13)

    # Node features piece and the bias
    running = gemm(piece(params, layer, 0) / weight, h).rounded(FEATURE_BITS) + \
        params[f"bias{layer}"] / float(1 << FEATURE_BITS)

    # Messages and the scaled aggregates, one K-piece each, rounded once per piece
    source = gemm(params[f"w_src{layer}"] / weight, h).rounded(FEATURE_BITS)
    destination = gemm(params[f"w_dst{layer}"] / weight, h).rounded(FEATURE_BITS)
    messages = source[sources] + destination[targets] + edge_vectors(graph, params, layer)
    index = 1
    for aggregator in AGGREGATORS:
        aggregate = _bounded_aggregate(messages, targets, nodes, aggregator, inverse_degree)
        bits = STD_BITS if aggregator == "std" else FEATURE_BITS
        scaled = [aggregate, (aggregate * amplification[:, None]).rounded(bits),
                  (aggregate * attenuation[:, None]).rounded(bits)]
        for inputs in scaled:
            running = (running + gemm(piece(params, layer, index) / weight, inputs)
                       ).rounded(FEATURE_BITS)
            index += 1
    return relu(running)
