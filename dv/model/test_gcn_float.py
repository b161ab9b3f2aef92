#!/usr/bin/env python3
"""GCN program on the bit-exact model against the float64 GCN layer, within the error bound."""

import argparse
import sys
import time

import numpy as np

import gcn_setup
import pgn_case
import pgn_gcn as gcn
from pgn_layout import ERR_NONE


def decode(words, rows, per_row, base):
    values = np.zeros((rows, 32 * per_row), dtype=np.int64)
    for row in range(rows):
        for word in range(per_row):
            data = words[base + 64 * (row * per_row + word)]
            values[row, 32 * word:32 * word + 32] = np.frombuffer(data, dtype="<i2")
    return values


def graph_batch(rng, count):
    """Random molecules and the corner cases, on one seed."""
    batch = [
        gcn_setup.isolated(rng, 1, name="one node"),
        gcn_setup.isolated(rng, 12, name="no edges"),
        gcn_setup.isolated(rng, 20, [(0, 1), (1, 0), (2, 3), (5, 3)], name="isolated nodes"),
        gcn_setup.star(rng, 64, 0, name="star"),
        gcn_setup.random_graph(rng, 64, 1024, name="64 nodes, 1024 edges"),
    ]
    while len(batch) < count:
        nodes = int(rng.integers(2, 65))
        if rng.random() < 0.7:
            batch.append(gcn_setup.molecule(rng, nodes, name=f"molecule {nodes}"))
        else:
            edges = int(rng.integers(0, min(1024, nodes * (nodes - 1)) + 1))
            batch.append(gcn_setup.random_graph(rng, nodes, edges, name=f"random {nodes}"))
    return batch


def check(seed, count, graph_output):
    rng = np.random.default_rng(seed)
    cfg = gcn.GcnConfig(graph_output=graph_output)
    case = pgn_case.Case("float", seed)
    setup = gcn_setup.place(case, rng, cfg)
    batch = graph_batch(rng, count)
    expect, fields = gcn_setup.submit(case, setup, batch)
    lsb = 2.0 ** -gcn.FEATURE_BITS
    failures = 0
    worst_ratio = 0.0
    worst_lsb = 0.0
    for graph, result in zip(batch, expect.graphs):
        outcome = result.outcomes[0]
        if outcome.code != ERR_NONE or outcome.flag:
            print(f"  FAIL {graph.name}: code {outcome.code:#x}, overflow {outcome.flag}")
            failures += 1
            continue
        rows = 1 if graph_output else graph.nodes
        width = cfg.out_width if graph_output else cfg.hidden
        per_row = -(-width // 32)
        fixed = decode(result.words, rows, per_row, result.out_low)[:, :width] * lsb
        reference = gcn.float_model(graph, setup.params, cfg)
        error = np.abs(fixed - reference.value)
        ratio = float(np.max(error / reference.bound))
        worst_ratio = max(worst_ratio, ratio)
        worst_lsb = max(worst_lsb, float(np.max(error)) / lsb)
        if np.any(error > reference.bound * (1 + 1e-9) + 1e-12):
            index = np.unravel_index(np.argmax(error - reference.bound), error.shape)
            print(f"  FAIL {graph.name}: error {error[index]:.6g} above bound "
                  f"{reference.bound[index]:.6g} at {index}")
            failures += 1
    kind = "graph-level" if graph_output else "node-level"
    print(f"test_gcn_float: seed {seed}, {kind}, {len(batch)} graphs, {failures} failures, "
          f"largest error {worst_lsb:.2f} LSB, largest error / bound {worst_ratio:.3f}")
    return failures, len(batch)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seeds", type=int, nargs="*", default=[1, 2, 3])
    parser.add_argument("--graphs", type=int, default=24)
    args = parser.parse_args()
    start = time.time()
    failures = 0
    total = 0
    for seed in args.seeds:
        for graph_output in (False, True):
            failed, count = check(seed, args.graphs, graph_output)
            failures += failed
            total += count
    print(f"test_gcn_float: {time.time() - start:.1f} s")
    print(f"{total - failures} passed, {failures} failed")
    print(f"RESULT: FAIL ({failures} errors)" if failures else "RESULT: PASS")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
