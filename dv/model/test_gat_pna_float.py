#!/usr/bin/env python3
"""GAT and PNA programs on the bit-exact model against their float64 layers, within the bound."""

import argparse
import sys
import time

import numpy as np

import gcn_setup
import pgn_case
import pgn_gat as gat
import pgn_pna as pna
import pgn_layout as lay
from gat_pna_setup import LayerTrace, compare, hub_graph, submit

MODELS = {"gat": gat, "pna": pna}


def graph_batch(rng, count):
    """Molecules, random graphs and the corner cases, on one seed."""
    batch = [
        gcn_setup.isolated(rng, 1, name="one node"),
        gcn_setup.isolated(rng, 12, name="no edges"),
        gcn_setup.isolated(rng, 20, [(0, 1), (1, 0), (2, 3), (5, 3)], name="isolated nodes"),
        gcn_setup.star(rng, 64, 0, name="star"),
        hub_graph(rng, 64, 1024, 17, name="1,024 edges, node 17 receiving from every node"),
    ]
    while len(batch) < count:
        nodes = int(rng.integers(2, 65))
        if rng.random() < 0.7:
            batch.append(gcn_setup.molecule(rng, nodes, name=f"molecule {nodes}"))
        else:
            edges = int(rng.integers(0, min(1024, nodes * (nodes - 1)) + 1))
            batch.append(gcn_setup.random_graph(rng, nodes, edges, name=f"random {nodes}"))
    return batch


def check(name, seed, count, large_logits=False):
    model = MODELS[name]
    rng = np.random.default_rng([seed, 101 if name == "gat" else 102])
    cfg = model.random_config(rng)
    batch = graph_batch(rng, count)
    params = model.make_params(rng, cfg)
    if name == "gat":
        target = 7.0 if large_logits else cfg.score_target
        model.calibrate(params, cfg, batch, target)
    case = pgn_case.Case("float", seed)
    setup = model.place(case, rng, cfg, params)
    label = f"{name}{' large logits' if large_logits else ''}"
    with LayerTrace() as trace:
        expect, fields = submit(case, setup, batch)
    descs = [lay.decode_graph(case.memory.read(fields["graph_desc_addr"] + 64 * index, 64))
             for index in range(len(batch))]
    failures, worst = compare(setup, model, batch, expect, descs, trace, label)
    extra = ""
    if name == "gat":
        largest = max(model.largest_logit(graph, params, cfg)[0] for graph in batch)
        extra = f", largest logit {largest:.2f}"
    print(f"test_gat_pna_float: {label}, seed {seed}, {len(batch)} graphs, {failures} failures, "
          f"largest error {worst['layer'][0]:.2f} LSB in a layer, at {worst['layer'][1]:.3f} of "
          f"its bound, largest error at the output {worst['whole'][0]:.1f} LSB of values up to "
          f"{worst['whole'][1]:.0f} LSB{extra}")
    return failures, len(batch)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seeds", type=int, nargs="*", default=[1, 2, 3])
    parser.add_argument("--graphs", type=int, default=16)
    parser.add_argument("--models", nargs="*", default=["gat", "pna"])
    args = parser.parse_args()
    start = time.time()
    failures = 0
    total = 0
    for seed in args.seeds:
        for name in args.models:
            runs = [False, True] if name == "gat" else [False]
            for large in runs:
                failed, count = check(name, seed, args.graphs, large)
                failures += failed
                total += count
    print(f"test_gat_pna_float: {time.time() - start:.1f} s")
    print(f"{total - failures} passed, {failures} failed")
    print(f"RESULT: FAIL ({failures} errors)" if failures else "RESULT: PASS")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
