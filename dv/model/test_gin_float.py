#!/usr/bin/env python3
"""GIN and GIN-VN on the bit-exact model against the float64 layers, layer by layer."""

import argparse
import sys
import time
from dataclasses import replace

import numpy as np

import gcn_setup
import pgn_asm as asm
import pgn_case
import pgn_gin as gin
from pgn_layout import ERR_NONE

MODELS = {
    "GIN": {"virtual_node": False},
    "GIN-VN sum": {"virtual_node": True, "vn_pool": "sum"},
    "GIN-VN mean": {"virtual_node": True, "vn_pool": "mean"},
}


def decode(words, rows, per_row, base):
    values = np.zeros((rows, 32 * per_row), dtype=np.int64)
    for row in range(rows):
        for word in range(per_row):
            data = words[base + 64 * (row * per_row + word)]
            values[row, 32 * word:32 * word + 32] = np.frombuffer(data, dtype="<i2")
    return values


def graph_batch(rng, count):
    """Molecules of 2 to 64 nodes and the corner cases, on one seed."""
    batch = [
        gcn_setup.isolated(rng, 1, name="one node"),
        gcn_setup.isolated(rng, 12, name="no edges"),
        gcn_setup.isolated(rng, 20, [(0, 1), (1, 0), (2, 3), (5, 3)], name="isolated nodes"),
        gcn_setup.star(rng, 64, 0, name="star"),
        gcn_setup.molecule(rng, 64, name="molecule 64"),
    ]
    while len(batch) < count:
        nodes = int(rng.integers(2, 65))
        batch.append(gcn_setup.molecule(rng, nodes, name=f"molecule {nodes}"))
    return batch


class Worst:
    def __init__(self):
        self.ratio = 0.0
        self.lsb = 0.0

    def add(self, error, bound, lsb):
        self.ratio = max(self.ratio, float(np.max(error / bound)))
        self.lsb = max(self.lsb, float(np.max(error)) / lsb)


def compare(name, fixed, reference, worst, lsb):
    """Failures of one comparison, each printed."""
    error = np.abs(fixed - reference.value)
    worst.add(error, reference.bound, lsb)
    if np.any(error > reference.bound * (1 + 1e-9) + 1e-12):
        index = np.unravel_index(np.argmax(error - reference.bound), error.shape)
        print(f"  FAIL {name}: error {error[index]:.6g} above bound "
              f"{reference.bound[index]:.6g} at {index}")
        return 1
    return 0


def check(seed, count, model):
    rng = np.random.default_rng([seed, 31])
    cfg = gin.formats(rng, gin.GinConfig(graph_output=True, **MODELS[model]))
    case = pgn_case.Case("float", seed)
    params = gin.make_params(rng, cfg)
    table_addr, _, _ = case.tables(params["node_tables"], params["edge_tables"], cfg.width,
                                   gin.EDGE_ROW_WORDS, gin.NODE_GROUPS)
    layer_images = gin.images(rng, cfg, params)
    weight_base, offsets = case.weights(layer_images)
    batch = graph_batch(rng, count)

    # Run programs cut after each layer with node-level output, then the whole program
    results = []
    for layers in range(1, cfg.layers + 1):
        text = gin.program_text(replace(cfg, layers=layers, graph_output=False), layer_images,
                                offsets)
        program = case.program(asm.assemble(text)[0])
        fields = case.job(program, table_addr, weight_base, batch, 64 * 64 * cfg.wpn)
        results.append(case.submit(fields))
    program = case.program(asm.assemble(gin.program_text(cfg, layer_images, offsets))[0])
    fields = case.job(program, table_addr, weight_base, batch, 64)
    results.append(case.submit(fields))

    # Stop after each layer's virtual node and write the graph vector
    vectors = []
    for layers in range(1, cfg.layers + 1 if cfg.virtual_node else 1):
        text = gin.program_text(replace(cfg, layers=layers), layer_images, offsets,
                                vector_output=True)
        program = case.program(asm.assemble(text)[0])
        fields = case.job(program, table_addr, weight_base, batch, 64 * cfg.wpn)
        vectors.append(case.submit(fields))

    lsb = 2.0 ** -cfg.feature_bits
    failures = 0
    layer_worst = Worst()
    readout_worst = Worst()
    vector_worst = Worst()
    total_worst = Worst()
    for index, graph in enumerate(batch):
        outcomes = [result.graphs[index].outcomes[0] for result in results + vectors]
        if any(outcome.code != ERR_NONE or outcome.flag for outcome in outcomes):
            print(f"  FAIL {graph.name}: codes {[o.code for o in outcomes]}, "
                  f"overflow {[o.flag for o in outcomes]}")
            failures += 1
            continue

        # Each layer from the model's own input
        rows = []
        for result in results[:-1]:
            graph_result = result.graphs[index]
            rows.append(decode(graph_result.words, graph.nodes, cfg.wpn,
                               graph_result.out_low)[:, :cfg.width] * lsb)
        h = gin.encodings(graph, params, cfg)
        failed = 0
        for layer in range(cfg.layers):
            vn = None
            if cfg.virtual_node:
                graph_result = vectors[layer].graphs[index]
                fixed = decode(graph_result.words, 1, cfg.wpn, graph_result.out_low)
                fixed = fixed[:, :cfg.width] * lsb
                failed += compare(f"{graph.name} virtual node {layer}", fixed,
                                  gin.virtual_node(graph, h, params, cfg, layer), vector_worst,
                                  lsb)
                vn = gin.Bounded(fixed, 0.0)
            reference = gin.gin_layer(graph, h, params, cfg, layer, vn)
            failed += compare(f"{graph.name} layer {layer}", rows[layer], reference,
                              layer_worst, lsb)
            h = gin.Bounded(rows[layer], 0.0)

        # Readout from the last layer, and the whole program for information
        graph_result = results[-1].graphs[index]
        out = decode(graph_result.words, 1, 1, graph_result.out_low)[:, :cfg.out_width] * lsb
        failed += compare(f"{graph.name} readout", out, gin.readout(graph, h, params, cfg),
                          readout_worst, lsb)
        whole = gin.float_model(graph, params, cfg)
        total_worst.lsb = max(total_worst.lsb, float(np.max(np.abs(out - whole.value))) / lsb)
        failures += bool(failed)
    pool = f" pool shift={cfg.pool_shift}" if cfg.vn_pool == "sum" and cfg.virtual_node else ""
    print(f"test_gin_float: seed {seed}, {model}, Q formats f={cfg.feature_bits} "
          f"w={cfg.weight_bits} eps={cfg.eps_bits} scale={cfg.scale_bits}{pool}, "
          f"{len(batch)} graphs, {failures} failures")
    vector = f"virtual node {vector_worst.lsb:.2f} LSB at {vector_worst.ratio:.3f}, " \
        if cfg.virtual_node else ""
    print(f"  largest layer error {layer_worst.lsb:.2f} LSB at {layer_worst.ratio:.3f} of the "
          f"bound, {vector}readout {readout_worst.lsb:.2f} LSB at {readout_worst.ratio:.3f}, "
          f"whole program {total_worst.lsb:.2f} LSB (not bounded)")
    return failures, len(batch)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seeds", type=int, nargs="*", default=[1, 2, 3])
    parser.add_argument("--graphs", type=int, default=8)
    args = parser.parse_args()
    start = time.time()
    failures = 0
    total = 0
    for seed in args.seeds:
        for model in MODELS:
            failed, count = check(seed, args.graphs, model)
            failures += failed
            total += count
    print(f"test_gin_float: {time.time() - start:.1f} s")
    print(f"{total - failures} passed, {failures} failed")
    print(f"RESULT: FAIL ({failures} errors)" if failures else "RESULT: PASS")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
