"""Top-level GAT and PNA cases."""

import gat_pna_setup as setup_tools
import gcn_setup
import pgn_gat as gat
import pgn_gcn as gcn
import pgn_pna as pna
from gen_case import case, finish, new_case


def _molecules(rng, sizes, prefix="molecule"):
    return [gcn_setup.molecule(rng, int(n), name=f"{prefix} {n}") for n in sizes]


def _place(built, rng, model, batch, **overrides):
    """Parameters drawn for the seed, GAT scores scaled on the batch, all placed."""
    cfg = model.random_config(rng, **overrides)
    params = model.make_params(rng, cfg)
    if model is gat:
        gat.calibrate(params, cfg, batch)
    return model.place(built, rng, cfg, params)


def _no_overflow(expect, batch):
    for graph, result in zip(batch, expect.graphs):
        outcome = result.outcomes[0]
        assert outcome.code == 0 and outcome.flag is False, graph.name


def _mixed_sizes(rng, count):
    """Molecules of 1 to 64 nodes, small ones often, so that pairs share an engine."""
    sizes = [1, 2, 5, 64, 33, 31] + [int(rng.integers(3, 30)) for _ in range(count - 6)]
    batch = _molecules(rng, sizes)
    batch.append(gcn_setup.random_graph(rng, 40, 300, name="random 40"))
    return batch


@case
def gat_molecules(seed):
    """GAT on molecules of 1 to 64 nodes, many of them paired on an engine."""
    built = new_case("gat_molecules", seed)
    rng = gcn_setup.rng_for(seed, 201)
    batch = _mixed_sizes(rng, 14)
    setup = _place(built, rng, gat, batch)
    built.enable()
    expect, _, _ = setup_tools.submit_checked(built, setup, gat, batch, "gat_molecules")
    _no_overflow(expect, batch)
    built.wait(1)
    return finish(built, 1)


def _same_words(first, second):
    """Whether two runs of one graph wrote the same output and flag."""
    left = [first.words[addr] for addr in sorted(first.words)]
    right = [second.words[addr] for addr in sorted(second.words)]
    return left == right and [o.flag for o in first.outcomes] == [o.flag for o in second.outcomes]


@case
def pna_molecules(seed):
    """PNA on molecules of 1 to 64 nodes, many of them paired on an engine, and two of
    them again alone."""
    built = new_case("pna_molecules", seed)
    rng = gcn_setup.rng_for(seed, 202)
    batch = _mixed_sizes(rng, 10)
    setup = _place(built, rng, pna, batch)
    built.enable()
    expect, _, _ = setup_tools.submit_checked(built, setup, pna, batch, "pna_molecules")
    _no_overflow(expect, batch)

    # A small graph and the 64-node one, each in a job of its own
    solo = [1, 3]
    for index in solo:
        alone, _ = setup_tools.submit(built, setup, [batch[index]])
        assert _same_words(alone.graphs[0], expect.graphs[index]), batch[index].name
    built.wait(1 + len(solo))
    return finish(built, 1)


@case
def pna_empty(seed):
    """Graphs without edges next to normal partners under PNA, where log(d + 1) is 0."""
    built = new_case("pna_empty", seed)
    rng = gcn_setup.rng_for(seed, 203)
    batch = [
        gcn_setup.isolated(rng, 20, name="20 nodes without edges"),
        gcn_setup.molecule(rng, 30, name="partner molecule 30"),
        gcn_setup.isolated(rng, 1, name="one node"),
        gcn_setup.molecule(rng, 12, name="partner molecule 12"),
        gcn_setup.isolated(rng, 64, name="64 nodes without edges"),
        gcn_setup.isolated(rng, 24, [(0, 1), (1, 0), (2, 3), (5, 3), (23, 4)],
                           name="isolated nodes"),
        gcn_setup.molecule(rng, 40, name="partner molecule 40"),
    ]
    setup = _place(built, rng, pna, batch)
    built.enable()
    expect, _, _ = setup_tools.submit_checked(built, setup, pna, batch, "pna_empty")
    _no_overflow(expect, batch)
    built.wait(1)
    return finish(built, 1)


def _hub_batch(rng):
    return [
        gcn_setup.star(rng, 64, 0, name="star into node 0"),
        gcn_setup.star(rng, 64, 63, name="star into node 63"),
        setup_tools.hub_graph(rng, 64, 1024, 17, name="1,024 edges, node 17 from every node"),
        gcn_setup.star(rng, 9, 4, name="small star"),
    ]


def _pna_hub_batch(rng):
    """Stars and a hub graph small enough to keep the 30 PNA passes short."""
    return [
        gcn_setup.star(rng, 64, 63, name="star into node 63"),
        setup_tools.hub_graph(rng, 48, 400, 17, name="400 edges, node 17 from every node"),
        gcn_setup.star(rng, 9, 4, name="small star"),
    ]


@case
def gat_hub(seed):
    """GAT with one node receiving an edge from every node."""
    built = new_case("gat_hub", seed)
    rng = gcn_setup.rng_for(seed, 204)
    batch = _hub_batch(rng)
    setup = _place(built, rng, gat, batch)
    built.enable()
    expect, _, _ = setup_tools.submit_checked(built, setup, gat, batch, "gat_hub")
    _no_overflow(expect, batch)
    built.wait(1)
    return finish(built, 1)


@case
def pna_hub(seed):
    """PNA with one node receiving an edge from every node."""
    built = new_case("pna_hub", seed)
    rng = gcn_setup.rng_for(seed, 205)
    batch = _pna_hub_batch(rng)
    setup = _place(built, rng, pna, batch)
    built.enable()
    expect, _, _ = setup_tools.submit_checked(built, setup, pna, batch, "pna_hub")
    _no_overflow(expect, batch)
    built.wait(1)
    return finish(built, 1)


@case
def gat_large_logits(seed):
    """GAT logits far above ln 2, where exp in Q1.14 would saturate without the maximum."""
    built = new_case("gat_large_logits", seed)
    rng = gcn_setup.rng_for(seed, 206)
    batch = _molecules(rng, (18, 27, 9, 40)) + [gcn_setup.star(rng, 24, 5, name="star")]
    setup = _place(built, rng, gat, batch, score_target=7.0)
    largest = max(gat.largest_logit(graph, setup["params"], setup["cfg"])[0] for graph in batch)
    print(f"gat_large_logits: largest logit {largest:.2f}, exp saturates Q1.14 above 0.69")
    assert largest > 8.0, largest
    built.enable()
    expect, _, _ = setup_tools.submit_checked(built, setup, gat, batch, "gat_large_logits")
    _no_overflow(expect, batch)
    built.wait(1)
    return finish(built, 1)


@case
def mixed_models(seed):
    """One job each of GCN, GAT and PNA on the same graphs, on both rings."""
    built = new_case("mixed_models", seed)
    rng = gcn_setup.rng_for(seed, 207)
    batch = _molecules(rng, (7, 22, 15, 36, 3, 28))
    gcn_job = gcn_setup.place(built, rng, gcn.GcnConfig(graph_output=False))
    gat_job = _place(built, rng, gat, batch)
    pna_job = _place(built, rng, pna, batch)
    built.enable()
    gcn_setup.submit(built, gcn_job, batch)
    setup_tools.submit_checked(built, gat_job, gat, batch, "mixed_models GAT", ring=1)
    setup_tools.submit_checked(built, pna_job, pna, batch, "mixed_models PNA")

    # A GIN job joins here once its program is placed like the others
    built.wait(3)
    return finish(built, 1)



@case
def pna_star_layer(seed):
    """One PNA layer on a 64-node star."""
    built = new_case("pna_star_layer", seed)
    rng = gcn_setup.rng_for(seed, 205)
    batch = [gcn_setup.star(rng, 64, 0, name="star into node 0")]
    setup = _place(built, rng, pna, batch, layers=1)
    built.enable()
    expect, _, _ = setup_tools.submit_checked(built, setup, pna, batch, "pna_star_layer")
    _no_overflow(expect, batch)
    built.wait(1)
    return finish(built, 1)
