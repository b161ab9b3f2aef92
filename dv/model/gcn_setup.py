"""GCN job resources placed in a case's memory."""

from dataclasses import dataclass

import numpy as np

import pgn_asm as asm
import pgn_gcn as gcn
import pgn_graphs as graphs
from pgn_layout import ceil_div


@dataclass
class GcnJob:
    cfg: gcn.GcnConfig
    params: dict
    table_addr: int
    weight_base: int
    program_addr: int
    program: bytes
    stride: int
    text: str


def place(case, rng, cfg, params=None):
    """Tables, weights and program of a GCN model in the case's memory."""
    if params is None:
        params = gcn.make_params(rng, cfg)
    table_addr, _, _ = case.tables(params["node_tables"], params["edge_tables"], cfg.node_width,
                                   gcn.EDGE_ROW_WORDS, gcn.NODE_GROUPS)
    layer_images = gcn.images(rng, cfg, params)
    if not cfg.graph_output:
        layer_images = layer_images[:2]
    weight_base, offsets = case.weights(layer_images)
    text = gcn.program_text(cfg, layer_images, offsets)
    program, _ = asm.assemble(text)
    program_addr = case.program(program)
    if cfg.graph_output:
        stride = 64 * ceil_div(ceil_div(cfg.out_width, 32) * 64, 64)
    else:
        stride = 64 * 64 * ceil_div(cfg.hidden, 32)
    return GcnJob(cfg, params, table_addr, weight_base, program_addr, program, stride, text)


def submit(case, setup, graph_list, ring=0, **options):
    fields = case.job(setup.program_addr, setup.table_addr, setup.weight_base, graph_list,
                      options.pop("stride", setup.stride), **options)
    return case.submit(fields, ring=ring), fields


def molecule(rng, nodes, name="", skew=None):
    graph = graphs.molecule(rng, nodes, gcn.NODE_VOCABS, gcn.EDGE_VOCABS, name=name, skew=skew)
    if graph.slots_used(3) > 32:
        graphs.limit_edge_combinations(graph, gcn.EDGE_VOCABS, 32)
    graph.num_slots = graph.slots_used(3) if graph.edges else 0
    return graph


def random_graph(rng, nodes, edges, name="", slots_limit=32, skew=None):
    graph = graphs.make_graph(rng, nodes, edges, gcn.NODE_VOCABS, gcn.EDGE_VOCABS, name=name,
                              skew=skew)
    if graph.slots_used(3) > slots_limit:
        graphs.limit_edge_combinations(graph, gcn.EDGE_VOCABS, slots_limit)
    graph.num_slots = graph.slots_used(3) if graph.edges else 0
    return graph


def star(rng, nodes, centre, name=""):
    pairs = [(u, centre) for u in range(nodes) if u != centre]
    graph = graphs.build(rng, nodes, pairs, gcn.NODE_VOCABS, gcn.EDGE_VOCABS, name=name)
    if graph.slots_used(3) > 32:
        graphs.limit_edge_combinations(graph, gcn.EDGE_VOCABS, 32)
    graph.num_slots = graph.slots_used(3)
    return graph


def isolated(rng, nodes, pairs=(), name=""):
    graph = graphs.build(rng, nodes, list(pairs), gcn.NODE_VOCABS, gcn.EDGE_VOCABS, name=name)
    graph.num_slots = graph.slots_used(3) if graph.edges else 0
    return graph


def copy_graph(graph, name=None):
    return graphs.Graph(nodes=graph.nodes, rowptr=graph.rowptr.copy(), colidx=graph.colidx.copy(),
                        node_codes=graph.node_codes.copy(), edge_codes=graph.edge_codes.copy(),
                        num_slots=graph.num_slots, desc_override=dict(graph.desc_override),
                        name=name or graph.name)


def rng_for(seed, salt):
    return np.random.default_rng([seed, salt])
