"""PNA program, its parameters, and the float64 PNA layer.

The layer is equation 12 of the appendix of "GN-Drive: Accelerating GNN Inference for
Graph Prediction over Numerous Small Graphs",

    m_uv = W_d h_v + W_s h_u + e_uv,
    z_v = U_x h_v + sum over a, s of U_as s(d_v) agg_a(m_uv over u),
    h_v' = ReLU(U_mix z_v + b),

with the aggregators mean, standard deviation, maximum and minimum, the scalers
identity, amplification log(d + 1) / delta and attenuation delta / log(d + 1) with d
clamped to at least 1, and every aggregate 0 on a node without incoming edges.

A pass can add an aggregate to one node-wise region, and no operand reads a second one,
so the posttransformation is drawn as U_mix [diag(u) W_d, diag(c_a,s) ...]. The
destination projection then enters after aggregation, which is exact: mean, maximum and
minimum commute with adding a vector of the destination, and the standard deviation
ignores it.
"""

from dataclasses import dataclass

import numpy as np

import pgn_asm as asm
import pgn_gcn as gcn
from pgn_bounded import Bounded, gemm, reciprocal, relu, square_root
from pgn_layout import ceil_div

FEATURE_BITS = 8
COEFF_BITS = 12
WIDTH = 80
LAYERS = 4
WORDS_PER_LAYER = 3
EDGE_ROW_WORDS = WORDS_PER_LAYER * LAYERS
STD_SHIFT = 6
LN2_Q11 = 1420
AGGREGATORS = ("mean", "max", "min", "std")
SHIFT_EQUIVARIANT = ("mean", "max", "min")

# Regions: the layer input, then two regions that take turns
REGION_INPUT = 0
REGION_A = 1
REGION_B = 2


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

    # Edge projections folded into the rows, one window of three words per layer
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
        for name in ("w_dst", "w_src", "u_mix"):
            params[f"{name}{layer}"] = _quantize(rng.normal(0.0, gain, size=(WIDTH, WIDTH)),
                                                 cfg.weight_bits)
        params[f"bias{layer}"] = _quantize(rng.normal(0.0, 0.1, size=WIDTH), FEATURE_BITS)
        params[f"u{layer}"] = _quantize(rng.normal(0.0, 0.5, size=WIDTH), COEFF_BITS)
        for aggregator in AGGREGATORS:
            params[f"coeff_{aggregator}{layer}"] = _quantize(
                rng.normal(0.0, [0.3, 0.2, 0.2], size=(WIDTH, 3)).T, COEFF_BITS)
    return params


def destination_coefficients(params, layer):
    """Identity, amplification and attenuation coefficients of the destination term."""
    return sum(params[f"coeff_{aggregator}{layer}"] for aggregator in SHIFT_EQUIVARIANT)


# Weight images


def images(rng, cfg, params):
    layers = []
    ones = np.ones(WIDTH, dtype=np.int64)
    for layer in range(cfg.layers):
        data = bytearray()
        entry = {}
        if layer == 0:
            entry["scalers"] = len(data) // 1024
            data += gcn.const_tile(rng, [ones, np.full(WIDTH, cfg.inverse_delta_int),
                                         np.full(WIDTH, LN2_Q11), np.full(WIDTH, cfg.delta_int)],
                                   WIDTH)
        for name in ("w_dst", "w_src", "u_mix"):
            entry[name] = len(data) // 1024
            data += gcn.gemm_tiles(rng, params[f"{name}{layer}"])
        destination = destination_coefficients(params, layer)
        entry["destination"] = len(data) // 1024
        data += gcn.const_tile(rng, [destination[0], destination[1], destination[2],
                                     params[f"u{layer}"]], WIDTH)
        for aggregator in AGGREGATORS:
            coeff = params[f"coeff_{aggregator}{layer}"]
            entry[aggregator] = len(data) // 1024
            data += gcn.const_tile(rng, [coeff[0], coeff[1], coeff[2]], WIDTH)
        entry["bias"] = len(data) // 1024
        data += gcn.const_tile(rng, [params[f"bias{layer}"]], WIDTH)
        entry["data"] = bytes(data)
        layers.append(entry)
    return layers


# Program

# Scalar values from layer 0 on: s0 amplification (Q.12), s1 attenuation (Q.13), s2 one
# (Q.14) when the node has incoming edges, s3 the degree
SCALER_UPDATE = """\
    upd ADD T1, DSC, ZERO, 3
    upd MIN T1, T1, C0
    upd SHL T1, T1, 14
    upd ADD T2, DSC, ZERO, 2
    upd MAX T3, T2, C2
    upd RECIP T3, T3
    upd MUL T3, T3, C3, 10
    upd MUL T3, T3, T1, 14
    upd MUL T2, T2, C1, 13
    upd SCW T0, T2, ZERO, 0
    upd SCW T0, T3, ZERO, 1
    upd SCW T0, T1, ZERO, 2
"""

DESTINATION_UPDATE = """\
    upd MUL T1, C1, DSC, 12
    upd MUL T2, C2, DSC, 13
    upd ADD T1, T1, T2
    upd MUL T2, C0, DSC, 14
    upd ADD T1, T1, T2
    upd ADD T1, T1, C3
    upd MUL T0, DST, T1, 12
"""

AGGREGATE_UPDATE = """\
    msg ADD T0, SRC, EDGE
    upd MUL T1, C1, DSC, 12
    upd MUL T2, C2, DSC, 13
    upd ADD T1, T1, T2
    upd ADD T1, T1, C0
    upd MUL T1, AGG, T1, {shift}
    upd ADD T0, DST, T1
"""


def program_text(cfg, layer_images, offsets):
    """Four PNA layers of seven passes, after one pass that writes the degree scalers."""
    text = f"program regions=3 wpn=3 out_kind=node out_region={REGION_INPUT} " \
        f"out_width={WIDTH}\n"
    shift = cfg.weight_bits
    for layer, image in enumerate(layer_images):
        tiles = ceil_div(len(image["data"]), 1024)
        text += f"layer image_offset={offsets[layer]} image_tiles={tiles} " \
            f"edge_word_offset={WORDS_PER_LAYER * layer} edge_words={WORDS_PER_LAYER}\n"
        common = f"in_width={WIDTH} out_width={WIDTH}"
        if layer == 0:
            text += f"pass {common} const={image['scalers']} dst={REGION_INPUT} out={REGION_A}\n"
            text += SCALER_UPDATE

        # Destination projection, scaled into the running sum
        text += f"pass gemm gemm_in={REGION_INPUT} gemm_out={REGION_A} tile={image['w_dst']} " \
            f"shift={shift} const={image['destination']} {common} dst={REGION_A} " \
            f"out={REGION_B}\n"
        text += DESTINATION_UPDATE

        # Source projection in a pass of its own, because the first routed pass writes the
        # layer input and a pass may not write the region that its own GEMM stage reads
        text += f"pass gemm gemm_in={REGION_INPUT} gemm_out={REGION_A} tile={image['w_src']} " \
            f"shift={shift} {common}\n"

        # One routed pass per aggregator
        regions = [(REGION_B, REGION_INPUT), (REGION_INPUT, REGION_B), (REGION_B, REGION_INPUT),
                   (REGION_INPUT, REGION_B)]
        for index, aggregator in enumerate(AGGREGATORS):
            dst, out = regions[index]
            extra = f" agg_shift={STD_SHIFT}" if aggregator == "std" else ""
            text += f"pass route gemm_out={REGION_A} const={image[aggregator]} {common} src={REGION_A} " \
                f"dst={dst} out={out} edge_chunk=0 agg={aggregator}{extra}\n"
            update_shift = COEFF_BITS + (STD_SHIFT - 2 if aggregator == "std" else 0)
            text += AGGREGATE_UPDATE.format(shift=update_shift)

        # Update transformation, bias and ReLU
        text += f"pass gemm gemm_in={REGION_B} gemm_out={REGION_A} tile={image['u_mix']} " \
            f"shift={shift} const={image['bias']} {common} dst={REGION_A} out={REGION_INPUT}\n"
        text += "    upd ADD T0, DST, C0\n    upd RELU T0, T0\n"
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
    coeff = float(1 << COEFF_BITS)
    w_dst = params[f"w_dst{layer}"] / weight
    messages = (h @ w_dst.T)[targets] + (h @ (params[f"w_src{layer}"] / weight).T)[sources] + \
        edge_vectors(graph, params, layer)
    u_x = (params[f"u{layer}"] / coeff)[:, None] * w_dst
    z = h @ u_x.T
    scalers = _scalers(degree, cfg)
    for aggregator in AGGREGATORS:
        aggregate = _aggregate(messages, targets, graph.nodes, aggregator)
        for index, scale in enumerate(scalers):
            z += aggregate * scale[:, None] * (params[f"coeff_{aggregator}{layer}"][index] / coeff)
    out = z @ (params[f"u_mix{layer}"] / weight).T + params[f"bias{layer}"] / 256.0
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
    return square_root(variance, 2 * FEATURE_BITS - STD_SHIFT + 2)


def layer_bounded(graph, params, cfg, layer, h):
    """One PNA layer with the bound of the program's result, carried pass by pass."""
    nodes = graph.nodes
    sources, targets = _edges(graph)
    degree = np.bincount(targets, minlength=nodes).astype(np.float64)
    has_edges = (degree > 0).astype(np.float64)[:, None]
    inverse_degree = Bounded(1.0 / np.maximum(degree, 1.0), 2.0 ** -15)[:, None]
    weight = float(1 << cfg.weight_bits)
    coeff = float(1 << COEFF_BITS)

    # Scaler values written in layer 0 (amplification and attenuation zero without edges)
    logs = Bounded(np.log(degree + 1.0), np.where(degree > 0, 2.0 ** -12, 0.0))
    amplification = (logs * Bounded(1.0 / cfg.delta, 2.0 ** -15)).rounded(12)
    inverse_log = reciprocal(Bounded(np.log(np.maximum(degree, 1.0) + 1.0), 2.0 ** -12), 11)
    attenuation = (inverse_log * Bounded(cfg.delta, 2.0 ** -13)).rounded(13)
    attenuation = Bounded(attenuation.value * has_edges[:, 0], attenuation.bound * has_edges[:, 0])

    def kappa(coefficients, with_identity):
        c0, c1, c2 = (coefficients[index] / coeff for index in range(3))
        amp = (amplification[:, None] * c1[None, :]).rounded(12)
        att = (attenuation[:, None] * c2[None, :]).rounded(12)
        identity = c0[None, :] * (has_edges if with_identity else 1.0)
        return amp + att + identity

    # Destination term
    w_dst = params[f"w_dst{layer}"] / weight
    projected = gemm(w_dst, h).rounded(FEATURE_BITS)
    destination = kappa(destination_coefficients(params, layer), True) + \
        (params[f"u{layer}"] / coeff)[None, :]
    running = (projected * destination).rounded(FEATURE_BITS)

    # Messages without the destination term, and the four aggregators
    source = gemm(params[f"w_src{layer}"] / weight, h).rounded(FEATURE_BITS)
    messages = source[sources] + edge_vectors(graph, params, layer)
    for aggregator in AGGREGATORS:
        aggregate = _bounded_aggregate(messages, targets, nodes, aggregator, inverse_degree)
        running = running + (aggregate * kappa(params[f"coeff_{aggregator}{layer}"], False)
                             ).rounded(FEATURE_BITS)

    out = gemm(params[f"u_mix{layer}"] / weight, running).rounded(FEATURE_BITS)
    return relu(out + params[f"bias{layer}"] / 256.0)
