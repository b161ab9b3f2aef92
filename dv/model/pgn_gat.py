"""GAT program, its parameters, and the float64 GAT layer.

The layer is equations 8 and 10 of the appendix of "GN-Drive: Accelerating GNN Inference
for Graph Prediction over Numerous Small Graphs", with four heads of 16 features, one
head per chunk:

    z_v = W h_v,   e_uv = LeakyReLU(a_d . z_v + a_s . z_u),
    h_v' = ReLU(sum_u softmax_u(e_uv) z_u),

head by head, with a node without incoming edges getting zero.
"""

from dataclasses import dataclass

import numpy as np

import pgn_asm as asm
import pgn_gcn as gcn
from pgn_bounded import Bounded, exp_nonpositive, gemm, leaky_relu, reciprocal, relu
from pgn_layout import ceil_div

FEATURE_BITS = 8
SCORE_BITS = 11
HEADS = 4
HEAD_WIDTH = 16
HIDDEN = HEADS * HEAD_WIDTH
LAYERS = 5
EDGE_ROW_WORDS = 1

# Regions: node encodings, projection, scores, scratch and the two layer outputs
REGION_Z = 1
REGION_SCORE = 2
REGION_SCRATCH = 3
REGION_OUT = (4, 5)


@dataclass
class GatConfig:
    node_width: int = 40
    weight_bits: int = 12
    attention_bits: int = 12
    slope: float = 0.2
    weight_gain: float = 1.6
    score_target: float = 2.5

    @property
    def slope_int(self):
        return int(round(self.slope * (1 << 14)))

    @property
    def out_region(self):
        return REGION_OUT[(LAYERS - 1) % 2]


def random_config(rng, **overrides):
    """Node width and Q formats drawn per seed."""
    cfg = GatConfig(node_width=int(rng.choice([24, 40, 64])),
                    weight_bits=int(rng.choice([11, 12])),
                    attention_bits=int(rng.choice([12, 13])),
                    slope=float(rng.choice([0.1, 0.2, 0.25])))
    for key, value in overrides.items():
        setattr(cfg, key, value)
    return cfg


def _quantize(values, bits):
    return np.clip(np.rint(values * (1 << bits)), -32767, 32767).astype(np.int64)


def make_params(rng, cfg):
    params = {
        "node_tables": [_quantize(rng.normal(0.0, 0.35, size=(vocab, cfg.node_width)),
                                  FEATURE_BITS) for vocab in gcn.NODE_VOCABS],
        "edge_tables": [_quantize(rng.normal(0.0, 0.25, size=(vocab, 32 * EDGE_ROW_WORDS)),
                                  FEATURE_BITS) for vocab in gcn.EDGE_VOCABS],
    }
    for layer in range(LAYERS):
        fan_in = cfg.node_width if layer == 0 else HIDDEN
        params[f"w{layer}"] = _quantize(
            rng.normal(0.0, cfg.weight_gain / np.sqrt(fan_in), size=(HIDDEN, fan_in)),
            cfg.weight_bits)
        params[f"a_src{layer}"] = rng.normal(0.0, 1.0, size=(HEADS, HEAD_WIDTH))
        params[f"a_dst{layer}"] = rng.normal(0.0, 1.0, size=(HEADS, HEAD_WIDTH))
        params[f"att{layer}"] = attention_matrix(params[f"a_src{layer}"],
                                                 params[f"a_dst{layer}"], cfg, 0.25)
    return params


def attention_matrix(a_src, a_dst, cfg, scale):
    """Rows 16h and 16h + 1 hold head h's source and destination vectors."""
    matrix = np.zeros((HIDDEN, HIDDEN))
    for head in range(HEADS):
        lanes = slice(HEAD_WIDTH * head, HEAD_WIDTH * head + HEAD_WIDTH)
        matrix[HEAD_WIDTH * head, lanes] = scale * a_src[head]
        matrix[HEAD_WIDTH * head + 1, lanes] = scale * a_dst[head]
    return _quantize(matrix, cfg.attention_bits)


def calibrate(params, cfg, graph_list, target=None):
    """Scale each layer's attention vectors so that the largest score of the batch is target.

    The scale is set layer by layer on the float64 layer, so scores of every layer stay in
    Q4.11 and the logits reach the size that a test asks for.
    """
    target = cfg.score_target if target is None else target
    for layer in range(LAYERS):
        largest = 0.0
        for graph in graph_list:
            projection = forward(graph, params, cfg, stop_layer=layer)
            raw = _raw_scores(projection, params, layer)
            largest = max(largest, float(np.max(np.abs(raw))) if raw.size else 0.0)
        scale = target / largest if largest > 0 else 1.0
        params[f"att{layer}"] = attention_matrix(params[f"a_src{layer}"],
                                                 params[f"a_dst{layer}"], cfg, scale)
    return params


def _raw_scores(z, params, layer):
    heads = z.reshape(z.shape[0], HEADS, HEAD_WIDTH)
    src = np.einsum("nhk,hk->nh", heads, params[f"a_src{layer}"])
    dst = np.einsum("nhk,hk->nh", heads, params[f"a_dst{layer}"])
    return np.concatenate([src, dst], axis=1)


# Weight images


def images(rng, cfg, params):
    slope = np.full(HIDDEN, cfg.slope_int, dtype=np.int64)
    layers = []
    for layer in range(LAYERS):
        weights = gcn.gemm_tiles(rng, params[f"w{layer}"])
        attention = gcn.gemm_tiles(rng, params[f"att{layer}"])
        constants = gcn.const_tile(rng, [slope], HIDDEN)
        layers.append({"data": weights + attention + constants, "attention": len(weights) // 1024,
                       "const": (len(weights) + len(attention)) // 1024})
    return layers


# Program

# The slope is broadcast from lane 0 of C0, so that the logit and its exponential are
# lane-uniform and the MPUs evaluate the exponential once per message
SCORE_MESSAGE = """\
    msg BCAST T0, DST, ZERO, 1
    msg ADD T0, T0, SSC, 0
    msg BCAST T1, C0, ZERO, 0
    msg LRELU T0, T0, T1, 14
"""


def program_text(cfg, layer_images, offsets):
    """Five GAT layers of five passes each, the scores held as scalar values.

    Each head is one chunk. Its source score goes to s0 and its destination score stays
    in lane 1 of the score region, read through DST. The softmax keeps the row maximum in
    s3 and 1 / sum(exp) in s2, and s1 keeps 1 / d for every layer.
    """
    text = f"program regions=6 wpn=2 out_kind=node out_region={cfg.out_region} " \
        f"out_width={HIDDEN}\n"
    score_shift = cfg.attention_bits + FEATURE_BITS - SCORE_BITS
    for layer, image in enumerate(layer_images):
        source = 0 if layer == 0 else REGION_OUT[(layer - 1) % 2]
        target = REGION_OUT[layer % 2]
        in_width = cfg.node_width if layer == 0 else HIDDEN
        tiles = ceil_div(len(image["data"]), 1024)
        const = image["const"]
        text += f"layer image_offset={offsets[layer]} image_tiles={tiles}\n"

        # Project the nodes, then the scores of every head, kept in place
        text += f"pass gemm gemm_in={source} gemm_out={REGION_Z} in_width={in_width} tile=0 " \
            f"shift={cfg.weight_bits} out_width={HIDDEN}\n"
        text += f"pass gemm gemm_in={REGION_Z} gemm_out={REGION_SCORE} in_width={HIDDEN} " \
            f"tile={image['attention']} shift={score_shift} out_width={HIDDEN} " \
            f"dst={REGION_SCORE} out={REGION_SCORE}\n"
        text += "    upd SCW T1, DST, ZERO, 0\n    upd ADD T0, DST, ZERO\n"

        # Row maximum of the logits
        route = f"in_width={HIDDEN} const={const} out_width={HIDDEN} dst={REGION_SCORE}"
        text += f"pass route {route} src={REGION_SCORE} out={REGION_SCRATCH} agg=max\n"
        text += SCORE_MESSAGE
        text += "    upd SCW T0, AGG, ZERO, 3\n"

        # Mean of exp(logit - max), kept as 1 / sum
        text += f"pass route {route} src={REGION_SCORE} out={REGION_SCRATCH} agg=mean\n"
        text += SCORE_MESSAGE
        text += "    msg SUB T0, T0, DSC, 3\n    msg EXP T0, T0\n"
        text += "    upd MAX T1, AGG, DSC, 1\n    upd RECIP T1, T1\n" \
            "    upd ADD T2, DSC, ZERO, 1\n    upd MUL T1, T1, T2, 8\n" \
            "    upd SCW T0, T1, ZERO, 2\n"

        # Weighted messages and ReLU
        text += f"pass route {route} src={REGION_Z} out={target} agg=sum\n"
        text += SCORE_MESSAGE
        text += "    msg SUB T0, T0, DSC, 3\n    msg EXP T0, T0\n" \
            "    msg MUL T0, T0, DSC, 14\n    msg MUL T0, SRC, T0, 14\n"
        text += "    upd RELU T0, AGG\n"
    return text


def place(case, rng, cfg, params):
    """Tables, weights and program of a GAT model in a case's memory."""
    table_addr, _, _ = case.tables(params["node_tables"], params["edge_tables"], cfg.node_width,
                                   EDGE_ROW_WORDS, gcn.NODE_GROUPS)
    layer_images = images(rng, cfg, params)
    weight_base, offsets = case.weights(layer_images)
    text = program_text(cfg, layer_images, offsets)
    program, _ = asm.assemble(text)
    return {"table_addr": table_addr, "weight_base": weight_base,
            "program_addr": case.program(program), "stride": 64 * 64 * ceil_div(HIDDEN, 32),
            "text": text, "width": HIDDEN, "params": params, "cfg": cfg}


# Float64 layer


def encodings(graph, params, cfg):
    values = np.zeros((graph.nodes, cfg.node_width))
    for attr, table in enumerate(params["node_tables"]):
        values += table[graph.node_codes[:graph.nodes, attr]]
    return values / float(1 << FEATURE_BITS)


def _edges(graph):
    pairs = np.array(graph.edge_list(), dtype=np.int64).reshape(-1, 2)
    return pairs[:, 0], pairs[:, 1]


def layer_value(graph, params, cfg, layer, h, want_projection=False):
    """One GAT layer in float64 as the appendix writes it, without bounds."""
    sources, targets = _edges(graph)
    z = h @ (params[f"w{layer}"] / float(1 << cfg.weight_bits)).T
    if want_projection:
        return z
    att = params[f"att{layer}"] / float(1 << cfg.attention_bits)
    scores = z @ att.T
    src = scores[:, 0::HEAD_WIDTH]
    dst = scores[:, 1::HEAD_WIDTH]
    out = np.zeros_like(z)
    logits = src[sources] + dst[targets]
    logits = np.where(logits >= 0, logits, cfg.slope_int / 16384.0 * logits)
    for v in range(graph.nodes):
        into = targets == v
        if not np.any(into):
            continue
        weights = np.exp(logits[into] - logits[into].max(axis=0))
        alpha = weights / weights.sum(axis=0)
        heads = z[sources[into]].reshape(-1, HEADS, HEAD_WIDTH)
        out[v] = np.einsum("eh,ehk->hk", alpha, heads).reshape(-1)
    return np.maximum(out, 0.0)


def forward(graph, params, cfg, stop_layer=None):
    """Float64 GAT output, or the projection z of stop_layer."""
    h = encodings(graph, params, cfg)
    for layer in range(LAYERS):
        if layer == stop_layer:
            return layer_value(graph, params, cfg, layer, h, want_projection=True)
        h = layer_value(graph, params, cfg, layer, h)
    return h


def layer_bounded(graph, params, cfg, layer, h, trace=None):
    """One GAT layer with the bound of the program's result, carried pass by pass."""
    nodes = graph.nodes
    sources, targets = _edges(graph)
    degree = np.bincount(targets, minlength=nodes).astype(np.float64)
    inverse_degree = Bounded(1.0 / np.maximum(degree, 1.0), 2.0 ** -15)
    slope = cfg.slope_int / 16384.0
    z = gemm(params[f"w{layer}"] / float(1 << cfg.weight_bits), h).rounded(FEATURE_BITS)
    scores = gemm(params[f"att{layer}"] / float(1 << cfg.attention_bits), z)
    scores = scores.rounded(SCORE_BITS)
    src = scores[:, 0::HEAD_WIDTH]
    dst = scores[:, 1::HEAD_WIDTH]

    # Logits and the row maximum
    logits = leaky_relu(src[sources] + dst[targets], slope).rounded(SCORE_BITS)
    row_max = np.zeros((nodes, HEADS))
    row_max_bound = np.zeros((nodes, HEADS))
    for v in range(nodes):
        into = targets == v
        if np.any(into):
            row_max[v] = logits.value[into].max(axis=0)
            row_max_bound[v] = logits.bound[into].max(axis=0)
    shifted = logits - Bounded(row_max, row_max_bound)[targets]
    weights = exp_nonpositive(shifted, 14)

    # Mean of the weights, its reciprocal and 1 / sum
    total = Bounded(np.zeros((nodes, HEADS)), np.zeros((nodes, HEADS)))
    np.add.at(total.value, targets, weights.value)
    np.add.at(total.bound, targets, weights.bound)
    mean = (total * inverse_degree[:, None]).rounded(14)
    mean = Bounded(np.where(degree[:, None] > 0, mean.value, 1.0),
                   np.maximum(mean.bound, 2.0 ** -15))
    inverse_sum = (reciprocal(mean, 8) * inverse_degree[:, None]).rounded(14)

    # Weighted messages
    alpha = (weights * inverse_sum[targets]).rounded(14)
    alpha_lanes = Bounded(np.repeat(alpha.value, HEAD_WIDTH, axis=1),
                          np.repeat(alpha.bound, HEAD_WIDTH, axis=1))
    messages = (z[sources] * alpha_lanes).rounded(FEATURE_BITS)
    aggregate = Bounded(np.zeros((nodes, HIDDEN)), np.zeros((nodes, HIDDEN)))
    np.add.at(aggregate.value, targets, messages.value)
    np.add.at(aggregate.bound, targets, messages.bound)
    if trace is not None:
        trace.append({"logits": logits, "row_max": row_max})
    return relu(aggregate)


def float_model(graph, params, cfg, trace=None):
    """Float64 GAT output rows and the bound of the program's result over all layers."""
    h = Bounded(encodings(graph, params, cfg))
    for layer in range(LAYERS):
        h = layer_bounded(graph, params, cfg, layer, h, trace)
    return h


def largest_logit(graph, params, cfg):
    """The largest logit and the widest spread below a row maximum, over every layer."""
    sources, targets = _edges(graph)
    h = encodings(graph, params, cfg)
    largest = 0.0
    spread = 0.0
    for layer in range(LAYERS):
        z = layer_value(graph, params, cfg, layer, h, want_projection=True)
        scores = z @ (params[f"att{layer}"] / float(1 << cfg.attention_bits)).T
        logits = scores[sources, 0::HEAD_WIDTH] + scores[targets, 1::HEAD_WIDTH]
        logits = np.where(logits >= 0, logits, cfg.slope_int / 16384.0 * logits)
        for v in range(graph.nodes):
            into = targets == v
            if np.any(into):
                largest = max(largest, float(np.max(logits[into])))
                spread = max(spread, float(np.max(logits[into].max(axis=0) - logits[into])))
        h = layer_value(graph, params, cfg, layer, h)
    return largest, spread
