"""Top-level fault cases."""

import sys

import gcn_setup
import pgn_asm as asm
import pgn_gcn as gcn
import pgn_layout as lay
import pgn_model as model
from pgn_layout import ceil_div

# The generator runs as a script, so its registry is in the main module until it is imported
gen = sys.modules.get("gen_case") or sys.modules["__main__"]
case = gen.case

HIGH_TAG = 0xBEEF << 48
PERF_BARRIER_IDLE = 3


# Graph corruption


def _row_with(graph, count, last=False):
    rows = [node for node in range(graph.nodes)
            if graph.rowptr[node + 1] - graph.rowptr[node] >= count]
    if not rows:
        raise ValueError("no row with enough edges")
    return rows[-1] if last else rows[0]


def rowptr_order_first(graph):
    graph.rowptr = graph.rowptr.copy()
    graph.rowptr[1] = graph.rowptr[2] + 1
    return graph


def rowptr_end_short(graph):
    graph.rowptr = graph.rowptr.copy()
    if graph.rowptr[graph.nodes] - 1 < graph.rowptr[graph.nodes - 1]:
        raise ValueError("last row is empty")
    graph.rowptr[graph.nodes] -= 1
    return graph


def col_range_equal(graph):
    node = _row_with(graph, 1, last=True)
    graph.colidx = graph.colidx.copy()
    graph.colidx[graph.rowptr[node + 1] - 1] = graph.nodes
    return graph


def col_order_down(graph):
    node = _row_with(graph, 2)
    first = graph.rowptr[node]
    graph.colidx = graph.colidx.copy()
    graph.colidx[first], graph.colidx[first + 1] = graph.colidx[first + 1], graph.colidx[first]
    return graph


def node_code_last_attr(graph):
    graph.node_codes = graph.node_codes.copy()
    graph.node_codes[graph.nodes - 1, 8] = gcn.NODE_VOCABS[8]
    return graph


def node_code_first_node(graph):
    graph.node_codes = graph.node_codes.copy()
    graph.node_codes[0, 0] = 0xFFFF
    return graph


def edge_code_boundary(graph):
    graph.edge_codes = graph.edge_codes.copy()
    graph.edge_codes[graph.edges - 1, 2] = gcn.EDGE_VOCABS[2]
    return graph


def slot_none_declared(graph):
    graph.num_slots = 0
    return graph


def unused_codes_high(graph):
    """Codes beyond the table's attribute counts, which must be ignored."""
    graph.node_codes = graph.node_codes.copy()
    graph.node_codes[:, len(gcn.NODE_VOCABS):] = 0xFFFF
    graph.edge_codes = graph.edge_codes.copy()
    graph.edge_codes[:, len(gcn.EDGE_VOCABS):] = 0xFFFF
    return graph


# Graphs that break two rules, and the rule that the specification reports first
def rowptr_start_and_col_range(graph):
    return col_range_equal(gen.bad_rowptr_start(graph))


def col_range_and_node_code(graph):
    return gen.bad_node_code(col_range_equal(graph))


def node_code_and_edge_code(graph):
    return edge_code_boundary(node_code_last_attr(graph))


def edge_code_before_overflow(graph):
    """An edge code outside its table on edge 0, and one combination too many after it."""
    graph.edge_codes = graph.edge_codes.copy()
    graph.edge_codes[0, 1] = gcn.EDGE_VOCABS[1]
    graph.num_slots = graph.slots_used(3) - 2
    return graph


def overflow_before_edge_code(graph):
    """No slot declared, so edge 0 overflows, and a bad code on the last edge."""
    graph.edge_codes = graph.edge_codes.copy()
    graph.edge_codes[graph.edges - 1, 1] = gcn.EDGE_VOCABS[1]
    graph.num_slots = 0
    return graph


def _patch_desc(built, fields, index, **changes):
    addr = fields["graph_desc_addr"] + 64 * index
    desc = lay.decode_graph(built.memory.read(addr, 64))
    for name, change in changes.items():
        desc[name] = change(desc[name])
    built.memory.write(addr, lay.encode_graph(**desc))
    return desc


def _expect_codes(order, expect, wanted):
    for graph, result in zip(order, expect.graphs):
        code = wanted.get(graph.name, lay.ERR_NONE)
        got = [outcome.code for outcome in result.outcomes]
        assert got[0] == code, f"{graph.name}: model gives {got}, test wants {code:#x}"


def _interleave(faults, valid):
    order = []
    for index, graph in enumerate(faults):
        order.append(graph)
        if index < len(valid):
            order.append(valid[index])
    return order + valid[len(faults):]


# Graph checks


@case
def fault_graph_checks(seed):
    """Graph descriptor and array checks beyond the first error test, with their order."""
    built = gen.new_case("fault_graph_checks", seed)
    rng = gcn_setup.rng_for(seed, 101)
    cfg = gcn.GcnConfig(graph_output=False)
    setup = gen.place_gcn(built, rng, cfg)
    stride_nodes = 48
    stride = 64 * stride_nodes * ceil_div(cfg.hidden, 32)

    def molecule(name, low=8, high=30):
        return gcn_setup.molecule(rng, int(rng.integers(low, high)), name=name)

    valid = [molecule(f"valid {i}", 5, 40) for i in range(16)]
    valid.append(gcn_setup.molecule(rng, stride_nodes, name="output fills the stride"))
    valid.append(unused_codes_high(molecule("unused codes high")))
    valid.append(molecule("addresses tagged"))

    content = {
        "rowptr_order_first": (rowptr_order_first, lay.ERR_ROWPTR_ORDER),
        "rowptr_end_short": (rowptr_end_short, lay.ERR_ROWPTR_END),
        "col_range_equal": (col_range_equal, lay.ERR_COL_RANGE),
        "col_order_down": (col_order_down, lay.ERR_COL_ORDER),
        "col_order_repeat": (gen.bad_col_order, lay.ERR_COL_ORDER),
        "node_code_last_attr": (node_code_last_attr, lay.ERR_NODE_CODE),
        "node_code_first_node": (node_code_first_node, lay.ERR_NODE_CODE),
        "edge_code_boundary": (edge_code_boundary, lay.ERR_EDGE_CODE),
        "slot_none_declared": (slot_none_declared, lay.ERR_SLOT_OVERFLOW),
        "rowptr_start_and_col_range": (rowptr_start_and_col_range, lay.ERR_ROWPTR_START),
        "col_range_and_node_code": (col_range_and_node_code, lay.ERR_COL_RANGE),
        "node_code_and_edge_code": (node_code_and_edge_code, lay.ERR_NODE_CODE),
        "edge_code_before_overflow": (edge_code_before_overflow, lay.ERR_EDGE_CODE),
        "overflow_before_edge_code": (overflow_before_edge_code, lay.ERR_SLOT_OVERFLOW),
    }
    descriptor = {
        "nodes_and_edges": ({"num_nodes": 0, "num_edges": 1025}, lay.ERR_NODE_COUNT),
        "edges_and_slots": ({"num_edges": 1025, "num_slots": 40}, lay.ERR_EDGE_COUNT),
        "nodes_high_and_content": ({"num_nodes": 65}, lay.ERR_NODE_COUNT),
        "output_one_node_over": ({"num_nodes": stride_nodes + 1}, lay.ERR_OUTPUT_SIZE),
    }
    misaligned = {
        "align_rowptr": ({"rowptr_addr": 2}, lay.ERR_GRAPH_ALIGN),
        "align_node_attr": ({"node_attr_addr": 8}, lay.ERR_GRAPH_ALIGN),
        "align_edge_attr": ({"edge_attr_addr": 16}, lay.ERR_GRAPH_ALIGN),
        "align_colidx_and_edge_attr": ({"colidx_addr": 4, "edge_attr_addr": 4},
                                       lay.ERR_GRAPH_ALIGN),
        "slots_and_align": ({"rowptr_addr": 32}, lay.ERR_SLOT_COUNT),
        "align_and_output": ({"node_attr_addr": 48}, lay.ERR_GRAPH_ALIGN),
    }
    wanted = {}
    faults = []
    for name, (corrupt, code) in content.items():
        faults.append(corrupt(molecule(name)))
        wanted[name] = code
    for name, (fields, code) in descriptor.items():
        graph = molecule(name)
        if name == "nodes_high_and_content":
            gen.bad_rowptr_start(graph)
        gen._override(graph, **fields)
        faults.append(graph)
        wanted[name] = code
    for name, (_, code) in misaligned.items():
        graph = molecule(name, 50, 60) if name == "align_and_output" else molecule(name)
        if name == "slots_and_align":
            gen._override(graph, num_slots=33)
        faults.append(graph)
        wanted[name] = code

    order = _interleave(faults, valid)
    fields = built.job(setup.program_addr, setup.table_addr, setup.weight_base, order, stride,
                       isolate=True)

    # Misalign the placed arrays, and tag the upper address bits that must be ignored
    for index, graph in enumerate(order):
        if graph.name in misaligned:
            changes = {name: (lambda value, delta=delta: value + delta)
                       for name, delta in misaligned[graph.name][0].items()}
            _patch_desc(built, fields, index, **changes)
        elif graph.name == "addresses tagged":
            tag = (lambda value: value | HIGH_TAG)
            _patch_desc(built, fields, index, rowptr_addr=tag, colidx_addr=tag,
                        node_attr_addr=tag, edge_attr_addr=tag)
    built.enable()
    expect = built.submit(fields)
    _expect_codes(order, expect, wanted)

    # Every detail word that the specification fixes is checked by the testbench
    built.wait(1)
    return gen.finish(built, 1)


# Job checks


def _header_field(offset, value):
    def change(data):
        data[offset] = value
    return change


def _layer_marks_moved(data):
    """Keep three layer_end bits, but not on the last pass."""
    last = data[3]
    gen._pass_field(last - 1, "layer_end", 0)(data)
    gen._pass_field(last - 2, "layer_end", 1)(data)


def _layer_tiles(tiles):
    def change(data):
        for layer, count in enumerate(tiles):
            offset = 16 + 6 * layer
            entry = int.from_bytes(data[offset:offset + 6], "little")
            entry = (entry & ~(0x1FFF << 24)) | (count << 24)
            data[offset:offset + 6] = entry.to_bytes(6, "little")
    return change


# Each breaks one rule of the graph-level GCN program (six passes, six regions, three layers)
FORMAT_RULES = {
    "version": _header_field(2, 2),
    "no passes": _header_field(3, 0),
    "32 passes": _header_field(3, 32),
    "one region": _header_field(4, 1),
    "no layers": _header_field(9, 0),
    "nine layers": _header_field(9, 9),
    "layer mark missing": gen._pass_field(0, "layer_end", 0),
    "last pass unmarked": _layer_marks_moved,
    "gemm_in_region": gen._pass_field(0, "gemm_in_region", 6),
    "gemm_out_region": gen._pass_field(1, "gemm_out_region", 7),
    "dst_region": gen._pass_field(2, "dst_region", 6),
    "out_region": gen._pass_field(3, "out_region", 7),
    "unused gemm_in_region": gen._pass_field(3, "gemm_in_region", 7),
}

WIDTH_RULES = {
    "header out_width 0": _header_field(8, 0),
    "header out_width 129": _header_field(8, 129),
    "pass in_width 0": gen._pass_field(0, "in_width", 0),
    "pass out_width 0": gen._pass_field(1, "out_width", 0),
    "pass out_width 200": gen._pass_field(1, "out_width", 200),
}


def _table_variant(built, setup, change):
    data = bytearray(built.memory.read(setup.table_addr, 256))
    change(data)
    return built.place(bytes(data))


def _group_count_field(group, count):
    def change(data):
        offset = 10 + 3 * group
        value = int.from_bytes(data[offset:offset + 3], "little")
        value = (value & ~(0x7 << 16)) | (count << 16)
        data[offset:offset + 3] = value.to_bytes(3, "little")
    return change


TABLE_RULES = {
    "node_attr_count 17": _header_field(0, 17),
    "group_count 0": _header_field(2, 0),
    "group_count 9": _header_field(2, 9),
    "edge_row_words 21": _header_field(4, 21),
    "group of no attributes": _group_count_field(0, 0),
    "group of five attributes": _group_count_field(7, 5),
}


@case
def fault_job_checks(seed):
    """Job descriptor, program and table checks beyond the first error test."""
    built = gen.new_case("fault_job_checks", seed, ring_sizes=(16, 8), cq_size=4)
    rng = gcn_setup.rng_for(seed, 102)
    cfg = gcn.GcnConfig(graph_output=True)
    setup = gen.place_gcn(built, rng, cfg)
    reference = [gcn_setup.molecule(rng, int(n), name=f"reference {n}") for n in (13, 21, 7)]
    built.enable()

    def run(program=None, table=None, expect=None, ring=0, **options):
        fields = built.job(program or setup.program_addr, table or setup.table_addr,
                           setup.weight_base, reference, setup.stride, **options)
        result = built.submit(fields, ring=ring)
        if expect is not None:
            assert result.code == expect, f"model gives {result.code:#x}, test wants {expect:#x}"
        return fields, result

    # Upper address bits are ignored
    run(expect=lay.ERR_NONE)
    tagged = built.job(setup.program_addr, setup.table_addr, setup.weight_base, reference,
                       setup.stride)
    for name in ("program_addr", "table_cfg_addr", "graph_desc_addr", "output_base",
                 "status_base", "weight_base"):
        tagged[name] |= HIGH_TAG
    assert built.submit(tagged, ring=1).code == lay.ERR_NONE

    # Alignment of every address in the job descriptor
    for name in ("program_addr", "table_cfg_addr", "graph_desc_addr", "output_base",
                 "status_base", "weight_base"):
        fields = built.job(setup.program_addr, setup.table_addr, setup.weight_base, reference,
                           setup.stride)
        fields[name] += 16
        assert built.submit(fields).code == lay.ERR_JOB_ALIGN, name

    # Program format, width, image size and table rules
    for name, change in FORMAT_RULES.items():
        run(program=gen._program_variant(built, setup, change), expect=lay.ERR_PROGRAM_FORMAT)
    for name, change in WIDTH_RULES.items():
        run(program=gen._program_variant(built, setup, change), expect=lay.ERR_WIDTH)
    run(table=_table_variant(built, setup, _header_field(3, 65)), expect=lay.ERR_WIDTH)
    run(program=gen._program_variant(built, setup, _layer_tiles((400, 400, 400))),
        expect=lay.ERR_IMAGE_SIZE)
    for name, change in TABLE_RULES.items():
        run(table=_table_variant(built, setup, change), expect=lay.ERR_TABLE_CONFIG)

    # Read errors on the program header and on the last table word
    copy = built.place(setup.program, isolate=True)
    built.read_error(copy, copy + 64, lay.RESP_DECERR)
    run(program=copy, expect=lay.ERR_PROGRAM_BUS)
    table_copy = built.place(built.memory.read(setup.table_addr, 256), isolate=True)
    built.read_error(table_copy + 192, table_copy + 256, lay.RESP_SLVERR)
    run(table=table_copy, expect=lay.ERR_TABLE_BUS)

    # A valid job after them all
    run(expect=lay.ERR_NONE)
    built.wait(len(built.jobs))
    return gen.finish(built, 1)


# Bus errors on graph traffic


ARRAYS = ("rowptr_addr", "colidx_addr", "node_attr_addr", "edge_attr_addr")


@case
def fault_bus_load(seed):
    """SLVERR and DECERR on each array of a graph's load, beside valid graphs."""
    built = gen.new_case("fault_bus_load", seed)
    rng = gcn_setup.rng_for(seed, 103)
    setup = gen.place_gcn(built, rng, gcn.GcnConfig(graph_output=False))
    valid = [gcn_setup.molecule(rng, int(rng.integers(5, 40)), name=f"valid {i}")
             for i in range(12)]
    faults = []
    for array in ARRAYS:
        for resp in (lay.RESP_SLVERR, lay.RESP_DECERR):
            faults.append(gcn_setup.molecule(rng, int(rng.integers(24, 48)),
                                             name=f"{array} {resp}"))
    order = _interleave(faults, valid)
    fields = built.job(setup.program_addr, setup.table_addr, setup.weight_base, order,
                       setup.stride, isolate=True)
    wanted = {}
    for index, graph in enumerate(order):
        if graph.name.startswith("valid"):
            continue
        array, resp = graph.name.split()
        resp = int(resp)
        desc = lay.decode_graph(built.memory.read(fields["graph_desc_addr"] + 64 * index, 64))

        # The last word of the row pointer and column indices, the first of the attributes
        if array in ("rowptr_addr", "colidx_addr"):
            length = 2 * (graph.nodes + 1) if array == "rowptr_addr" else 2 * graph.edges
            low = desc[array] + (length - 1) // 64 * 64
        else:
            low = desc[array]
        built.read_error(low, low + 64, resp)
        wanted[graph.name] = lay.ERR_LOAD_SLVERR if resp == lay.RESP_SLVERR else lay.ERR_LOAD_DECERR
    built.enable()
    expect = built.submit(fields)
    _expect_codes(order, expect, wanted)
    built.wait(1)
    return gen.finish(built, 1)


@case
def fault_bus_write(seed):
    """Write errors on the first, a middle and the last output word, node and graph level."""
    built = gen.new_case("fault_bus_write", seed)
    rng = gcn_setup.rng_for(seed, 104)
    built.enable()
    for graph_output in (False, True):
        cfg = gcn.GcnConfig(graph_output=graph_output)
        setup = gen.place_gcn(built, rng, cfg)
        valid = [gcn_setup.molecule(rng, int(rng.integers(5, 40)), name=f"valid {i}")
                 for i in range(6)]
        faults = [gcn_setup.molecule(rng, int(rng.integers(10, 40)), name=name)
                  for name in ("first", "middle", "last")]
        order = _interleave(faults, valid)
        fields = built.job(setup.program_addr, setup.table_addr, setup.weight_base, order,
                           setup.stride)
        words_per_row = ceil_div(cfg.out_width if graph_output else cfg.hidden, 32)
        wanted = {}
        for index, graph in enumerate(order):
            if graph.name.startswith("valid"):
                continue
            slot = fields["output_base"] + index * setup.stride
            words = words_per_row * (1 if graph_output else graph.nodes)
            word = {"first": 0, "middle": words // 2, "last": words - 1}[graph.name]
            resp = lay.RESP_DECERR if graph.name == "middle" else lay.RESP_SLVERR
            built.write_error(slot + 64 * word, slot + 64 * word + 64, resp)
            wanted[graph.name] = (lay.ERR_WRITE_DECERR if resp == lay.RESP_DECERR
                                  else lay.ERR_WRITE_SLVERR)
        expect = built.submit(fields)
        _expect_codes(order, expect, wanted)
    built.wait(2)
    return gen.finish(built, 1)


@case
def fault_bus_fill(seed):
    """Failed table reads fault every graph that waits on them and install nothing.

    The first job fails four table rows, each used by three graphs. The rows are then
    repaired, and the same graphs run again in the same cache epoch, so any entry that a
    failed fill left behind would give a wrong result.
    """
    built = gen.new_case("fault_bus_fill", seed)
    rng = gcn_setup.rng_for(seed, 105)
    cfg = gcn.GcnConfig(graph_output=False)
    setup = gen.place_gcn(built, rng, cfg)
    table = gen._table_refs(built, setup)
    node_row_bytes = 64 * ceil_div(cfg.node_width, 32)
    edge_row_bytes = 64 * gcn.EDGE_ROW_WORDS

    # Node attribute 7 shares its group with attribute 8
    rows = [
        ("node", 2, gcn.NODE_VOCABS[2] - 1, lay.RESP_SLVERR, lay.ERR_FILL_SLVERR),
        ("node", 7, 1, lay.RESP_DECERR, lay.ERR_FILL_DECERR),
        ("edge", 1, gcn.EDGE_VOCABS[1] - 1, lay.RESP_SLVERR, lay.ERR_FILL_SLVERR),
        ("edge", 2, 1, lay.RESP_DECERR, lay.ERR_FILL_DECERR),
    ]
    valid = [gcn_setup.molecule(rng, int(rng.integers(5, 35)), name=f"valid {i}")
             for i in range(8)]
    users = [[gcn_setup.molecule(rng, int(rng.integers(8, 30)), name=f"row {r} user {u}")
              for u in range(3)] for r in range(len(rows))]
    everyone = valid + [graph for group in users for graph in group]
    for kind, attr, code, _, _ in rows:
        if kind == "node":
            gen._reserve_codes(everyone, node_code=(attr, code))
        else:
            gen._reserve_codes(everyone, edge_code=(attr, code))
    ranges = []
    wanted = {}
    for (kind, attr, code, resp, error), group in zip(rows, users):
        for graph in group:
            if kind == "node":
                graph.node_codes[graph.nodes // 2, attr] = code
            else:
                graph.edge_codes[graph.edges // 2, attr] = code
                graph.num_slots = graph.slots_used(3)
            wanted[graph.name] = error
        if kind == "node":
            low = table["node_tables"][attr][0] + code * node_row_bytes
            high = low + node_row_bytes
        else:
            low = table["edge_tables"][attr][0] + code * edge_row_bytes
            high = low + edge_row_bytes
        built.read_error(low, high, resp)
        ranges.append((low, high, resp))

    order = []
    for index in range(3):
        order += [group[index] for group in users] + valid[2 * index:2 * index + 2]
    order += valid[6:]
    built.enable()
    first, _ = gcn_setup.submit(built, setup, order)
    _expect_codes(order, first, wanted)
    built.wait(1)

    # Repair the rows, then run the same graphs in the same epoch
    for low, high, resp in ranges:
        built.memory.read_errors.remove((low, high, resp))
        built.raw_lines.append(f"errr {low:x} {high:x} {resp}")
        built.steps.append(f"heal {low:x} {high:x}")
    second, _ = gcn_setup.submit(built, setup, order)
    _expect_codes(order, second, {})
    for index in range(len(order)):
        if order[index].name.startswith("valid"):
            built.raw_lines.append(f"same 0 {index} 1 {index}")
    built.wait(2)
    return gen.finish(built, 1)


@case
def fault_bus_desc(seed):
    """Descriptor read errors on the first and the last descriptor of a job, and two in one."""
    built = gen.new_case("fault_bus_desc", seed)
    rng = gcn_setup.rng_for(seed, 106)
    setup = gen.place_gcn(built, rng, gcn.GcnConfig(graph_output=True))
    built.enable()
    for count, bad, resp in ((20, (0,), lay.RESP_DECERR), (20, (19,), lay.RESP_SLVERR),
                             (40, (3, 35), lay.RESP_DECERR)):
        batch = [gcn_setup.molecule(rng, int(rng.integers(5, 30)), name=f"molecule {i}")
                 for i in range(count)]
        fields = built.job(setup.program_addr, setup.table_addr, setup.weight_base, batch,
                           setup.stride)
        for index in bad:
            addr = fields["graph_desc_addr"] + 64 * index
            built.read_error(addr, addr + 64, resp)
        expect = built.submit(fields)
        for index in bad:
            assert [o.code for o in expect.graphs[index].outcomes] == [lay.ERR_DESC_BUS]
        expect.max_optional_faults = 15 * len(bad)
    built.wait(3)
    return gen.finish(built, 1)


@case
def fault_bus_weight(seed):
    """Layer image errors beside rejected, faulted and running graphs, one record each."""
    built = gen.new_case("fault_bus_weight", seed)
    rng = gcn_setup.rng_for(seed, 107)
    cfg = gcn.GcnConfig(graph_output=True)
    setup = gen.place_gcn(built, rng, cfg)
    built.enable()
    # The last error is answered 20,000 cycles late, so the graphs wait for it at the barrier
    for layer, resp, delay in ((2, lay.RESP_DECERR, 0), (0, lay.RESP_SLVERR, 0),
                               (2, lay.RESP_SLVERR, 20_000)):
        batch = [gcn_setup.molecule(rng, int(rng.integers(5, 40)), name=f"molecule {i}")
                 for i in range(20)]
        batch[3] = gen._override(batch[3], num_nodes=0)
        batch[7] = gen._override(batch[7], num_slots=33)
        batch[11] = gen.bad_col_range(batch[11])
        batch[15] = gen.bad_rowptr_start(batch[15])
        images = gcn.images(rng, cfg, setup.params)
        weight_copy, offsets = built.weights(images)
        image = weight_copy + 1024 * offsets[layer]
        last = image + 1024 * (len(images[layer]["data"]) // 1024) - 64
        built.read_error(last, last + 64, resp)
        if delay:
            built.raw_lines.append(f"slow {last:x} {last + 64:x} {delay}")
        fields = built.job(setup.program_addr, setup.table_addr, weight_copy, batch, setup.stride)
        expect = built.submit(fields)
        assert expect.code == lay.ERR_WEIGHT_BUS

    # The same weights read again without errors
    gcn_setup.submit(built, setup, batch[:8])
    built.wait(4)
    return gen.finish(built, 1)


# Layer image errors at the first burst

# Cycles at which the held descriptors or the held first image burst are answered
DESC_RELEASE = 3_000
IMAGE_RELEASE = 16_000

# Engine cycles at the barrier that show waves dispatched before the image error returned
BARRIER_WAIT_LEAST = 20_000


def _first_burst_error(name, seed, salt, before, count):
    """A job whose first image fails on its first burst, then a clean job."""
    built = gen.new_case(name, seed)
    built.settings["latency_max"] = 200
    rng = gcn_setup.rng_for(seed, salt)
    cfg = gcn.GcnConfig(graph_output=True)
    setup = gen.place_gcn(built, rng, cfg)
    batch = [gcn_setup.molecule(rng, int(rng.integers(4, 12)), name=f"molecule {i}")
             for i in range(count)]
    images = gcn.images(rng, cfg, setup.params)
    weight_copy, offsets = built.weights(images)
    assert offsets[0] == 0
    built.read_error(weight_copy, weight_copy + 64, lay.RESP_SLVERR)
    fields = built.job(setup.program_addr, setup.table_addr, weight_copy, batch, setup.stride)
    if before:
        # Answer no descriptor until long after the image error, so that no wave forms first
        low = fields["graph_desc_addr"]
        built.hold_reads(low, low + 64 * len(batch), count=len(batch), until=DESC_RELEASE)
    else:
        # Answer the failed burst late, so that waves wait for the image at the barrier
        built.hold_reads(weight_copy, weight_copy + 64, count=1, until=IMAGE_RELEASE)
        built.raw_lines.append(f"counter {PERF_BARRIER_IDLE} {BARRIER_WAIT_LEAST} {1 << 40}")
    built.enable()
    expect = built.submit(fields)
    assert expect.code == lay.ERR_WEIGHT_BUS

    # Every graph gets exactly one record, with WEIGHT_BUS
    expect.log[:] = [entry for entry in expect.log if entry.graph >= len(batch)]
    for index, graph in enumerate(expect.graphs):
        graph.outcomes[:] = [model.Outcome(code=lay.ERR_WEIGHT_BUS)]
        graph.words = {}
        expect.log.append(model.LogExpect(graph=index, code=lay.ERR_WEIGHT_BUS,
                                          sources=model.ALL_SOURCES))
    expect.max_optional_faults = 0

    # The next job runs clean on the good weights
    gcn_setup.submit(built, setup, batch[:12])
    built.wait(2)
    return gen.finish(built, 1)


@case
def fault_weight_before_dispatch(seed):
    """The first image burst of a job of 1,024 graphs fails before any wave is dispatched."""
    return _first_burst_error("fault_weight_before_dispatch", seed, 113, before=True,
                              count=1024)


@case
def fault_weight_after_dispatch(seed):
    """The first image burst fails after the job's first waves wait for it at the barrier."""
    return _first_burst_error("fault_weight_after_dispatch", seed, 114, before=False,
                              count=256)


@case
def fault_bus_job(seed):
    """Read errors on job descriptors, and write errors on status records and entries."""
    built = gen.new_case("fault_bus_job", seed, ring_sizes=(8, 8), cq_size=4)
    rng = gcn_setup.rng_for(seed, 108)
    setup = gen.place_gcn(built, rng, gcn.GcnConfig(graph_output=True))
    reference = [gcn_setup.molecule(rng, int(n), name=f"reference {n}") for n in (9, 17, 26)]
    built.enable()
    gcn_setup.submit(built, setup, reference)

    # Job descriptor read errors on one ring slot of each ring
    for ring, resp in ((0, lay.RESP_DECERR), (1, lay.RESP_SLVERR)):
        slot = built.ring_bases[ring] + 64 * built.ring_heads[ring]
        built.read_error(slot, slot + 64, resp)
        expect, _ = gcn_setup.submit(built, setup, reference, ring=ring)
        assert expect.code == lay.ERR_JOB_BUS and expect.job_id == 0
    gcn_setup.submit(built, setup, reference, ring=1)

    # Status records 4 to 7 of a job of eight fail with DECERR
    eight = [gcn_setup.molecule(rng, int(rng.integers(5, 30)), name=f"eight {i}")
             for i in range(8)]
    fields = built.job(setup.program_addr, setup.table_addr, setup.weight_base, eight,
                       setup.stride)
    built.write_error(fields["status_base"] + 64, fields["status_base"] + 128, lay.RESP_DECERR)
    result = built.submit(fields)
    assert sum(entry.extra for entry in result.log) == 4

    # The last completion entry fails with SLVERR, after the earlier entries landed
    earlier = len(built.jobs)
    built.wait(earlier)
    result, _ = gcn_setup.submit(built, setup, reference)
    built.raw_lines += [f"errw {built.cq_base:x} {built.cq_base + 64:x} {lay.RESP_SLVERR}",
                        f"skip {earlier}"]
    result.log.append(model.LogExpect(graph=0xFFFFFFFE, code=lay.ERR_WRITE_SLVERR,
                                      sources=(lay.SRC_COMMAND,), extra=True))
    built.wait(len(built.jobs))
    return gen.finish(built, 1)


# Malformed run


def _set_combinations(graph, count, rng):
    """Give the graph exactly count distinct edge combinations."""
    if graph.edges < count:
        raise ValueError("too few edges")
    space = [(a, b, c) for a in range(gcn.EDGE_VOCABS[0]) for b in range(gcn.EDGE_VOCABS[1])
             for c in range(gcn.EDGE_VOCABS[2])]
    chosen = [space[i] for i in rng.choice(len(space), size=count, replace=False)]
    graph.edge_codes = graph.edge_codes.copy()
    for edge in range(graph.edges):
        graph.edge_codes[edge, :3] = chosen[edge % count]
    graph.num_slots = count
    return graph


# Kind, the corruption, and the code it must give. A corruption of None patches the placed
# descriptor instead.
MALFORMED_KINDS = [
    ("node_count_zero", lambda g: gen._override(g, num_nodes=0), lay.ERR_NODE_COUNT),
    ("node_count_high", lambda g: gen._override(g, num_nodes=65), lay.ERR_NODE_COUNT),
    ("edge_count", lambda g: gen._override(g, num_edges=1025), lay.ERR_EDGE_COUNT),
    ("slot_count", lambda g: gen._override(g, num_slots=33), lay.ERR_SLOT_COUNT),
    ("misaligned", None, lay.ERR_GRAPH_ALIGN),
    ("output_size", None, lay.ERR_OUTPUT_SIZE),
    ("rowptr_start", gen.bad_rowptr_start, lay.ERR_ROWPTR_START),
    ("rowptr_order", gen.bad_rowptr_order, lay.ERR_ROWPTR_ORDER),
    ("rowptr_end", gen.bad_rowptr_end, lay.ERR_ROWPTR_END),
    ("col_range", col_range_equal, lay.ERR_COL_RANGE),
    ("col_order", col_order_down, lay.ERR_COL_ORDER),
    ("col_repeat", gen.bad_col_order, lay.ERR_COL_ORDER),
    ("node_code", gen.bad_node_code, lay.ERR_NODE_CODE),
    ("edge_code", gen.bad_edge_code, lay.ERR_EDGE_CODE),
    ("slot_overflow", lambda g: gen._override(g, num_slots=g.num_slots - 1),
     lay.ERR_SLOT_OVERFLOW),
]

MALFORMED_NODES = 32


@case
def fault_malformed(seed):
    """A batch run clean, then with a tenth of its graphs malformed, on the same engines.

    Every kind of malformed graph appears twice. Valid graphs declare five slots more than
    they use, a malformed graph declares two or sixteen, so that the pairing puts it before
    its partner in one wave and after it in another.
    """
    built = gen.new_case("fault_malformed", seed)
    built.settings["max_cycles"] = 3_000_000

    # Short latency, because the run is long and latency is not what it tests
    built.settings["latency_max"] = 100
    rng = gcn_setup.rng_for(seed, 109)
    cfg = gcn.GcnConfig(graph_output=False)
    setup = gen.place_gcn(built, rng, cfg)
    stride = 64 * MALFORMED_NODES * ceil_div(cfg.hidden, 32)
    total = 20 * len(MALFORMED_KINDS)

    # Malformed graphs at spread positions, never next to each other
    positions = [10 * index + int(rng.integers(1, 9)) for index in range(total // 10)]
    clean = []
    for index in range(total):
        graph = gcn_setup.molecule(rng, int(rng.integers(4, 17)),
                                   name=f"valid {index}")
        graph.num_slots = min(graph.num_slots + 5, 32)
        clean.append(graph)
    malformed = list(clean)
    wanted = {}
    for number, position in enumerate(positions):
        kind, corrupt, code = MALFORMED_KINDS[number // 2]
        place = ("first", "second")[number % 2]
        graph = gcn_setup.molecule(rng, int(rng.integers(12, MALFORMED_NODES + 1)),
                                   name=f"{kind} {place}")
        _set_combinations(graph, 2 if place == "first" else 16, rng)
        clean[position] = gcn_setup.copy_graph(graph, name=f"clean {kind} {place}")
        bad = gcn_setup.copy_graph(graph)
        if corrupt is not None:
            bad = corrupt(bad)
        elif kind == "output_size":
            gen._override(bad, num_nodes=MALFORMED_NODES + 1)
        malformed[position] = bad
        wanted[bad.name] = code
    built.enable()
    clean_fields = built.job(setup.program_addr, setup.table_addr, setup.weight_base, clean,
                             stride)
    clean_expect = built.submit(clean_fields)
    _expect_codes(clean, clean_expect, {})
    bad_fields = built.job(setup.program_addr, setup.table_addr, setup.weight_base, malformed,
                           stride, isolate=True)
    for index, graph in enumerate(malformed):
        if graph.name == "misaligned first":
            _patch_desc(built, bad_fields, index, rowptr_addr=lambda value: value + 2)
        elif graph.name == "misaligned second":
            _patch_desc(built, bad_fields, index, edge_attr_addr=lambda value: value + 32)
    bad_expect = built.submit(bad_fields, ring=1)
    _expect_codes(malformed, bad_expect, wanted)

    # Every valid graph must match its clean run word for word
    for index in range(total):
        if index not in positions:
            built.raw_lines.append(f"same 0 {index} 1 {index}")
    built.wait(2)
    return gen.finish(built, 1)


# Watchdog

REG_WDOG_MEM_TERM = 0x090
SHORT_MEM_TERM = 1024

# Detail words of an expiry in each phase, with the mask of the bits compared above them
EXPIRED_IN_LOAD = (0xE000FFFF << 32) | 0x80000000
EXPIRED_IN_COMPUTE = (0xE0000000 << 32) | 0x40000000
EXPIRED_IN_WRITEBACK = (0xE000FFFF << 32) | 0x20000000


def _watchdog_case(name, seed, max_cycles=400_000):
    built = gen.new_case(name, seed)
    built.settings["latency_max"] = 200
    built.settings["max_cycles"] = max_cycles
    built.steps.append(f"regw {REG_WDOG_MEM_TERM:x} {SHORT_MEM_TERM:x}")
    return built


def _expect_watchdog(expect, held, detail, writes=0, partners=1):
    """Held graphs expire, and any one other graph per held wave may expire with them."""
    for index, graph in enumerate(expect.graphs):
        if index in held:
            if not writes:
                graph.words = {}
            graph.outcomes[:] = [model.Outcome(code=lay.ERR_WATCHDOG, writes=writes)]
            expect.log[:] = [entry for entry in expect.log if entry.graph != index]
            expect.log.append(model.LogExpect(graph=index, code=lay.ERR_WATCHDOG,
                                              sources=model.ALL_SOURCES, detail=detail))
        else:
            graph.outcomes.append(model.Outcome(code=lay.ERR_WATCHDOG, writes=writes))
            expect.log.append(model.LogExpect(graph=index, code=lay.ERR_WATCHDOG,
                                              sources=model.ALL_SOURCES, required=False))
    expect.max_optional_faults = partners * len(held)


@case
def fault_wdog_load(seed):
    """Two graphs whose column indices or edge attributes are never answered, then a job more."""
    built = _watchdog_case("fault_wdog_load", seed)
    rng = gcn_setup.rng_for(seed, 110)
    setup = gen.place_gcn(built, rng, gcn.GcnConfig(graph_output=False))
    batch = [gcn_setup.molecule(rng, int(rng.integers(6, 30)), name=f"molecule {i}")
             for i in range(24)]
    fields = built.job(setup.program_addr, setup.table_addr, setup.weight_base, batch,
                       setup.stride, isolate=True)
    held = {5: "colidx_addr", 17: "edge_attr_addr"}
    built.enable()
    expect = built.submit(fields)
    for index, array in held.items():
        desc = lay.decode_graph(built.memory.read(fields["graph_desc_addr"] + 64 * index, 64))
        built.raw_lines.append(f"hold {desc[array]:x} {desc[array] + 64:x}")
    _expect_watchdog(expect, held, EXPIRED_IN_LOAD)

    # The block runs on with two read IDs fewer
    gcn_setup.submit(built, setup, batch[:8])
    built.wait(2)
    return gen.finish(built, 1)


WDOG_COMPUTE_PROGRAM = """\
program regions=3 wpn=1 out_kind=node out_region=2 out_width=16
layer image_offset={offset0} image_tiles={tiles0} edge_word_offset=0 edge_words=0
pass gemm gemm_in=0 gemm_out=1 in_width=32 tile=0 shift=12 out_width=16
layer image_offset={offset1} image_tiles={tiles1} edge_word_offset=0 edge_words=1
pass route in_width=16 out_width=16 src=1 dst=1 out=2 edge_chunk=0 agg=sum
    msg ADD T0, SRC, EDGE
"""


def _wdog_compute(name, seed, alone):
    """A slot fetch for the second layer never answered, while the wave computes the first.

    The first layer uses no edge vectors, so the held graph's wave can start computing
    before it needs the edge-table row that never returns.
    """
    built = _watchdog_case(name, seed, max_cycles=800_000)
    built.settings["idle_limit"] = 600_000
    rng = gcn_setup.rng_for(seed, 111)
    cfg = gcn.GcnConfig(node_width=32, hidden=16, graph_output=False)
    params = gcn.make_params(rng, cfg)
    table_addr, _, edge_refs = built.tables(params["node_tables"], params["edge_tables"],
                                            cfg.node_width, gcn.EDGE_ROW_WORDS, gcn.NODE_GROUPS)
    w0 = gcn.gemm_tiles(rng, params["w0"])
    spare = gcn.gemm_tiles(rng, params["w1"])
    images = [{"data": w0}, {"data": spare}]
    weight_base, offsets = built.weights(images)
    program, _ = asm.assemble(WDOG_COMPUTE_PROGRAM.format(
        offset0=offsets[0], tiles0=len(w0) // 1024, offset1=offsets[1],
        tiles1=len(spare) // 1024))
    program_addr = built.program(program)

    # One edge combination that only the held graph uses
    batch = [gcn_setup.molecule(rng, int(rng.integers(4, 11)), name=f"molecule {i}")
             for i in range(12)]
    code = gcn.EDGE_VOCABS[0] - 1
    gen._reserve_codes(batch, edge_code=(0, code))
    held = 4
    if alone:
        # Declare every slot, so that the graph pairs with none and its bound stays short
        batch[held] = gcn_setup.molecule(rng, 2, name="held")
        gen._reserve_codes([batch[held]], edge_code=(0, code))
    batch[held].edge_codes[0, 0] = code
    batch[held].num_slots = 32 if alone else batch[held].slots_used(3)
    fields = built.job(program_addr, table_addr, weight_base, batch, 64 * 64)
    built.enable()
    expect = built.submit(fields)
    row = edge_refs[0][0] + code * 64 * gcn.EDGE_ROW_WORDS
    built.raw_lines.append(f"hold {row:x} {row + 64 * gcn.EDGE_ROW_WORDS:x}")
    _expect_watchdog(expect, {held}, EXPIRED_IN_COMPUTE)
    built.wait(1)
    return gen.finish(built, 1)


@case
def fault_wdog_compute(seed):
    """The held graph of two nodes alone in its wave, a compute bound of about 89,000 cycles."""
    return _wdog_compute("fault_wdog_compute", seed, alone=True)


@case
def fault_wdog_compute_pair(seed):
    """The held graph paired, a compute bound of about 160,000 cycles."""
    return _wdog_compute("fault_wdog_compute_pair", seed, alone=False)


@case
def fault_wdog_writeback(seed):
    """Write responses that never return, for a node-level and a graph-level output.

    The held graph's output data lands in memory, but it cannot be answered, so the graph
    expires in its write-back with part of its output written.
    """
    built = _watchdog_case("fault_wdog_writeback", seed)
    rng = gcn_setup.rng_for(seed, 112)
    built.enable()
    for graph_output, held in ((False, 3), (True, 6)):
        setup = gen.place_gcn(built, rng, gcn.GcnConfig(graph_output=graph_output))
        batch = [gcn_setup.molecule(rng, int(rng.integers(6, 30)), name=f"molecule {i}")
                 for i in range(12)]
        fields = built.job(setup.program_addr, setup.table_addr, setup.weight_base, batch,
                           setup.stride)
        expect = built.submit(fields)
        slot = fields["output_base"] + held * setup.stride
        built.hold_writes(slot, slot + 64, count=1_000_000)
        _expect_watchdog(expect, {held}, EXPIRED_IN_WRITEBACK, writes=2)

    # The block runs on with two write IDs fewer
    gcn_setup.submit(built, setup, batch[:6])
    built.wait(3)
    return gen.finish(built, 1)
