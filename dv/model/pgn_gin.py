"""GIN and GIN with a virtual node.

The layer is equation 6 of the appendix of "GN-Drive: Accelerating GNN Inference for
Graph Prediction over Numerous Small Graphs",

    h_v' = MLP((1 + eps) h_v + sum_u ReLU(h_u + e_uv)),

where the MLP is a linear layer, a batch-norm affine and ReLU, and a second linear
layer without bias. With a virtual node, each layer first pools the graph's nodes, runs
the virtual node's MLP on the pooled vector and adds the result to every node. The
readout is the mean over the nodes of one more linear layer.
"""

from dataclasses import dataclass

import numpy as np

import pgn_asm as asm
import pgn_fixed as fx
import pgn_gcn as gcn
from pgn_layout import ceil_div

NODE_VOCABS = gcn.NODE_VOCABS
NODE_GROUPS = gcn.NODE_GROUPS
EDGE_VOCABS = gcn.EDGE_VOCABS
MAX_LAYERS = 5
EDGE_ROW_WORDS = 20


@dataclass
class GinConfig:
    width: int = 128
    layers: int = MAX_LAYERS
    out_width: int = 10
    graph_output: bool = True
    virtual_node: bool = False
    vn_pool: str = "sum"
    fused_batch_norm: bool = False

    # Fraction bits, drawn per seed by formats()
    feature_bits: int = 8
    weight_bits: int = 12
    eps_bits: int = 13
    scale_bits: int = 12
    pool_shift: int = 3

    @property
    def wpn(self):
        return ceil_div(self.width, 32)

    @property
    def edge_words(self):
        return ceil_div(self.width, 32)


def formats(rng, cfg):
    """Draw the Q formats of a model, in place."""
    cfg.feature_bits = int(rng.choice((7, 8)))
    cfg.weight_bits = int(rng.choice((11, 12, 13)))
    cfg.eps_bits = int(rng.choice((12, 13, 14)))
    cfg.scale_bits = int(rng.choice((11, 12, 13)))
    cfg.pool_shift = int(rng.integers(2, 5)) if cfg.vn_pool == "sum" else 0
    return cfg


def _quantize(values, bits, limit=32767):
    return np.clip(np.rint(values * (1 << bits)), -limit, limit).astype(np.int64)


def _matrix(rng, rows, cols, gain, bits):
    return _quantize(rng.normal(0.0, gain / np.sqrt(cols), size=(rows, cols)), bits)


def make_params(rng, cfg):
    """Quantized tables and weights of every layer, the virtual node and the readout."""
    width = cfg.width
    f = cfg.feature_bits
    w = cfg.weight_bits
    params = {}
    params["node_tables"] = [_quantize(rng.normal(0.0, 0.3, size=(vocab, width)), f)
                             for vocab in NODE_VOCABS]
    edge_tables = []
    for vocab in EDGE_VOCABS:
        table = np.zeros((vocab, 32 * EDGE_ROW_WORDS), dtype=np.int64)
        for layer in range(cfg.layers):
            low = 32 * cfg.edge_words * layer
            table[:, low:low + width] = _quantize(rng.normal(0.0, 0.2, size=(vocab, width)), f)
        edge_tables.append(table)
    params["edge_tables"] = edge_tables

    for layer in range(cfg.layers):
        eps = rng.uniform(-0.2, 0.4)
        params[f"eps{layer}"] = _quantize(np.full(width, 1.0 + eps), cfg.eps_bits)
        params[f"w1_{layer}"] = _matrix(rng, width, width, 1.0, w)
        params[f"scale{layer}"] = _quantize(rng.uniform(0.3, 0.7, size=width), cfg.scale_bits)
        params[f"shift{layer}"] = _quantize(rng.normal(0.0, 0.15, size=width), f)
        params[f"w2_{layer}"] = _matrix(rng, width, width, 1.0, w)
        if cfg.virtual_node:
            gain = 1.0 / 16 if cfg.vn_pool == "sum" else 1.0
            params[f"v1_{layer}"] = _matrix(rng, width, width, gain, w)
            params[f"vscale{layer}"] = _quantize(rng.uniform(0.3, 0.7, size=width),
                                                 cfg.scale_bits)
            params[f"vshift{layer}"] = _quantize(rng.normal(0.0, 0.1, size=width), f)
            params[f"v2_{layer}"] = _matrix(rng, width, width, 0.5, w)
    params["readout"] = _matrix(rng, cfg.out_width, width, 1.0, w)
    return params


# Weight images


def images(rng, cfg, params):
    """Layer images, each with the tile numbers that the program names."""
    width = cfg.width
    layers = []
    for layer in range(cfg.layers):
        data = bytearray()
        marks = {}
        for name in ("w1", "w2") + (("v1", "v2") if cfg.virtual_node else ()):
            marks[name] = len(data) // 1024
            data += gcn.gemm_tiles(rng, params[f"{name}_{layer}"])
        marks["const"] = len(data) // 1024
        data += gcn.const_tile(rng, [params[f"eps{layer}"], params[f"scale{layer}"],
                                     params[f"shift{layer}"]], width)
        if cfg.virtual_node:
            marks["vconst"] = len(data) // 1024
            data += gcn.const_tile(rng, [None, params[f"vscale{layer}"],
                                         params[f"vshift{layer}"]], width)
        if cfg.graph_output and layer == cfg.layers - 1:
            marks["readout"] = len(data) // 1024
            data += gcn.gemm_tiles(rng, params["readout"])
        marks["data"] = bytes(data)
        layers.append(marks)
    return layers


# Program

# A layer reads region {home} and leaves its output in region {other}, so the regions swap
# from one layer to the next
GIN_ROUTED = """\
pass route gemm_out={home} in_width={width} const={const} out_width={width} src={home}
    dst={home} out={other} agg=sum edge_chunk=0
    msg ADD T0, SRC, EDGE
    msg RELU T0, T0
    upd MUL T1, DST, C0, {eps_bits}
    upd ADD T0, T1, AGG
"""

GIN_VN_ROUTED = """\
pass route gemm_out={home} in_width={width} const={const} out_width={width} src={home}
    dst={home} out={other} agg=sum edge_chunk=0
    msg ADD T0, SRC, GVEC
    msg ADD T0, T0, EDGE
    msg RELU T0, T0
    upd ADD T1, DST, GVEC
    upd MUL T1, T1, C0, {eps_bits}
    upd ADD T0, T1, AGG
"""

# The batch norm runs in the first linear layer's own pass, on its GEMM results in place
GIN_MLP = """\
pass gemm gemm_in={other} gemm_out={home} in_width={width} tile={w1} shift={weight_bits}
    const={const} out_width={width} dst={home} out={home}
    upd MUL T0, DST, C1, {scale_bits}
    upd ADD T0, T0, C2
    upd RELU T0, T0
pass gemm gemm_in={home} gemm_out={other} in_width={width} tile={w2} shift={weight_bits}
    out_width={width}
"""

# The batch norm writes the pass's own GEMM input region, which the GEMM may still be
# reading, so the program is refused
GIN_MLP_FUSED = """\
pass gemm gemm_in={other} gemm_out={home} in_width={width} tile={w1} shift={weight_bits}
    const={const} out_width={width} dst={home} out={other}
    upd MUL T0, DST, C1, {scale_bits}
    upd ADD T0, T0, C2
    upd RELU T0, T0
pass gemm gemm_in={home} gemm_out={other} in_width={width} tile={w2} shift={weight_bits}
    out_width={width}
"""

VIRTUAL_NODE = """\
pass gemm pool={pool} gemm_in={home} gemm_out={other} in_width={width} tile={v1}
    shift={pool_shift} const={vconst} out_width={width} dst={home} out={home}
    upd MUL T0, DST, C1, {vn_scale_shift}
    upd ADD T0, T0, C2
    upd RELU T0, T0
pass gemm gvec gemm_in={home} gemm_out={other} in_width={width} tile={v2}
    shift={weight_bits} out_width={width}
"""

READOUT = """\
pass gemm pool=mean gemm_in={home} gemm_out={other} in_width={width} tile={readout}
    shift={weight_bits} out_width={out_width}
"""


def output_region(cfg):
    """Region that holds the last layer's output."""
    return cfg.layers % 2


def program_text(cfg, layer_images, offsets, vector_output=False):
    """Assembler text of the GIN or GIN-VN program, two regions of width 128.

    With vector_output the last layer stops after its virtual node, and the program writes
    the graph vector.
    """
    width = cfg.width
    out_kind = "graph" if cfg.graph_output or vector_output else "node"
    out_width = cfg.out_width if cfg.graph_output and not vector_output else width
    text = f"program regions=2 wpn={cfg.wpn} out_kind={out_kind} " \
        f"out_region={output_region(cfg)} out_width={out_width}\n"
    values = {"width": width, "out_width": cfg.out_width, "weight_bits": cfg.weight_bits,
              "eps_bits": cfg.eps_bits, "scale_bits": cfg.scale_bits, "pool": cfg.vn_pool}
    if cfg.vn_pool == "sum":
        values["pool_shift"] = cfg.weight_bits + cfg.pool_shift
        values["vn_scale_shift"] = cfg.scale_bits - cfg.pool_shift
    else:
        values["pool_shift"] = cfg.weight_bits
        values["vn_scale_shift"] = cfg.scale_bits
    for layer in range(cfg.layers):
        image = layer_images[layer]
        tiles = len(image["data"]) // 1024
        text += f"layer image_offset={offsets[layer]} image_tiles={tiles} " \
            f"edge_word_offset={cfg.edge_words * layer} edge_words={cfg.edge_words}\n"
        fields = dict(values, **{key: value for key, value in image.items() if key != "data"})
        fields.update(home=layer % 2, other=(layer + 1) % 2)
        if cfg.virtual_node:
            text += VIRTUAL_NODE.format(**fields)
            if vector_output and layer == cfg.layers - 1:
                return text
            text += GIN_VN_ROUTED.format(**fields)
        else:
            text += GIN_ROUTED.format(**fields)
        text += (GIN_MLP_FUSED if cfg.fused_batch_norm else GIN_MLP).format(**fields)

    # Mean pooling and the output layer in the last layer's image
    if cfg.graph_output:
        fields.update(home=output_region(cfg), other=1 - output_region(cfg))
        text += READOUT.format(**fields)
    return text


# Float64 layers with an error bound


class Bounded:
    """A float64 value and a bound on the fixed-point result's distance from it."""

    def __init__(self, value, bound):
        self.value = np.asarray(value, dtype=np.float64)
        self.bound = np.broadcast_to(np.asarray(bound, dtype=np.float64),
                                     self.value.shape).copy()

    def __add__(self, other):
        return Bounded(self.value + other.value, self.bound + other.bound)


def _real(values, bits):
    return np.asarray(values, dtype=np.float64) / float(1 << bits)


def _half(bits):
    return 2.0 ** -(bits + 1)


def _relu(x):
    """ReLU keeps the bound, except where both results are surely 0."""
    bound = np.where(x.value + x.bound <= 0.0, 0.0, x.bound)
    return Bounded(np.maximum(x.value, 0.0), bound)


def _gemm(x, weights, cfg):
    """x W^T rounded once to the feature format."""
    real = _real(weights, cfg.weight_bits)
    return Bounded(x.value @ real.T, x.bound @ np.abs(real).T + _half(cfg.feature_bits))


def _scale(x, constant, bits, cfg):
    """x times a per-channel constant, rounded to the feature format."""
    real = _real(constant, bits)
    return Bounded(x.value * real, x.bound * np.abs(real) + _half(cfg.feature_bits))


def _batch_norm(x, scale, shift, cfg):
    scaled = _scale(x, scale, cfg.scale_bits, cfg)
    return _relu(Bounded(scaled.value + _real(shift, cfg.feature_bits), scaled.bound))


def _pool(x, weights, nodes, mode, cfg, pool_bits):
    """Sum or mean over the nodes of x W^T, with one rounding to pool_bits."""
    real = _real(weights, cfg.weight_bits)
    total = x.value.sum(axis=0) @ real.T
    total_bound = x.bound.sum(axis=0) @ np.abs(real).T
    if mode == "sum":
        return Bounded(total[None, :], total_bound[None, :] + _half(pool_bits))
    inverse = fx.inverse_count(nodes) / float(1 << 14)
    bound = (np.abs(total) + total_bound) * abs(inverse - 1.0 / nodes) + total_bound / nodes
    return Bounded(total[None, :] / nodes, bound[None, :] + _half(pool_bits))


def edge_vectors(graph, params, cfg, layer):
    """Real edge vectors of one layer, one row per edge in CSR order."""
    low = 32 * cfg.edge_words * layer
    vectors = np.zeros((graph.edges, cfg.width))
    for attr, table in enumerate(params["edge_tables"]):
        vectors += table[graph.edge_codes[:graph.edges, attr], low:low + cfg.width]
    return _real(vectors, cfg.feature_bits)


def virtual_node(graph, h, params, cfg, layer):
    """The virtual node's vector, its MLP on the pooled nodes."""
    f = cfg.feature_bits
    pool_bits = f - cfg.pool_shift if cfg.vn_pool == "sum" else f
    pooled = _pool(h, params[f"v1_{layer}"], graph.nodes, cfg.vn_pool, cfg, pool_bits)
    hidden = _batch_norm(pooled, params[f"vscale{layer}"], params[f"vshift{layer}"], cfg)
    return _gemm(hidden, params[f"v2_{layer}"], cfg)


def gin_layer(graph, h, params, cfg, layer, vn=None):
    """One GIN or GIN-VN layer on Bounded node rows, with the virtual node's vector."""
    if cfg.virtual_node:
        if vn is None:
            vn = virtual_node(graph, h, params, cfg, layer)
        h = h + Bounded(np.broadcast_to(vn.value, h.value.shape),
                        np.broadcast_to(vn.bound, h.bound.shape))
    vectors = edge_vectors(graph, params, cfg, layer)
    aggregate = Bounded(np.zeros_like(h.value), np.zeros_like(h.bound))
    for edge, (u, v) in enumerate(graph.edge_list()):
        message = _relu(Bounded(h.value[u] + vectors[edge], h.bound[u]))
        aggregate.value[v] += message.value
        aggregate.bound[v] += message.bound
    combined = _scale(h, params[f"eps{layer}"], cfg.eps_bits, cfg) + aggregate
    hidden = _gemm(combined, params[f"w1_{layer}"], cfg)
    hidden = _batch_norm(hidden, params[f"scale{layer}"], params[f"shift{layer}"], cfg)
    return _gemm(hidden, params[f"w2_{layer}"], cfg)


def readout(graph, h, params, cfg):
    """Mean pooling of the output layer's projection."""
    return _pool(h, params["readout"], graph.nodes, "mean", cfg, cfg.feature_bits)


def encodings(graph, params, cfg):
    """Node encodings, exact when no sum saturates."""
    total = np.zeros((graph.nodes, cfg.width))
    for attr, table in enumerate(params["node_tables"]):
        total += table[graph.node_codes[:graph.nodes, attr]]
    return Bounded(_real(total, cfg.feature_bits), 0.0)


def float_model(graph, params, cfg):
    """Float64 result of the whole program, node rows or one graph row."""
    h = encodings(graph, params, cfg)
    for layer in range(cfg.layers):
        h = gin_layer(graph, h, params, cfg, layer)
    return readout(graph, h, params, cfg) if cfg.graph_output else h


# Placement in a case's memory


@dataclass
class GinJob:
    cfg: GinConfig
    params: dict
    table_addr: int
    weight_base: int
    program_addr: int
    program: bytes
    stride: int
    text: str


def place(case, rng, cfg, params=None, table_addr=None):
    """Tables, weights and program of a GIN model in the case's memory."""
    if params is None:
        params = make_params(rng, cfg)
    if table_addr is None:
        table_addr, _, _ = case.tables(params["node_tables"], params["edge_tables"], cfg.width,
                                       EDGE_ROW_WORDS, NODE_GROUPS)
    layer_images = images(rng, cfg, params)
    weight_base, offsets = case.weights(layer_images)
    text = program_text(cfg, layer_images, offsets)
    program, _ = asm.assemble(text)
    program_addr = case.program(program)
    if cfg.graph_output:
        stride = 64 * ceil_div(cfg.out_width, 32)
    else:
        stride = 64 * 64 * cfg.wpn
    return GinJob(cfg, params, table_addr, weight_base, program_addr, program, stride, text)
