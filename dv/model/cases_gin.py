"""GIN and GIN-VN top-level cases."""

from dataclasses import replace

import numpy as np

import gcn_setup
import pgn_asm as asm
import pgn_gcn as gcn
import pgn_gin as gin
import pgn_graphs as graphs
import pgn_layout as lay
from gen_case import case, finish, new_case
from pgn_layout import ceil_div


def gin_config(rng, **options):
    return gin.formats(rng, gin.GinConfig(**options))


def submit(built, setup, graph_list, ring=0, node_level=False, **options):
    stride = 64 * 64 * setup.cfg.wpn if node_level else setup.stride
    fields = built.job(setup.program_addr, setup.table_addr, setup.weight_base, graph_list,
                       stride, **options)
    return built.submit(fields, ring=ring)


def molecules(rng, count, low=1, high=64, prefix="molecule"):
    return [gcn_setup.molecule(rng, int(rng.integers(low, high + 1)), name=f"{prefix} {index}")
            for index in range(count)]


def same_words(first, second):
    """Whether two runs of one graph wrote the same output, slot by slot."""
    left = [first.words[addr] for addr in sorted(first.words)]
    right = [second.words[addr] for addr in sorted(second.words)]
    return left == right and [o.flag for o in first.outcomes] == [o.flag for o in second.outcomes]


def paired_and_solo(built, rng, options):
    """A batch that pairs on the engines, the same graphs alone, and both output kinds."""
    cfg = gin_config(rng, **options)
    graph_setup = gin.place(built, rng, cfg)

    # Share the tables, so that the epoch count does not depend on which ring goes first
    node_setup = gin.place(built, rng, replace(cfg, graph_output=False),
                           params=graph_setup.params, table_addr=graph_setup.table_addr)

    # Molecules of 1 to 64 nodes, most small enough to share an engine, and one dense graph
    batch = molecules(rng, 8, 1, 30) + molecules(rng, 1, 31, 64, prefix="large")
    batch.append(gcn_setup.random_graph(rng, 20, 200, name="dense"))
    built.enable()
    together = submit(built, graph_setup, batch)
    submit(built, node_setup, batch[:5] + batch[-1:], ring=1, node_level=True)

    # Two of the paired graphs alone, one job each
    solo = [0, 4]
    for index in solo:
        alone = submit(built, graph_setup, [batch[index]])
        assert same_words(alone.graphs[0], together.graphs[index]), batch[index].name
    built.wait(2 + len(solo))
    return finish(built, 1)


@case
def gin_pairs(seed):
    """Five-layer GIN on molecules of 1 to 64 nodes, paired and alone."""
    built = new_case("gin_pairs", seed)
    rng = gcn_setup.rng_for(seed, 41)
    return paired_and_solo(built, rng, {})


@case
def gin_vn_sum(seed):
    """GIN with a virtual node by sum pooling, paired and alone."""
    built = new_case("gin_vn_sum", seed)
    rng = gcn_setup.rng_for(seed, 42)
    return paired_and_solo(built, rng, {"virtual_node": True, "vn_pool": "sum"})


@case
def gin_vn_mean(seed):
    """GIN with a virtual node by mean pooling, paired and alone."""
    built = new_case("gin_vn_mean", seed)
    rng = gcn_setup.rng_for(seed, 43)
    return paired_and_solo(built, rng, {"virtual_node": True, "vn_pool": "mean"})


@case
def gin_tables(seed):
    """GCN then GIN on tables rewritten in place while the cache is warm."""
    built = new_case("gin_tables", seed)
    rng = gcn_setup.rng_for(seed, 44)
    cfg = gin_config(rng, graph_output=False)
    params = gin.make_params(rng, cfg)
    table_addr, node_refs, edge_refs = built.tables(
        params["node_tables"], params["edge_tables"], cfg.width, gin.EDGE_ROW_WORDS,
        gin.NODE_GROUPS)
    setup = gin.place(built, rng, cfg, params=params, table_addr=table_addr)

    # GCN rows at the same table bases, with a table configuration of their own
    gcn_cfg = gcn.GcnConfig(graph_output=False)
    gcn_params = gcn.make_params(rng, gcn_cfg)
    gcn_rows = 64 * ceil_div(gcn_cfg.node_width, 32)
    for (base, _), rows in zip(node_refs, gcn_params["node_tables"]):
        for code, row in enumerate(rows):
            padded = np.zeros(gcn_rows // 2, dtype=np.int64)
            padded[:len(row)] = row
            built.memory.write(base + code * gcn_rows, padded.astype("<i2").tobytes())
    for (base, _), rows in zip(edge_refs, gcn_params["edge_tables"]):
        for code, row in enumerate(rows):
            built.memory.write(base + code * 64 * gcn.EDGE_ROW_WORDS, row.astype("<i2").tobytes())
    gcn_table = built.place(lay.encode_table_cfg(
        len(node_refs), len(edge_refs), len(gcn.NODE_GROUPS), gcn_cfg.node_width,
        gcn.EDGE_ROW_WORDS, gcn.NODE_GROUPS, node_refs, edge_refs))
    layer_images = gcn.images(rng, gcn_cfg, gcn_params)[:2]
    weight_base, offsets = built.weights(layer_images)
    text = gcn.program_text(gcn_cfg, layer_images, offsets)
    program = asm.assemble(text)[0]
    gcn_job = gcn_setup.GcnJob(gcn_cfg, gcn_params, gcn_table, weight_base,
                               built.program(program), program,
                               64 * 64 * ceil_div(gcn_cfg.hidden, 32), text)

    batch = molecules(rng, 6, 4, 40)
    built.enable()
    gcn_setup.submit(built, gcn_job, batch, generation=1)
    built.wait(1)

    # Rewrite every row with the GIN tables, then run GIN under a new generation
    row_bytes = 64 * cfg.wpn
    for (base, _), rows in zip(node_refs, params["node_tables"]):
        for code, row in enumerate(rows):
            built.poke(base + code * row_bytes, row.astype("<i2").tobytes())
    for (base, _), rows in zip(edge_refs, params["edge_tables"]):
        for code, row in enumerate(rows):
            built.poke(base + code * 64 * gin.EDGE_ROW_WORDS, row.astype("<i2").tobytes())
    submit(built, setup, batch, node_level=True, generation=2)
    submit(built, setup, list(reversed(batch)), node_level=True, generation=2)
    built.wait(3)
    return finish(built, 2)


@case
def gin_fused_bn(seed):
    """GIN with the batch norm as the first linear layer's bypass update, which writes the
    pass's own GEMM input region and must be refused, between two runs of the program
    that applies it in place."""
    built = new_case("gin_fused_bn", seed)
    rng = gcn_setup.rng_for(seed, 46)
    cfg = gin_config(rng, graph_output=False)
    params = gin.make_params(rng, cfg)
    in_place = gin.place(built, rng, cfg, params=params)
    fused = gin.place(built, rng, replace(cfg, fused_batch_norm=True), params=params,
                      table_addr=in_place.table_addr)
    batch = molecules(rng, 6, 4, 40)
    built.enable()
    submit(built, in_place, batch, node_level=True)
    refused = submit(built, fused, batch, node_level=True)
    assert refused.code == lay.ERR_PROGRAM_FORMAT, f"model gives {refused.code:#x}"
    submit(built, in_place, list(reversed(batch)), node_level=True)
    built.wait(3)
    return finish(built, 1)


# Cache-hit workload of the specification


def skewed_codes(rng, count, vocabs, common):
    """Codes that take one value with probability 0.95 and the others uniformly."""
    if count == 1:
        return [_skewed_code(rng, vocabs, common)]
    codes = np.zeros((count, len(vocabs)), dtype=np.int64)
    for attr, vocab in enumerate(vocabs):
        others = (common[attr] + rng.integers(1, vocab, size=count)) % vocab
        codes[:, attr] = np.where(rng.random(count) < 0.95, common[attr], others)
    return codes


def _skewed_code(rng, vocabs, common):
    """One row of skewed_codes, with the same draws in the same order."""
    row = []
    for attr, vocab in enumerate(vocabs):
        other = (common[attr] + int(rng.integers(1, vocab, size=1)[0])) % vocab
        row.append(common[attr] if rng.random(1)[0] < 0.95 else other)
    return row


def workload_graph(rng, nodes, node_common, edge_common, name):
    graph = gcn_setup.molecule(rng, nodes, name=name)
    graph.node_codes[:, :len(gin.NODE_VOCABS)] = skewed_codes(rng, nodes, gin.NODE_VOCABS,
                                                              node_common)

    # Both directions of a bond carry the same codes
    bonds = {}
    for edge, (u, v) in enumerate(graph.edge_list()):
        key = (min(u, v), max(u, v))
        if key not in bonds:
            bonds[key] = skewed_codes(rng, 1, gin.EDGE_VOCABS, edge_common)[0]
        graph.edge_codes[edge, :len(gin.EDGE_VOCABS)] = bonds[key]
    if graph.slots_used(3) > 32:
        graphs.limit_edge_combinations(graph, gin.EDGE_VOCABS, 32)
    graph.num_slots = graph.slots_used(3) if graph.edges else 0
    return graph


def workload(rng, count):
    node_common = [int(rng.integers(0, vocab)) for vocab in gin.NODE_VOCABS]
    edge_common = [int(rng.integers(0, vocab)) for vocab in gin.EDGE_VOCABS]
    return [workload_graph(rng, int(rng.integers(10, 41)), node_common, edge_common,
                           f"workload {index}") for index in range(count)]


@case
def gin_batch(seed):
    """The five-layer GIN batch of 1,024 graphs, with the counters read at the end."""
    built = new_case("gin_batch", seed)
    built.settings["max_cycles"] = 60_000_000
    rng = gcn_setup.rng_for(seed, 45)
    setup = gin.place(built, rng, gin_config(rng))
    batch = workload(rng, 1024)
    built.enable()
    built.steps.append(f"regw {lay.REG_PERF_CTRL:x} 1")
    submit(built, setup, batch)
    built.wait(1)
    built.steps.append("perf")
    return finish(built, 1)
