#!/usr/bin/env python3
"""Write the files of one top-level test case: memory image, host steps, expected results."""

import argparse
import os
import sys
import time

# Keep the matrix library to one thread before it loads. The model's products are small,
# and its large jobs run in worker processes of their own.
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")

import numpy as np  # noqa: E402

import gcn_setup
import pgn_asm as asm
import pgn_case
import pgn_gcn as gcn
import pgn_graphs as graphs
import pgn_layout as lay
import pgn_model as model
from pgn_layout import ceil_div

CASES = {}

# Shipped size of the block
SHIPPED_ENGINES = 8
SHIPPED_MPUS = 8

# Cases that hold only at the shipped size: expiries aimed at cycles measured on it, a wave
# on every one of its engines, and the batch on which the performance targets are set.
# Their outputs do not depend on the size, but their checks of timing do.
SHIPPED_SIZE_CASES = {
    "wdog_compute_mid_chunk",
    "wdog_flush_contention",
    "wdog_in_place",
    "wdog_late_fill_same_slot",
    "mshr_held_fill",
    "lead_mid_job",
    "gin_batch",
    "gin_batch_128",
}

# Case modules import this one by name, so run as a script it must also be that module
if __name__ == "__main__":
    sys.modules.setdefault("gen_case", sys.modules[__name__])


def case(function):
    CASES[function.__name__] = function
    return function


# Graph faults


def bad_rowptr_start(graph):
    graph.rowptr = graph.rowptr.copy()
    graph.rowptr[0] = 1
    return graph


def bad_rowptr_order(graph):
    rows = [u for u in range(1, graph.nodes) if graph.rowptr[u + 1] > graph.rowptr[u - 1]]
    node = rows[len(rows) // 2]
    graph.rowptr = graph.rowptr.copy()
    graph.rowptr[node] = graph.rowptr[node + 1] + 1
    return graph


def bad_rowptr_end(graph):
    graph.rowptr = graph.rowptr.copy()
    graph.rowptr[graph.nodes] += 1
    return graph


def _row_with(graph, count):
    for node in range(graph.nodes):
        if graph.rowptr[node + 1] - graph.rowptr[node] >= count:
            return node
    raise ValueError("no row with enough edges")


def bad_col_range(graph):
    node = _row_with(graph, 1)
    graph.colidx = graph.colidx.copy()
    graph.colidx[graph.rowptr[node + 1] - 1] = graph.nodes + 3
    return graph


def bad_col_order(graph):
    node = _row_with(graph, 2)
    graph.colidx = graph.colidx.copy()
    first = graph.rowptr[node]
    graph.colidx[first + 1] = graph.colidx[first]
    return graph


def bad_node_code(graph):
    graph.node_codes = graph.node_codes.copy()
    graph.node_codes[graph.nodes // 2, 3] = gcn.NODE_VOCABS[3]
    return graph


def bad_edge_code(graph):
    graph.edge_codes = graph.edge_codes.copy()
    graph.edge_codes[graph.edges // 2, 1] = gcn.EDGE_VOCABS[1] + 2
    return graph


def bad_slot_overflow(graph):
    graph.num_slots = graph.slots_used(3) - 1
    return graph


DESCRIPTOR_FAULTS = {
    "node_count_zero": lambda g: _override(g, num_nodes=0),
    "node_count_high": lambda g: _override(g, num_nodes=65),
    "edge_count": lambda g: _override(g, num_edges=1025),
    "slot_count": lambda g: _override(g, num_slots=33),
}

CONTENT_FAULTS = {
    "rowptr_start": bad_rowptr_start,
    "rowptr_order": bad_rowptr_order,
    "rowptr_end": bad_rowptr_end,
    "col_range": bad_col_range,
    "col_order": bad_col_order,
    "node_code": bad_node_code,
    "edge_code": bad_edge_code,
    "slot_overflow": bad_slot_overflow,
}


def _override(graph, **fields):
    graph.desc_override.update(fields)
    return graph


# Shared set-up


def new_case(name, seed, **options):
    built = pgn_case.Case(name, seed, **options)
    built.settings.update({"latency_max": 400, "aw_ready": 70, "w_ready": 70, "ar_ready": 70,
                           "r_valid": 85, "b_valid": 85, "r_interleave": 0})
    return built


def place_gcn(built, rng, cfg):
    setup = gcn_setup.place(built, rng, cfg)
    return setup


def finish(built, expect_generation=None):
    built.final(lay.REG_IRQ_STATUS, 0, 0x3)
    if expect_generation is not None:
        built.final(lay.REG_GENERATION, expect_generation)

    # Whether a job that fails its checks starts an epoch is open, so count only clean runs
    if all(job.started for job in built.jobs):
        built.final(lay.REG_EPOCH, built.block.epoch_changes % 16, 0xF)
    return built


def submit_all(built, setup, graph_lists, rings=None, **options):
    results = []
    for index, graph_list in enumerate(graph_lists):
        ring = 0 if rings is None else rings[index]
        results.append(gcn_setup.submit(built, setup, graph_list, ring=ring, **options))
    return results


# Directed GCN cases


@case
def gcn_single(seed):
    """One graph, with a graph-level and a node-level output."""
    built = new_case("gcn_single", seed)
    rng = gcn_setup.rng_for(seed, 1)
    graph = gcn_setup.molecule(rng, 24, name="molecule")
    built.enable()
    for graph_output in (True, False):
        setup = place_gcn(built, rng, gcn.GcnConfig(graph_output=graph_output))
        gcn_setup.submit(built, setup, [graph])
    built.wait(2)
    return finish(built, 1)


@case
def gcn_window(seed):
    """More graphs than the look-ahead window, in sizes that pair."""
    built = new_case("gcn_window", seed)
    rng = gcn_setup.rng_for(seed, 2)
    setup = place_gcn(built, rng, gcn.GcnConfig(graph_output=False))
    batch = []
    for index in range(24):
        nodes = int(rng.integers(6, 33))
        if index % 3 == 2:
            batch.append(gcn_setup.random_graph(rng, nodes, int(rng.integers(0, 4 * nodes)),
                                                name=f"random {index}"))
        else:
            batch.append(gcn_setup.molecule(rng, nodes, name=f"molecule {index}"))

    # Two table rows whose sum saturates, used by every fourth graph only
    table = _table_refs(built, setup)
    row_bytes = 64 * ceil_div(setup.cfg.node_width, 32)
    loud = ((0, gcn.NODE_VOCABS[0] - 1), (1, gcn.NODE_VOCABS[1] - 1))
    for attr, code in loud:
        _reserve_codes(batch, node_code=(attr, code))
        built.memory.write(table["node_tables"][attr][0] + code * row_bytes + 6,
                           (30000).to_bytes(2, "little", signed=True))
    for graph in batch[::4]:
        for attr, code in loud:
            graph.node_codes[graph.nodes // 2, attr] = code
    built.enable()
    expect, _ = gcn_setup.submit(built, setup, batch)
    flags = [result.outcomes[0].flag for result in expect.graphs]
    assert flags == [index % 4 == 0 for index in range(len(batch))], flags
    built.wait(1)
    return finish(built, 1)


@case
def gcn_empty(seed):
    """Graphs without edges and with isolated nodes, which must not overflow."""
    built = new_case("gcn_empty", seed)
    rng = gcn_setup.rng_for(seed, 3)
    batch = [
        gcn_setup.isolated(rng, 1, name="one node"),
        gcn_setup.isolated(rng, 13, name="thirteen nodes"),
        gcn_setup.isolated(rng, 64, name="64 nodes"),
        gcn_setup.isolated(rng, 20, [(0, 1), (1, 0), (2, 3), (5, 3), (19, 4)], name="isolated"),
        gcn_setup.isolated(rng, 2, [(0, 1)], name="one edge"),
    ]
    built.enable()
    for graph_output in (False, True):
        setup = place_gcn(built, rng, gcn.GcnConfig(graph_output=graph_output))
        expect, _ = gcn_setup.submit(built, setup, batch)
        for graph in expect.graphs:
            assert graph.outcomes[0].code == 0 and graph.outcomes[0].flag is False
    built.wait(2)
    return finish(built, 1)


@case
def gcn_star(seed):
    """One node receiving every edge."""
    built = new_case("gcn_star", seed)
    rng = gcn_setup.rng_for(seed, 4)
    batch = [
        gcn_setup.star(rng, 64, 0, name="star into node 0"),
        gcn_setup.star(rng, 64, 63, name="star into node 63"),
        gcn_setup.star(rng, 33, 17, name="star into node 17"),
        gcn_setup.star(rng, 9, 8, name="small star"),
    ]
    built.enable()
    for graph_output in (False, True):
        setup = place_gcn(built, rng, gcn.GcnConfig(graph_output=graph_output))
        gcn_setup.submit(built, setup, batch)
    built.wait(2)
    return finish(built, 1)


@case
def gcn_full(seed):
    """64 nodes with 1,024 edges."""
    built = new_case("gcn_full", seed)
    rng = gcn_setup.rng_for(seed, 5)
    one_slot = gcn_setup.random_graph(rng, 64, 1024, name="one slot")
    one_slot.edge_codes[:, :3] = one_slot.edge_codes[0, :3]
    one_slot.num_slots = 1
    batch = [
        gcn_setup.random_graph(rng, 64, 1024, name="full A"),
        gcn_setup.random_graph(rng, 64, 1024, name="full B"),
        one_slot,
    ]
    for graph in batch[:2]:
        assert graph.edges == 1024 and graph.num_slots == 32
    built.enable()
    for graph_output in (False, True):
        setup = place_gcn(built, rng, gcn.GcnConfig(graph_output=graph_output))
        gcn_setup.submit(built, setup, batch)
    built.wait(2)
    return finish(built, 1)


@case
def gcn_widths(seed):
    """Widths that end inside a chunk, with a graph-level and a node-level output."""
    built = new_case("gcn_widths", seed)
    rng = gcn_setup.rng_for(seed, 17)
    batch = [gcn_setup.molecule(rng, int(n), name=f"molecule {n}") for n in (12, 27)]
    built.enable()
    for cfg in (gcn.GcnConfig(node_width=35, hidden=47, out_width=40, graph_output=True),
                gcn.GcnConfig(node_width=35, hidden=47, graph_output=False),
                gcn.GcnConfig(node_width=17, hidden=33, out_width=5, graph_output=True)):
        setup = place_gcn(built, rng, cfg)
        gcn_setup.submit(built, setup, batch)
    built.wait(3)
    return finish(built, 1)


@case
def gcn_order(seed):
    """The same graphs alone, together and in reverse order, on both rings."""
    built = new_case("gcn_order", seed)
    rng = gcn_setup.rng_for(seed, 6)
    setup = place_gcn(built, rng, gcn.GcnConfig(graph_output=False))
    batch = [gcn_setup.molecule(rng, int(n), name=f"molecule {n}") for n in (9, 30, 17, 41, 23, 12)]
    built.enable()
    lists = [[graph] for graph in batch[:3]] + [batch, list(reversed(batch))]
    submit_all(built, setup, lists, rings=[0, 0, 0, 1, 0])
    built.wait(len(lists))
    return finish(built, 1)


@case
def gcn_tables(seed):
    """Tables rewritten between jobs while the cache is warm, with a new generation."""
    built = new_case("gcn_tables", seed)
    rng = gcn_setup.rng_for(seed, 16)
    cfg = gcn.GcnConfig(graph_output=False)
    setup = place_gcn(built, rng, cfg)
    batch = [gcn_setup.molecule(rng, int(n), name=f"molecule {n}") for n in (14, 22, 9, 31)]
    built.enable()
    first, _ = gcn_setup.submit(built, setup, batch, generation=1)
    built.wait(1)

    # Rewrite every table row in place
    table = _table_refs(built, setup)
    fresh = gcn.make_params(rng, cfg)
    row_bytes = 64 * ceil_div(cfg.node_width, 32)
    for attr, rows in enumerate(fresh["node_tables"]):
        base = table["node_tables"][attr][0]
        for code, row in enumerate(rows):
            padded = np.zeros(row_bytes // 2, dtype=np.int64)
            padded[:len(row)] = row
            built.poke(base + code * row_bytes, padded.astype("<i2").tobytes())
    for attr, rows in enumerate(fresh["edge_tables"]):
        base = table["edge_tables"][attr][0]
        for code, row in enumerate(rows):
            built.poke(base + code * 64 * gcn.EDGE_ROW_WORDS, row.astype("<i2").tobytes())
    second, _ = gcn_setup.submit(built, setup, batch, generation=2)
    gcn_setup.submit(built, setup, list(reversed(batch)), generation=2)
    changed = sum(list(first.graphs[i].words.values()) != list(second.graphs[i].words.values())
                  for i in range(len(batch)))
    assert changed == len(batch), "rewritten tables must change every result"
    built.wait(3)
    return finish(built, 2)


# Errors


def _reserve_codes(graph_list, node_code=None, edge_code=None):
    """Keep a node or edge code for the fault graph alone."""
    for graph in graph_list:
        if node_code is not None:
            attr, code = node_code
            graph.node_codes[:, attr] = np.where(graph.node_codes[:, attr] == code, code - 1,
                                                 graph.node_codes[:, attr])
        if edge_code is not None and graph.edges:
            attr, code = edge_code
            deficit = max(graph.slots_used(3) - graph.num_slots, 0)
            graph.edge_codes[:, attr] = np.where(graph.edge_codes[:, attr] == code, code - 1,
                                                 graph.edge_codes[:, attr])
            graph.num_slots = graph.slots_used(3) - deficit


def _table_refs(built, setup):
    config = lay.decode_table_cfg(built.memory.read(setup.table_addr, 256))
    return config


@case
def gcn_graph_errors(seed):
    """Every graph-level error code next to valid graphs, then the valid graphs alone."""
    built = new_case("gcn_graph_errors", seed)
    rng = gcn_setup.rng_for(seed, 7)
    cfg = gcn.GcnConfig(graph_output=False)
    setup = place_gcn(built, rng, cfg)
    stride_nodes = 48
    stride = 64 * stride_nodes * ceil_div(cfg.hidden, 32)
    table = _table_refs(built, setup)
    node_row_bytes = 64 * ceil_div(cfg.node_width, 32)

    valid = [gcn_setup.molecule(rng, int(rng.integers(5, 40)), name=f"valid {i}")
             for i in range(10)]
    faults = {}
    for name, fault in list(DESCRIPTOR_FAULTS.items()) + list(CONTENT_FAULTS.items()):
        if name == "node_count_high":
            continue
        faults[name] = fault(gcn_setup.molecule(rng, int(rng.integers(8, 30)), name=name))
    faults["output_size"] = gcn_setup.molecule(rng, 50, name="output_size")
    for name in ("graph_align", "load_slverr", "load_decerr", "fill_slverr", "fill_decerr",
                 "write_slverr", "write_decerr"):
        faults[name] = gcn_setup.molecule(rng, int(rng.integers(8, 30)), name=name)

    # Table rows that only the fill-fault graphs use
    node_fault = (0, gcn.NODE_VOCABS[0] - 1)
    edge_fault = (0, gcn.EDGE_VOCABS[0] - 1)
    _reserve_codes(valid + [g for n, g in faults.items() if n not in ("fill_slverr", "fill_decerr")],
                   node_fault, edge_fault)
    _reserve_codes([faults["fill_slverr"]], None, edge_fault)
    _reserve_codes([faults["fill_decerr"]], node_fault, None)
    faults["fill_slverr"].node_codes[3, node_fault[0]] = node_fault[1]
    fill_edge = faults["fill_decerr"]
    fill_edge.edge_codes[fill_edge.edges - 1, edge_fault[0]] = edge_fault[1]
    fill_edge.num_slots = fill_edge.slots_used(3)
    node_row = table["node_tables"][node_fault[0]][0] + node_fault[1] * node_row_bytes
    built.read_error(node_row, node_row + node_row_bytes, lay.RESP_SLVERR)
    edge_row_bytes = 64 * gcn.EDGE_ROW_WORDS
    edge_row = table["edge_tables"][edge_fault[0]][0] + edge_fault[1] * edge_row_bytes
    built.read_error(edge_row, edge_row + edge_row_bytes, lay.RESP_DECERR)

    # Interleave the faults with valid graphs
    order = []
    names = list(faults)
    for index, name in enumerate(names):
        order.append(faults[name])
        if index < len(valid):
            order.append(valid[index])
    fields = built.job(setup.program_addr, setup.table_addr, setup.weight_base, order, stride,
                       isolate=True)

    # Faults that need the placed arrays
    descs = []
    for index, graph in enumerate(order):
        addr = fields["graph_desc_addr"] + 64 * index
        desc = lay.decode_graph(built.memory.read(addr, 64))
        descs.append((addr, desc))
        slot = fields["output_base"] + index * stride
        if graph.name == "graph_align":
            built.memory.write(addr + 16, (desc["colidx_addr"] + 32).to_bytes(8, "little"))
        elif graph.name == "load_slverr":
            built.read_error(desc["colidx_addr"], desc["colidx_addr"] + 64, lay.RESP_SLVERR)
        elif graph.name == "load_decerr":
            low = desc["node_attr_addr"] + 64 * (graph.nodes // 2) // 2 // 64 * 64
            built.read_error(low, low + 64, lay.RESP_DECERR)
        elif graph.name == "write_slverr":
            built.write_error(slot, slot + 64, lay.RESP_SLVERR)
        elif graph.name == "write_decerr":
            last = slot + 64 * graph.nodes * ceil_div(cfg.hidden, 32) - 64
            built.write_error(last, last + 64, lay.RESP_DECERR)
    built.enable()
    expect = built.submit(fields)

    # Every fault gets its own code, every valid graph succeeds
    wanted = {
        "node_count_zero": lay.ERR_NODE_COUNT, "node_count_high": lay.ERR_NODE_COUNT,
        "edge_count": lay.ERR_EDGE_COUNT, "slot_count": lay.ERR_SLOT_COUNT,
        "graph_align": lay.ERR_GRAPH_ALIGN, "output_size": lay.ERR_OUTPUT_SIZE,
        "rowptr_start": lay.ERR_ROWPTR_START, "rowptr_order": lay.ERR_ROWPTR_ORDER,
        "rowptr_end": lay.ERR_ROWPTR_END, "col_range": lay.ERR_COL_RANGE,
        "col_order": lay.ERR_COL_ORDER, "node_code": lay.ERR_NODE_CODE,
        "edge_code": lay.ERR_EDGE_CODE, "slot_overflow": lay.ERR_SLOT_OVERFLOW,
        "load_slverr": lay.ERR_LOAD_SLVERR, "load_decerr": lay.ERR_LOAD_DECERR,
        "fill_slverr": lay.ERR_FILL_SLVERR, "fill_decerr": lay.ERR_FILL_DECERR,
        "write_slverr": lay.ERR_WRITE_SLVERR, "write_decerr": lay.ERR_WRITE_DECERR,
    }
    for graph, result in zip(order, expect.graphs):
        code = wanted.get(graph.name, lay.ERR_NONE)
        got = [outcome.code for outcome in result.outcomes]
        assert got == [code], f"{graph.name}: model gives {got}, test wants {code:#x}"

    # Descriptor read error, alone in a job of its own
    desc_job = [gcn_setup.molecule(rng, 12, name="desc before"),
                gcn_setup.molecule(rng, 12, name="desc_bus"),
                gcn_setup.molecule(rng, 12, name="desc after")]
    _reserve_codes(desc_job, node_fault, edge_fault)
    desc_fields = built.job(setup.program_addr, setup.table_addr, setup.weight_base, desc_job,
                            stride)
    bad = desc_fields["graph_desc_addr"] + 64
    built.read_error(bad, bad + 64, lay.RESP_SLVERR)
    expect = built.submit(desc_fields)
    assert [o.code for o in expect.graphs[1].outcomes] == [lay.ERR_DESC_BUS]

    # A node count over 64 also breaks a node-level output size, so it runs graph-level
    graph_setup = place_gcn(built, rng, gcn.GcnConfig(graph_output=True))
    high = [gcn_setup.molecule(rng, 20, name="before"),
            _override(gcn_setup.molecule(rng, 20, name="node_count_high"), num_nodes=65),
            gcn_setup.molecule(rng, 20, name="after")]
    expect, _ = gcn_setup.submit(built, graph_setup, high)
    assert [o.code for o in expect.graphs[1].outcomes] == [lay.ERR_NODE_COUNT]

    # The valid graphs alone
    gcn_setup.submit(built, setup, valid, stride=stride)
    built.wait(4)
    return finish(built, 1)


def _pass_field(index, name, value):
    """A change that sets one field of pass word index."""
    low, width = next((low, width) for field, low, width in lay.PASS_FIELDS if field == name)

    def change(data):
        offset = 64 * (index + 1)
        word = int.from_bytes(data[offset:offset + 64], "little")
        word = (word & ~(((1 << width) - 1) << low)) | (value << low)
        data[offset:offset + 64] = word.to_bytes(64, "little")
    return change


def _header_byte(offset, value):
    def change(data):
        data[offset] = value
    return change


# Each breaks one rule of the program format on the graph-level GCN program, whose pass 0
# is GEMM 0 to 1 and routed 1 to 2, and whose pass 2 is routed 3 to 4
FORMAT_VARIANTS = [
    _header_byte(6, 2),
    _header_byte(7, 6),
    _pass_field(1, "src_region", 6),
    _pass_field(0, "msg_len", 9),
    _pass_field(0, "upd_len", 13),
    _pass_field(0, "aggregator", 5),
    _pass_field(0, "pool", 3),
    _pass_field(0, "gemm_out_region", 0),
    _pass_field(0, "out_region", 1),
    _pass_field(2, "dst_region", 4),
]


def _changes(*changes):
    def change(data):
        for one in changes:
            one(data)
    return change


# Accumulating and in-place rules on the same program. Pass 1 is GEMM 2 to 3 with dst 3,
# and passes 4 and 5 are the pooling and graph-vector GEMMs of the readout.
FORMAT_VARIANTS += [
    _pass_field(2, "gemm_acc", 1),
    _pass_field(4, "gemm_acc", 1),
    _pass_field(5, "gemm_acc", 1),
    _changes(_pass_field(1, "gemm_acc", 1), _pass_field(1, "gemm_shift", 24)),
    _pass_field(0, "gemm_out_region", 2),
    _changes(_pass_field(1, "upd_len", 1), _pass_field(1, "out_region", 3),
             _pass_field(1, "gemm_acc", 1)),
]


def _program_variant(built, setup, change):
    """A copy of the program with one field changed."""
    data = bytearray(setup.program)
    change(data)
    return built.program(bytes(data))


@case
def gcn_job_errors(seed):
    """Every job-level error code, with valid jobs before and after."""
    built = new_case("gcn_job_errors", seed, ring_sizes=(16, 4), cq_size=4)
    rng = gcn_setup.rng_for(seed, 8)
    cfg = gcn.GcnConfig(graph_output=True)
    setup = place_gcn(built, rng, cfg)
    reference = [gcn_setup.molecule(rng, int(n), name=f"reference {n}") for n in (11, 27, 6)]
    built.enable()
    jobs = []

    def run(graph_list=reference, program=None, table=None, weights=None, ring=0, expect=None,
            **options):
        fields = built.job(program or setup.program_addr, table or setup.table_addr,
                           weights or setup.weight_base, graph_list,
                           options.pop("stride", setup.stride), **options)
        result = built.submit(fields, ring=ring)
        if expect is not None:
            assert result.code == expect, f"model gives {result.code:#x}, test wants {expect:#x}"
        jobs.append(result)
        return fields, result

    run()

    # Program and table read errors on copies of their own
    copy = built.place(setup.program, isolate=True)
    built.read_error(copy + 64, copy + 128, lay.RESP_SLVERR)
    run(program=copy, expect=lay.ERR_PROGRAM_BUS)
    table_copy = built.place(built.memory.read(setup.table_addr, 256), isolate=True)
    built.read_error(table_copy, table_copy + 256, lay.RESP_DECERR)
    run(table=table_copy, expect=lay.ERR_TABLE_BUS)

    # Format errors
    def bad_magic(data):
        data[0] ^= 0x01

    def footprint(data):
        data[4] = 7

    def width(data):
        word = int.from_bytes(data[128:192], "little")
        word = (word & ~(0xFF << 12)) | (72 << 12)
        data[128:192] = word.to_bytes(64, "little")

    def image_size(data):
        entry = int.from_bytes(data[16:22], "little")
        entry = (entry & ~(0x1FFF << 24)) | (513 << 24)
        data[16:22] = entry.to_bytes(6, "little")

    run(program=_program_variant(built, setup, bad_magic), expect=lay.ERR_PROGRAM_FORMAT)
    for change in FORMAT_VARIANTS:
        run(program=_program_variant(built, setup, change), expect=lay.ERR_PROGRAM_FORMAT)
    run(program=_program_variant(built, setup, footprint), expect=lay.ERR_FOOTPRINT)
    run(program=_program_variant(built, setup, width), expect=lay.ERR_WIDTH)
    run(expect=lay.ERR_JOB_ALIGN, desc_override={"output_stride": setup.stride + 32})
    config = bytearray(built.memory.read(setup.table_addr, 256))
    config[1] = 5
    run(table=built.place(bytes(config)), expect=lay.ERR_TABLE_CONFIG)
    run(program=_program_variant(built, setup, image_size), expect=lay.ERR_IMAGE_SIZE)

    # A job without graphs completes at once
    run(graph_list=[], expect=lay.ERR_NONE)

    # Job descriptor read error on the one slot of ring 1 that is used
    slot = built.ring_bases[1] + 64 * built.ring_heads[1]
    built.read_error(slot, slot + 64, lay.RESP_SLVERR)
    run(ring=1, expect=lay.ERR_JOB_BUS)

    # Layer image read error on a copy of the weights
    images = gcn.images(rng, cfg, setup.params)
    weight_copy, offsets = built.weights(images)
    assert offsets == [0, len(images[0]["data"]) // 1024,
                       (len(images[0]["data"]) + len(images[1]["data"])) // 1024]
    image1 = weight_copy + 1024 * offsets[1]
    built.read_error(image1, image1 + 1024, lay.RESP_SLVERR)
    run(weights=weight_copy, expect=lay.ERR_WEIGHT_BUS)

    # Status record write error, logged and counted as written
    fields = built.job(setup.program_addr, setup.table_addr, setup.weight_base, reference,
                       setup.stride)
    built.write_error(fields["status_base"], fields["status_base"] + 64, lay.RESP_SLVERR)
    result = built.submit(fields)
    assert sum(entry.extra for entry in result.log) == len(reference)

    # Completion entry write error on the last job, after the earlier entries landed
    earlier = len(built.jobs)
    built.wait(earlier)
    fields, result = run(expect=lay.ERR_NONE)
    built.raw_lines += [f"errw {built.cq_base:x} {built.cq_base + 64:x} {lay.RESP_DECERR}",
                        f"skip {earlier}"]
    result.log.append(model.LogExpect(graph=0xFFFFFFFE, code=lay.ERR_WRITE_DECERR,
                                      sources=(lay.SRC_COMMAND,), extra=True))
    built.wait(len(built.jobs))
    return finish(built, 1)


WATCHDOG_TEST_TERM = 1024


@case
def gcn_watchdog(seed):
    """One graph's reads never answered while the engines load and drain other graphs."""
    built = new_case("gcn_watchdog", seed)
    rng = gcn_setup.rng_for(seed, 9)
    setup = place_gcn(built, rng, gcn.GcnConfig(graph_output=False))
    batch = [gcn_setup.molecule(rng, int(rng.integers(6, 30)), name=f"molecule {i}")
             for i in range(24)]
    fields = built.job(setup.program_addr, setup.table_addr, setup.weight_base, batch,
                       setup.stride, isolate=True)
    held = 9
    desc = lay.decode_graph(built.memory.read(fields["graph_desc_addr"] + 64 * held, 64))
    built.withhold(desc["rowptr_addr"], desc["rowptr_addr"] + 64)

    # Shorten the memory term so that the held wave expires early in its load
    built.reg_write(lay.REG_WDOG_MEM_TERM, WATCHDOG_TEST_TERM)
    built.enable()
    expect = built.submit(fields)
    assert [o.code for o in expect.graphs[held].outcomes] == [lay.ERR_WATCHDOG]

    # The held graph's partner faults with it
    for index, graph in enumerate(expect.graphs):
        if index != held:
            graph.outcomes.append(model.Outcome(code=lay.ERR_WATCHDOG))
            expect.log.append(model.LogExpect(graph=index, code=lay.ERR_WATCHDOG,
                                              sources=model.ALL_SOURCES, required=False))
    expect.max_optional_faults = 1
    built.wait(1)
    return finish(built, 1)


# Random cases


MALFORMED = list(CONTENT_FAULTS.items()) + list(DESCRIPTOR_FAULTS.items())


def random_config(rng):
    hidden = int(rng.integers(16, 65))
    return gcn.GcnConfig(node_width=int(rng.integers(8, 65)), hidden=hidden,
                         out_width=int(rng.integers(1, 65)), graph_output=bool(rng.random() < 0.5))


def random_batch(rng, count, malformed=0.0):
    batch = []
    for index in range(count):
        nodes = int(rng.integers(1, 65))
        kind = rng.random()
        if kind < 0.6:
            graph = gcn_setup.molecule(rng, nodes, name=f"molecule {index}")
        else:
            most = min(1024, nodes * (nodes - 1))
            graph = gcn_setup.random_graph(rng, nodes, int(rng.integers(0, most + 1)),
                                           name=f"random {index}")
        if rng.random() < malformed:
            name, fault = MALFORMED[int(rng.integers(len(MALFORMED)))]
            try:
                graph = fault(graph)
                graph.name = f"{name} {index}"
            except (ValueError, IndexError):
                pass
        batch.append(graph)
    return batch


def random_settings(built, rng):
    for key in ("aw_ready", "w_ready", "ar_ready"):
        built.settings[key] = int(rng.integers(25, 96))
    for key in ("r_valid", "b_valid"):
        built.settings[key] = int(rng.integers(50, 101))
    built.settings["r_interleave"] = int(rng.integers(0, 40))
    built.settings["b_latency_max"] = int(rng.integers(1, 200))


def random_case(name, seed, salt, jobs=3, graphs_per_job=(6, 14), malformed=0.0):
    built = new_case(name, seed)
    rng = gcn_setup.rng_for(seed, salt)
    random_settings(built, rng)
    built.enable()
    for job in range(jobs):
        setup = place_gcn(built, rng, random_config(rng))
        count = int(rng.integers(graphs_per_job[0], graphs_per_job[1] + 1))
        batch = random_batch(rng, count, malformed)
        gcn_setup.submit(built, setup, batch, ring=int(rng.integers(0, 2)))
    built.wait(jobs)
    return finish(built, 1)


@case
def gcn_random1(seed):
    """Random graphs and widths on both rings, with backpressure on every channel."""
    return random_case("gcn_random1", seed, 11)


@case
def gcn_random2(seed):
    """Random graphs and widths on both rings, with backpressure on every channel."""
    return random_case("gcn_random2", seed, 12)


@case
def gcn_malformed(seed):
    """A tenth of the graphs malformed, then the valid ones again, bit-identical."""
    built = new_case("gcn_malformed", seed)
    rng = gcn_setup.rng_for(seed, 13)
    random_settings(built, rng)
    setup = place_gcn(built, rng, gcn.GcnConfig(graph_output=False))
    batch = random_batch(rng, 40, malformed=0.1)
    built.enable()

    # A wide stride, so that a node count over 64 breaks no other limit
    expect, _ = gcn_setup.submit(built, setup, batch, stride=2 * setup.stride)
    clean = [graph for graph, result in zip(batch, expect.graphs)
             if result.outcomes[0].code == lay.ERR_NONE]
    gcn_setup.submit(built, setup, clean, ring=1, stride=2 * setup.stride)
    built.wait(2)
    return finish(built, 1)


# Element-wise ops, aggregators and pooling beyond what GCN uses

OPS_PROGRAM = """\
program regions=6 wpn=2 out_kind=node out_region=0 out_width=48
layer image_offset={offset0} image_tiles={tiles0} edge_word_offset=0 edge_words=2
pass gemm gemm_in=0 gemm_out=1 in_width=40 tile=0 shift=12 out_width=48
pass route in_width=48 const={const0} out_width=48 src=1 dst=1 out=2 agg=max
    msg SUB T0, SRC, DST
    msg LRELU T0, T0, C0, 9
    msg ADD T0, T0, EDGE
    upd MIN T1, AGG, C1
    upd MAX T0, T1, DST
pass route in_width=48 const={const0} out_width=48 src=2 dst=1 out=3 agg=std agg_shift=3
    msg SHR T0, SRC, 2
    msg ADD T0, T0, EDGE
    upd ADD T0, AGG, C2
pass route in_width=48 out_width=48 src=3 dst=2 out=4 agg=mean
    msg ADD T1, SSC, ZERO, 2
    msg MUL T0, SRC, T1, 11
    upd BCAST T1, AGG, ZERO, 5
    upd ADD T0, T1, DST
layer image_offset={offset1} image_tiles={tiles1} edge_word_offset=2 edge_words=2
pass gemm pool=sum gemm_in=4 in_width=48 tile=0 shift=14 const={const1} out_width=48
    upd SHR T0, DST, 3
    upd MIN T0, T0, C3
    upd EXP T0, T0
pass in_width=48 const={const1} out_width=48 dst=2 out=5
    upd ADD T0, DST, GVEC
    upd RECIP T1, T0
    upd LOG T2, T0
    upd SHL T3, DST, 2
    upd ADD T0, T1, T2
    upd SUB T0, T0, T3
    upd SCW T0, T0, ZERO, 13
    upd SQRT T3, DST
    upd MAX T0, T0, T3
pass route gemm_out=1 in_width=48 out_width=48 src=5 dst=3 out=0 agg=sum
    msg ADD T1, DSC, ZERO, 1
    msg MUL T0, SRC, T1, 14
    msg ADD T2, SSC, ZERO, 3
    msg ADD T0, T0, T2
    upd ADD T0, AGG, DST
"""


@case
def mpu_ops(seed):
    """Every element-wise op, every aggregator, sum pooling and scalar writes."""
    built = new_case("mpu_ops", seed)
    rng = gcn_setup.rng_for(seed, 15)
    cfg = gcn.GcnConfig(node_width=40, hidden=48, graph_output=False)
    params = gcn.make_params(rng, cfg)
    table_addr, _, _ = built.tables(params["node_tables"], params["edge_tables"], cfg.node_width,
                                    gcn.EDGE_ROW_WORDS, gcn.NODE_GROUPS)
    w0 = gcn.gemm_tiles(rng, params["w0"])
    c0 = gcn.const_tile(rng, [rng.integers(1000, 8000, 48), rng.integers(-500, 2000, 48),
                              rng.integers(-300, 300, 48)], 48)
    pool = gcn.gemm_tiles(rng, params["wr1"])
    c1 = gcn.const_tile(rng, [None, None, None, rng.integers(-4000, 3000, 48)], 48)
    images = [{"data": w0 + c0}, {"data": pool + c1}]
    weight_base, offsets = built.weights(images)
    text = OPS_PROGRAM.format(offset0=offsets[0], tiles0=len(images[0]["data"]) // 1024,
                              const0=len(w0) // 1024, offset1=offsets[1],
                              tiles1=len(images[1]["data"]) // 1024, const1=len(pool) // 1024)
    program, _ = asm.assemble(text)
    program_addr = built.program(program)
    batch = [gcn_setup.molecule(rng, int(n), name=f"molecule {n}") for n in (5, 19, 33)]
    batch += [gcn_setup.isolated(rng, 7, name="no edges"), gcn_setup.star(rng, 40, 3, name="star"),
              gcn_setup.random_graph(rng, 64, 700, name="random")]
    stride = 64 * 64 * 2
    fields = built.job(program_addr, table_addr, weight_base, batch, stride)
    built.enable()
    expect = built.submit(fields)
    for graph, result in zip(batch, expect.graphs):
        assert result.outcomes[0].code == 0 and result.outcomes[0].flag is not None, graph.name
    built.wait(1)
    return finish(built, 1)


# Operand rules of update and pooling sequences

OPERANDS_PROGRAM = """\
program regions=6 wpn=2 out_kind=node out_region=4 out_width=64
layer image_offset={offset} image_tiles={tiles} edge_word_offset=0 edge_words=2
pass gemm gemm_in=0 gemm_out=1 in_width=64 tile=0 shift=12 out_width=64
pass route in_width=64 const={const} out_width=64 src=1 dst=1 out=2 agg=sum
    msg ADD T0, SRC, EDGE
    msg SHR T0, T0, 2
    upd SCW T0, AGG, ZERO, 5
    upd MUL T1, DSC, SRC, 13
    upd ADD T2, SSC, ZERO, 3
    upd ADD T0, T1, T2
    upd ADD T0, T0, EDGE
pass gemm route pool=mean gemm_in=2 in_width=64 tile={pool_tile} shift=12 const={const} out_width=64 src=2 dst=1 out=3 agg=max
    msg SUB T0, SRC, DST
    msg ADD T1, DSC, ZERO, 1
    msg MUL T0, T0, T1, 13
    upd ADD T0, AGG, GVEC
pass gemm pool=sum gemm_in=3 in_width=64 tile={pool_tile} shift=14 const={const} out_width=64
    upd ADD T0, SRC, GVEC
    upd ADD T1, DSC, ZERO, 0
    upd SCW T1, T0, ZERO, 0
    upd SUB T0, T0, DST
    upd ADD T0, T0, C0
    upd ADD T0, T0, T1
pass in_width=64 const={const} out_width=64 dst=3 out=4
    upd ADD T1, SSC, ZERO, 3
    upd SCW T0, DST, ZERO, 2
    upd ADD T2, DSC, ZERO, 2
    upd MUL T0, DST, T1, 2
    upd ADD T0, T0, T2
    upd ADD T0, T0, GVEC
    upd SUB T0, T0, SRC
"""


@case
def mpu_operands(seed):
    """Operands of update and pooling sequences, scalar writes and a routed pooling pass.

    Every width is 64, so that no GEMM stage reads features beyond those last written.
    """
    built = new_case("mpu_operands", seed)
    rng = gcn_setup.rng_for(seed, 19)
    cfg = gcn.GcnConfig(node_width=64, hidden=64, graph_output=False)
    params = gcn.make_params(rng, cfg)
    table_addr, _, _ = built.tables(params["node_tables"], params["edge_tables"], cfg.node_width,
                                    gcn.EDGE_ROW_WORDS, gcn.NODE_GROUPS)
    w0 = gcn.gemm_tiles(rng, params["w0"])
    pool = gcn.gemm_tiles(rng, params["w1"])
    constants = gcn.const_tile(rng, [rng.integers(-2000, 2000, 64)], 64)
    images = [{"data": w0 + pool + constants}]
    weight_base, offsets = built.weights(images)
    text = OPERANDS_PROGRAM.format(offset=offsets[0], tiles=len(images[0]["data"]) // 1024,
                                   pool_tile=len(w0) // 1024,
                                   const=(len(w0) + len(pool)) // 1024)
    program, _ = asm.assemble(text)
    program_addr = built.program(program)
    batch = [gcn_setup.molecule(rng, int(n), name=f"molecule {n}") for n in (6, 21, 38)]
    batch += [gcn_setup.isolated(rng, 5, name="no edges"), gcn_setup.star(rng, 30, 2, name="star"),
              gcn_setup.random_graph(rng, 64, 500, name="random")]
    fields = built.job(program_addr, table_addr, weight_base, batch, 64 * 64 * 2)
    built.enable()
    built.submit(fields)
    built.wait(1)
    return finish(built, 1)


# Cache, descriptor and queueing cases at the top level


@case
def gcn_cache_groups(seed):
    """Jobs of one generation whose node groups differ, each equal to a cold run."""
    built = new_case("gcn_cache_groups", seed)
    rng = gcn_setup.rng_for(seed, 20)
    setup = place_gcn(built, rng, gcn.GcnConfig(graph_output=False))
    batch = [gcn_setup.molecule(rng, int(n), name=f"molecule {n}") for n in (12, 25, 18, 33, 40)]
    config = _table_refs(built, setup)
    node_refs = config["node_tables"][:config["node_attr_count"]]
    edge_refs = config["edge_tables"][:config["edge_attr_count"]]

    # Swap attributes of equal vocabulary between groups, then merge groups, so that the
    # same group number and codes name a different sum
    variants = [gcn.NODE_GROUPS,
                ((0,), (1,), (3,), (2,), (4,), (6,), (5,), (7, 8)),
                ((0, 1), (2, 3), (4, 5), (6, 7, 8)),
                gcn.NODE_GROUPS]
    built.enable()
    for groups in variants:
        table = built.place(lay.encode_table_cfg(
            len(node_refs), len(edge_refs), len(groups), config["node_width"],
            config["edge_row_words"], groups, node_refs, edge_refs))
        fields = built.job(setup.program_addr, table, setup.weight_base, batch, setup.stride)
        built.submit(fields)
    built.wait(len(variants))
    return finish(built, 1)


@case
def gcn_desc_bus(seed):
    """A graph-descriptor read error in the middle of a job, which goes on."""
    built = new_case("gcn_desc_bus", seed)
    rng = gcn_setup.rng_for(seed, 21)
    setup = place_gcn(built, rng, gcn.GcnConfig(graph_output=True))
    batch = [gcn_setup.molecule(rng, int(rng.integers(5, 30)), name=f"molecule {i}")
             for i in range(32)]
    fields = built.job(setup.program_addr, setup.table_addr, setup.weight_base, batch,
                       setup.stride)
    bad = fields["graph_desc_addr"] + 64 * 17
    built.read_error(bad, bad + 64, lay.RESP_SLVERR)
    built.enable()
    expect = built.submit(fields)
    assert [o.code for o in expect.graphs[17].outcomes] == [lay.ERR_DESC_BUS]
    expect.max_optional_faults = 15
    built.wait(1)
    return finish(built, 1)


@case
def gcn_edge_saturate(seed):
    """A saturating edge combination used by two graphs one after the other."""
    built = new_case("gcn_edge_saturate", seed)
    rng = gcn_setup.rng_for(seed, 22)
    setup = place_gcn(built, rng, gcn.GcnConfig(graph_output=False))
    first = [gcn_setup.molecule(rng, int(n), name=f"first {n}") for n in (14, 22, 9)]
    second = [gcn_setup.molecule(rng, int(n), name=f"second {n}") for n in (17, 30, 11)]

    # Two edge rows whose sum saturates feature 5 of layer 0, kept for one graph of each job
    table = _table_refs(built, setup)
    row_bytes = 64 * gcn.EDGE_ROW_WORDS
    loud = ((0, gcn.EDGE_VOCABS[0] - 1), (1, gcn.EDGE_VOCABS[1] - 1))
    for attr, code in loud:
        _reserve_codes(first + second, edge_code=(attr, code))
        built.memory.write(table["edge_tables"][attr][0] + code * row_bytes + 10,
                           (30000).to_bytes(2, "little", signed=True))
    for graph in (first[1], second[2]):
        edge = graph.edges // 2
        for attr, code in loud:
            graph.edge_codes[edge, attr] = code
        graph.num_slots = graph.slots_used(3)
    built.enable()
    for batch, loud_graph in ((first, 1), (second, 2), (first + second, None)):
        expect, _ = gcn_setup.submit(built, setup, batch)
        flags = [result.outcomes[0].flag for result in expect.graphs]
        wanted = [graph in (first[1], second[2]) for graph in batch]
        assert flags == wanted, flags
    built.wait(3)
    return finish(built, 1)


@case
def gcn_wave_queue(seed):
    """Small waves queued behind large ones on the same engines, none timing out."""
    built = new_case("gcn_wave_queue", seed)
    built.settings.update({"latency_max": 400, "r_valid": 60, "ar_ready": 50})
    rng = gcn_setup.rng_for(seed, 23)
    setup = place_gcn(built, rng, gcn.GcnConfig(graph_output=True))
    large = [gcn_setup.random_graph(rng, 64, 400, name=f"large {i}") for i in range(8)]
    small = [gcn_setup.molecule(rng, int(rng.integers(1, 4)), name=f"small {i}")
             for i in range(16)]
    built.enable()
    expect, _ = gcn_setup.submit(built, setup, large + small)
    for result in expect.graphs:
        assert result.outcomes[0].code == lay.ERR_NONE and len(result.outcomes) == 1
    built.wait(1)
    return finish(built, 1)


# Register test jobs


@case
def regs(seed):
    """Small jobs that the register test submits itself."""
    built = new_case("regs", seed, cq_size=4)
    rng = gcn_setup.rng_for(seed, 14)
    setup = place_gcn(built, rng, gcn.GcnConfig(graph_output=True))
    small = [gcn_setup.molecule(rng, 10, name="small A"), gcn_setup.molecule(rng, 7, name="small B")]
    gcn_setup.submit(built, setup, small)
    for ring in (0, 0, 1, 1):
        gcn_setup.submit(built, setup, [small[ring]], ring=ring)
    bad = []
    for index in range(20):
        graph = gcn_setup.molecule(rng, 5, name=f"bad {index}")
        bad.append(_override(graph, num_nodes=0))
    gcn_setup.submit(built, setup, bad, generation=3)
    long_batch = [gcn_setup.molecule(rng, int(rng.integers(20, 60))) for _ in range(24)]
    gcn_setup.submit(built, setup, long_batch)
    gcn_setup.submit(built, setup, small, generation=2)
    for _ in range(4):
        gcn_setup.submit(built, setup, [small[1]], generation=2)
    # The test needs about 80,000 cycles, so a hang is cut off well before the run limit
    built.settings["max_cycles"] = 400_000
    return built


# Cases of their own modules
import cases_irq  # noqa: E402,F401
import cases_fault  # noqa: E402,F401
import cases_memory  # noqa: E402,F401
import cases_gat_pna  # noqa: E402,F401
import cases_watchdog  # noqa: E402,F401
import cases_gin  # noqa: E402,F401
import cases_expiry  # noqa: E402,F401
import cases_gin_perf  # noqa: E402,F401
import cases_program  # noqa: E402,F401
import cases_release  # noqa: E402,F401
import cases_weight  # noqa: E402,F401
import cases_uniform  # noqa: E402,F401
import cases_reset  # noqa: E402,F401


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", choices=sorted(CASES))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--engines", type=int, default=SHIPPED_ENGINES)
    parser.add_argument("--mpus", type=int, default=SHIPPED_MPUS)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    start = time.time()
    shipped = (args.engines, args.mpus) == (SHIPPED_ENGINES, SHIPPED_MPUS)
    if args.case in SHIPPED_SIZE_CASES and not shipped:
        print(f"gen_case: {args.case} needs the shipped size of {SHIPPED_ENGINES} engines of "
              f"{SHIPPED_MPUS} MPUs, and the block has {args.engines} engines of {args.mpus}")
        return 2
    try:
        built = CASES[args.case](args.seed)
    except model.Ambiguous as error:
        print(f"gen_case: {args.case} builds a case the specification leaves open: {error}")
        return 1
    summary = built.write(args.out)
    print(f"gen_case: {summary}, {time.time() - start:.1f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
