"""Graphs and job placement shared by the GAT and PNA cases."""

import numpy as np

import pgn_gcn as gcn
import pgn_graphs as graphs
import pgn_layout as lay
import pgn_model as model_module
from pgn_bounded import Bounded
from pgn_layout import ERR_NONE


def hub_graph(rng, nodes, edges, hub, name=""):
    """Random edges plus an edge from every node, the hub itself included, into the hub."""
    pairs = {(u, hub) for u in range(nodes)}
    candidates = [(u, v) for u in range(nodes) for v in range(nodes) if v != hub and u != v]
    chosen = rng.choice(len(candidates), size=edges - len(pairs), replace=False)
    pairs |= {candidates[i] for i in chosen}
    graph = graphs.build(rng, nodes, sorted(pairs), gcn.NODE_VOCABS, gcn.EDGE_VOCABS, name=name)
    if graph.slots_used(3) > 32:
        graphs.limit_edge_combinations(graph, gcn.EDGE_VOCABS, 32)
    graph.num_slots = graph.slots_used(3)
    return graph


def submit(case, setup, graph_list, ring=0, **options):
    fields = case.job(setup["program_addr"], setup["table_addr"], setup["weight_base"],
                      graph_list, options.pop("stride", setup["stride"]), **options)
    return case.submit(fields, ring=ring), fields


def decode(words, rows, per_row, base):
    values = np.zeros((rows, 32 * per_row), dtype=np.int64)
    for row in range(rows):
        for word in range(per_row):
            data = words[base + 64 * (row * per_row + word)]
            values[row, 32 * word:32 * word + 32] = np.frombuffer(data, dtype="<i2")
    return values


class LayerTrace:
    """Each graph's layer outputs, taken from the bit-exact model as its passes run."""

    def __init__(self):
        self.rows = {}
        self.original = model_module.run_pass

    def __enter__(self):
        def traced(run, memory, program, index):
            self.original(run, memory, program, index)
            word = program.passes[index]
            if word["layer_end"]:
                key = run.graph["rowptr_addr"]
                self.rows.setdefault(key, []).append(run.regions[word["out_region"]].copy())
        model_module.run_pass = traced
        return self

    def __exit__(self, *exc):
        model_module.run_pass = self.original


def _within(fixed, value, bound):
    error = np.abs(fixed - value)
    with np.errstate(divide="ignore", invalid="ignore"):
        ratio = np.where(bound > 0, error / bound, np.where(error > 0, np.inf, 0.0))
    return error, ratio


def compare(setup, model, batch, expect, descs, trace, label):
    """Each layer from the model's own input within its bound, and the whole program."""
    lsb = 2.0 ** -model.FEATURE_BITS
    width = setup["width"]
    per_row = -(-width // 32)
    params, cfg = setup["params"], setup["cfg"]
    failures = 0
    worst = {"layer": [0.0, 0.0], "whole": [0.0, 0.0]}
    for graph, desc, result in zip(batch, descs, expect.graphs):
        outcome = result.outcomes[0]
        if outcome.code != ERR_NONE or outcome.flag:
            print(f"  FAIL {label} {graph.name}: code {outcome.code:#x}, overflow {outcome.flag}")
            failures += 1
            continue
        fixed = decode(result.words, graph.nodes, per_row, result.out_low)[:, :width] * lsb
        layers = trace.rows[desc["rowptr_addr"]]
        checks = []
        h = model.encodings(graph, params, cfg)
        for layer, rows in enumerate(layers):
            out = rows[:, :width] * lsb
            bounded = model.layer_bounded(graph, params, cfg, layer, Bounded(h))
            checks.append(("layer", f"layer {layer}", out, model.layer_value(
                graph, params, cfg, layer, h), bounded))
            h = out
        if not np.array_equal(h, fixed):
            print(f"  FAIL {label} {graph.name}: traced output differs from the written one")
            failures += 1

        # The bound carried through every layer exceeds the values, so the whole program's
        # error is reported without a bound
        reference = model.forward(graph, params, cfg)
        worst["whole"][0] = max(worst["whole"][0], float(np.max(np.abs(fixed - reference))) / lsb)
        worst["whole"][1] = max(worst["whole"][1], float(np.max(np.abs(reference))) / lsb)
        for kind, name, out, value, bounded in checks:
            mapping = float(np.max(np.abs(bounded.value - value)))
            if mapping > 1e-9 * max(1.0, float(np.max(np.abs(value)))):
                print(f"  FAIL {label} {graph.name} {name}: pass values differ from the layer "
                      f"by {mapping:.3g}")
                failures += 1
            error, ratio = _within(out, value, bounded.bound)
            worst[kind][0] = max(worst[kind][0], float(np.max(error)) / lsb)
            worst[kind][1] = max(worst[kind][1], float(np.max(ratio)))
            if np.any(error > bounded.bound * (1 + 1e-9) + 1e-12):
                index = np.unravel_index(np.argmax(error - bounded.bound), error.shape)
                print(f"  FAIL {label} {graph.name} {name}: error {error[index]:.6g} above "
                      f"bound {bounded.bound[index]:.6g} at {index}")
                failures += 1
    return failures, worst


def submit_checked(case, setup, model, graph_list, label, ring=0, **options):
    """Submit a job, then hold every valid graph of it to the float64 layers."""
    with LayerTrace() as trace:
        expect, fields = submit(case, setup, graph_list, ring, **options)
    descs = [lay.decode_graph(case.memory.read(fields["graph_desc_addr"] + 64 * index, 64))
             for index in range(len(graph_list))]
    failures, worst = compare(setup, model, graph_list, expect, descs, trace, label)
    print(f"{label}: {len(graph_list)} graphs against the float64 layers, {failures} failures, "
          f"largest error {worst['layer'][0]:.2f} LSB in a layer, at {worst['layer'][1]:.3f} "
          f"of its bound")
    if failures:
        raise AssertionError(f"{label}: the bit-exact model leaves the float64 bound")
    return expect, fields, worst
