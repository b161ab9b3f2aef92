"""GCN program, its parameters, and the float64 layer of the reference paper.

The layer is equation 4 of the appendix of "GN-Drive: Accelerating GNN Inference for
Graph Prediction over Numerous Small Graphs",

    h_v' = ReLU(W h_v + e_root) / d_v + sum_u ReLU(W h_u + e_uv) / sqrt(d_u d_v),

followed by a batch-norm affine and ReLU, with d the in-degree clamped to at least 1.
"""

from dataclasses import dataclass

import numpy as np

import pgn_fixed as fx
from pgn_layout import ceil_div

# Q formats: fraction bits of features, weights and batch-norm scales
FEATURE_BITS = 8
WEIGHT_BITS = 12
SCALE_BITS = 12
SCALAR_BITS = 14

NODE_VOCABS = (119, 5, 12, 12, 10, 6, 6, 2, 2)
NODE_GROUPS = ((0,), (1,), (2,), (3,), (4,), (5,), (6,), (7, 8))
EDGE_VOCABS = (5, 6, 2)
EDGE_ROW_WORDS = 4


@dataclass
class GcnConfig:
    node_width: int = 40
    hidden: int = 56
    out_width: int = 10
    graph_output: bool = True

    @property
    def wpn(self):
        return ceil_div(max(self.node_width, self.hidden, self.out_width), 32)


def _quantize(values, bits, limit=32767):
    return np.clip(np.rint(values * (1 << bits)), -limit, limit).astype(np.int64)


def _padded(rng, matrix, rows, cols, spare=48):
    """Pad a weight matrix with small values that must never reach a result."""
    out = rng.integers(-spare, spare + 1, size=(rows, cols)).astype(np.int64)
    out[:matrix.shape[0], :matrix.shape[1]] = matrix
    out[:matrix.shape[0], matrix.shape[1]:] = rng.integers(-2000, 2001,
                                                           size=(matrix.shape[0],
                                                                 cols - matrix.shape[1]))
    return out


def make_params(rng, cfg):
    """Quantized parameters of two GCN layers, the readout and the encoders."""
    hidden = cfg.hidden
    params = {}
    params["node_tables"] = [
        _quantize(rng.normal(0.0, 0.35, size=(vocab, cfg.node_width)), FEATURE_BITS)
        for vocab in NODE_VOCABS
    ]
    edge_tables = []
    for vocab in EDGE_VOCABS:
        table = np.zeros((vocab, 32 * EDGE_ROW_WORDS), dtype=np.int64)
        for layer in range(2):
            table[:, 64 * layer:64 * layer + hidden] = _quantize(
                rng.normal(0.0, 0.25, size=(vocab, hidden)), FEATURE_BITS)
        edge_tables.append(table)
    params["edge_tables"] = edge_tables
    inputs = (cfg.node_width, hidden)
    for layer in range(2):
        fan_in = inputs[layer]
        params[f"w{layer}"] = _quantize(rng.normal(0.0, 1.0 / np.sqrt(fan_in),
                                                   size=(hidden, fan_in)), WEIGHT_BITS)
        params[f"root{layer}"] = _quantize(rng.normal(0.0, 0.3, size=hidden), FEATURE_BITS)
        params[f"gamma{layer}"] = _quantize(rng.uniform(0.5, 1.0, size=hidden), SCALE_BITS)
        params[f"beta{layer}"] = _quantize(rng.normal(0.0, 0.2, size=hidden), FEATURE_BITS)
    params["wr1"] = _quantize(rng.normal(0.0, 1.0 / np.sqrt(hidden), size=(hidden, hidden)),
                              WEIGHT_BITS)
    params["br1"] = _quantize(rng.normal(0.0, 0.2, size=hidden), FEATURE_BITS)
    params["wr2"] = _quantize(rng.normal(0.0, 1.0 / np.sqrt(hidden),
                                         size=(cfg.out_width, hidden)), WEIGHT_BITS)
    return params


# Weight images


def gemm_tiles(rng, weights):
    """Tiles of a GEMM weight matrix W[out][in], padded per the tile layout."""
    outputs, inputs = weights.shape
    groups = ceil_div(outputs, 16)
    steps = ceil_div(inputs, 32)
    full = _padded(rng, weights, groups * 16, steps * 32)
    data = bytearray()
    for group in range(groups):
        for step in range(steps):
            for row in range(16):
                data += full[16 * group + row, 32 * step:32 * step + 32].astype("<i2").tobytes()
    return bytes(data)


def const_tile(rng, vectors, width):
    """A constant tile of up to four vectors, small values beyond the width."""
    data = bytearray()
    for row in range(16):
        vector = row // 4
        values = rng.integers(-24, 25, size=32).astype(np.int64)
        if vector < len(vectors) and vectors[vector] is not None:
            part = np.zeros(128, dtype=np.int64)
            part[width:] = rng.integers(-24, 25, size=128 - width)
            part[:width] = vectors[vector]
            values = part[32 * (row % 4):32 * (row % 4) + 32]
        data += values.astype("<i2").tobytes()
    return bytes(data)


def images(rng, cfg, params):
    """Layer images and the tile numbers that the program names."""
    hidden = cfg.hidden
    layers = []
    w0 = gemm_tiles(rng, params["w0"])
    c0 = const_tile(rng, [params["root0"], params["gamma0"], params["beta0"]], hidden)
    layers.append({"data": w0 + c0, "weight": 0, "const": len(w0) // 1024})
    w1 = gemm_tiles(rng, params["w1"])
    c1 = const_tile(rng, [params["root1"], params["gamma1"], params["beta1"]], hidden)
    layers.append({"data": w1 + c1, "weight": 0, "const": len(w1) // 1024})
    r1 = gemm_tiles(rng, params["wr1"])
    cr = const_tile(rng, [params["br1"]], hidden)
    r2 = gemm_tiles(rng, params["wr2"])
    layers.append({"data": r1 + cr + r2, "weight": 0, "const": len(r1) // 1024,
                   "weight2": (len(r1) + len(cr)) // 1024})
    return layers


# Program


GCN_MESSAGE = """\
    msg ADD T0, SRC, EDGE
    msg RELU T0, T0
    msg ADD T1, SSC, ZERO, 0
    msg MUL T0, T0, T1, 14
"""

GCN_UPDATE = """\
    upd ADD T1, DSC, ZERO, 0
    upd MUL T1, AGG, T1, 14
    upd ADD T2, DST, C0
    upd RELU T2, T2
    upd ADD T3, DSC, ZERO, 1
    upd MUL T2, T2, T3, 14
    upd ADD T0, T1, T2
"""

BATCH_NORM = """\
    upd MUL T0, {a}, C1, {scale}
    upd ADD T0, T0, C2
    upd RELU T0, T0
"""


def program_text(cfg, layer_images, offsets):
    """Assembler text of the GCN program."""
    hidden = cfg.hidden
    d0 = cfg.node_width
    tiles = [len(image["data"]) // 1024 for image in layer_images]
    out_kind = "graph" if cfg.graph_output else "node"
    regions = 6
    text = f"program regions={regions} wpn={cfg.wpn} out_kind={out_kind} out_region=5 " \
        f"out_width={cfg.out_width if cfg.graph_output else hidden}\n"

    # Layer 0, a GEMM and routed pass
    text += f"layer image_offset={offsets[0]} image_tiles={tiles[0]} edge_word_offset=0 " \
        "edge_words=2\n"
    text += f"pass gemm route gemm_in=0 gemm_out=1 in_width={d0} tile=0 " \
        f"shift={WEIGHT_BITS} const={layer_images[0]['const']} out_width={hidden}\n" \
        "    src=1 dst=1 out=2 edge_chunk=0 agg=sum\n"
    text += GCN_MESSAGE + GCN_UPDATE + BATCH_NORM.format(a="T0", scale=SCALE_BITS)

    # Layer 1, projection, routing and batch norm in three passes
    const1 = layer_images[1]["const"]
    text += f"layer image_offset={offsets[1]} image_tiles={tiles[1]} edge_word_offset=2 " \
        "edge_words=2\n"
    text += f"pass gemm gemm_in=2 gemm_out=3 in_width={hidden} tile=0 shift={WEIGHT_BITS} " \
        f"out_width={hidden} src=3 dst=3 out=4\n"
    text += f"pass route in_width={hidden} const={const1} out_width={hidden} src=3 dst=3 " \
        "out=4 edge_chunk=0 agg=sum\n"
    text += GCN_MESSAGE + GCN_UPDATE
    text += f"pass in_width={hidden} const={const1} out_width={hidden} dst=4 out=5\n"
    text += BATCH_NORM.format(a="DST", scale=SCALE_BITS)

    # Readout, mean pooling and a final linear layer
    if cfg.graph_output:
        image = layer_images[2]
        text += f"layer image_offset={offsets[2]} image_tiles={tiles[2]}\n"
        text += f"pass gemm pool=mean gemm_in=5 in_width={hidden} tile={image['weight']} " \
            f"shift={WEIGHT_BITS} const={image['const']} out_width={hidden}\n"
        text += "    upd ADD T0, DST, C0\n    upd RELU T0, T0\n"
        text += f"pass gemm gvec gemm_in=5 in_width={hidden} tile={image['weight2']} " \
            f"shift={WEIGHT_BITS} out_width={cfg.out_width}\n"
    return text


# Float64 reference with an error bound


class Bounded:
    """A float64 value and a bound on the fixed-point result's distance from it."""

    def __init__(self, value, bound):
        self.value = np.asarray(value, dtype=np.float64)
        self.bound = np.asarray(bound, dtype=np.float64)


HALF_LSB = 2.0 ** -(FEATURE_BITS + 1)
SCALAR_ERROR = 2.0 ** -(SCALAR_BITS + 1)


def _product(x, x_bound, y, y_bound):
    """Bound on |x' y' - x y| for |x' - x| <= x_bound and |y' - y| <= y_bound."""
    return np.abs(x) * y_bound + np.abs(y) * x_bound + x_bound * y_bound


def _gemm(weights, inputs):
    real = weights / float(1 << WEIGHT_BITS)
    value = inputs.value @ real.T
    bound = inputs.bound @ np.abs(real).T + HALF_LSB
    return Bounded(value, bound)


def _gcn_layer(graph, features, weights, root, gamma, beta, edge_vectors):
    """One GCN layer with batch norm and ReLU, on Bounded node features."""
    nodes = graph.nodes
    pairs = graph.edge_list()
    degree = np.zeros(nodes)
    for _, v in pairs:
        degree[v] += 1
    clamped = np.maximum(degree, 1.0)
    projected = _gemm(weights, features)
    root_real = root / float(1 << FEATURE_BITS)

    aggregate = np.zeros_like(projected.value)
    aggregate_bound = np.zeros_like(projected.value)
    for edge, (u, v) in enumerate(pairs):
        message = np.maximum(projected.value[u] + edge_vectors[edge], 0.0)
        scale = 1.0 / np.sqrt(clamped[u])
        aggregate[v] += message * scale
        aggregate_bound[v] += _product(message, projected.bound[u], scale, SCALAR_ERROR) + HALF_LSB

    scale_v = 1.0 / np.sqrt(clamped)[:, None]
    neighbours = aggregate * scale_v
    neighbours_bound = _product(aggregate, aggregate_bound, scale_v, SCALAR_ERROR) + HALF_LSB
    own = np.maximum(projected.value + root_real, 0.0)
    inverse = 1.0 / clamped[:, None]
    own_scaled = own * inverse
    own_bound = _product(own, projected.bound, inverse, SCALAR_ERROR) + HALF_LSB
    total = neighbours + own_scaled
    total_bound = neighbours_bound + own_bound

    gamma_real = gamma / float(1 << SCALE_BITS)
    beta_real = beta / float(1 << FEATURE_BITS)
    value = np.maximum(total * gamma_real + beta_real, 0.0)
    bound = total_bound * np.abs(gamma_real) + HALF_LSB
    return Bounded(value, bound)


def float_model(graph, params, cfg):
    """Float64 result of the GCN program and its error bound, node rows or one graph row."""
    nodes = graph.nodes
    encodings = np.zeros((nodes, cfg.node_width))
    for attr, table in enumerate(params["node_tables"]):
        encodings += table[graph.node_codes[:nodes, attr]]
    features = Bounded(encodings / float(1 << FEATURE_BITS), np.zeros_like(encodings))
    edges = graph.edge_list()
    for layer in range(2):
        vectors = np.zeros((len(edges), cfg.hidden))
        for edge in range(len(edges)):
            for attr, table in enumerate(params["edge_tables"]):
                code = graph.edge_codes[edge, attr]
                vectors[edge] += table[code, 64 * layer:64 * layer + cfg.hidden]
        features = _gcn_layer(graph, features, params[f"w{layer}"], params[f"root{layer}"],
                              params[f"gamma{layer}"], params[f"beta{layer}"],
                              vectors / float(1 << FEATURE_BITS))
    if not cfg.graph_output:
        return features

    # Mean pooling of the projection, computed as the projection of the mean
    real = params["wr1"] / float(1 << WEIGHT_BITS)
    total = features.value.sum(axis=0) @ real.T
    total_bound = features.bound.sum(axis=0) @ np.abs(real).T
    inverse = fx.inverse_count(nodes) / float(1 << 14)
    mean = total / nodes
    mean_bound = (np.abs(total) + total_bound) * abs(inverse - 1.0 / nodes) + \
        total_bound / nodes + HALF_LSB
    bias = params["br1"] / float(1 << FEATURE_BITS)
    pooled = Bounded(np.maximum(mean + bias, 0.0), mean_bound)
    return _gemm(params["wr2"], Bounded(pooled.value[None, :], pooled.bound[None, :]))
