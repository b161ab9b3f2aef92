"""Top-level cases of bus-error details, the layer-image read rate and lost fills."""

import numpy as np

import gcn_setup
import pgn_asm as asm
import pgn_gcn as gcn
import pgn_layout as lay
import pgn_model as model
from cases_fault import EXPIRED_IN_LOAD
from cases_watchdog import _table_row
from gen_case import _reserve_codes, _table_refs, case, finish, new_case, place_gcn
from pgn_layout import ceil_div

# One GEMM layer from region 0 to region 1, written back as node-level output
GEMM_PROGRAM = """\
program regions=2 wpn={wpn} out_kind=node out_region=1 out_width={out_width}
layer image_offset=0 image_tiles={tiles} edge_word_offset=0 edge_words=0
pass gemm gemm_in=0 gemm_out=1 in_width={in_width} tile=0 shift=12 out_width={out_width}
"""


def _gemm_job(built, rng, node_width, out_width, tiles=None, weight_offset=0):
    """Tables, a one-layer GEMM program and its image, padded to a tile count and placed
    at an offset from a 4 KiB page."""
    cfg = gcn.GcnConfig(node_width=node_width)
    params = gcn.make_params(rng, cfg)
    table_addr, _, _ = built.tables(params["node_tables"], params["edge_tables"], node_width,
                                    gcn.EDGE_ROW_WORDS, gcn.NODE_GROUPS)
    weights = rng.integers(-600, 601, size=(out_width, node_width)).astype(np.int64)
    data = gcn.gemm_tiles(rng, weights)
    tiles = tiles or len(data) // 1024
    data += rng.integers(-128, 128, size=(1024 * tiles - len(data)) // 2).astype("<i2").tobytes()

    # Place the image at the offset, which must keep it 64-byte aligned
    assert weight_offset % 64 == 0
    page = built.alloc(1024 * tiles + weight_offset, align=4096)
    weight_base = page + weight_offset
    built.memory.write(weight_base, data)
    wpn = ceil_div(max(node_width, out_width), 32)
    program, _ = asm.assemble(GEMM_PROGRAM.format(wpn=wpn, out_width=out_width, tiles=tiles,
                                                  in_width=node_width))
    stride = 64 * 64 * ceil_div(out_width, 32)
    return table_addr, weight_base, built.program(program), stride


def _codes(expect):
    return [[outcome.code for outcome in graph.outcomes] for graph in expect.graphs]


def _report_details(name, expect):
    for entry in expect.log:
        if entry.detail is not None and entry.detail >= 0:
            details = ", ".join(f"{detail:#x}" for detail in (entry.detail,) + entry.alternatives)
            print(f"{name}: graph {entry.graph} code {entry.code:#x} detail {details}")


# Fill errors


# Cycles by which the failed edge row is answered late, so that the lookups of every
# graph that reaches the layer meanwhile merge into its fill. A wave that waits on the
# failed fill holds its engine's compute path, so only lookups from the other engine or
# from the same wave can merge. Fewer reads of the row than users show that some did.
MERGE_DELAY = 10_000
EDGE_USERS = 6


@case
def fault_fill_detail(seed):
    """Failed table reads log the failing beat's address, for node encodings, slot vectors
    and the waiters that merged into a failed fill.

    Job A's graphs read node table 2, all of whose rows answer SLVERR. In job B, on other
    tables, one edge-table row answers DECERR 10,000 cycles late, and the first six graphs
    use it in the same edge combination, so that lookups of it merge into another's fill.
    """
    built = new_case("fault_fill_detail", seed)
    rng = gcn_setup.rng_for(seed, 501)
    cfg = gcn.GcnConfig(graph_output=False)
    built.enable()

    # Every row of node table 2 fails
    setup = place_gcn(built, rng, cfg)
    table = _table_refs(built, setup)
    base, vocab = table["node_tables"][2]
    row_bytes = 64 * ceil_div(cfg.node_width, 32)
    built.read_error(base, base + vocab * row_bytes, lay.RESP_SLVERR)
    pair = [gcn_setup.molecule(rng, nodes, name=f"node fill {nodes}") for nodes in (12, 21)]
    for graph in pair:
        graph.node_codes[0, 2] = 1
    first, _ = gcn_setup.submit(built, setup, pair)
    assert _codes(first) == [[lay.ERR_FILL_SLVERR]] * 2, _codes(first)
    _report_details("fault_fill_detail", first)
    built.wait(1)

    # One edge row fails late, used by the first six graphs
    other = place_gcn(built, rng, cfg)
    table = _table_refs(built, other)
    code = gcn.EDGE_VOCABS[1] - 1
    row_bytes = 64 * gcn.EDGE_ROW_WORDS
    low = table["edge_tables"][1][0] + code * row_bytes
    users = [gcn_setup.molecule(rng, int(rng.integers(8, 24)), name=f"edge fill {i}")
             for i in range(EDGE_USERS)]
    valid = [gcn_setup.molecule(rng, int(rng.integers(5, 30)), name=f"valid {i}")
             for i in range(6)]
    _reserve_codes(users + valid, edge_code=(1, code))
    for graph in users:
        graph.edge_codes[graph.edges // 2, :3] = (0, code, 0)
        graph.num_slots = graph.slots_used(3)
    built.read_error(low, low + row_bytes, lay.RESP_DECERR)
    built.raw_lines.append(f"slow {low:x} {low + row_bytes:x} {MERGE_DELAY}")
    built.raw_lines.append(f"reads {low:x} {low + row_bytes:x} {EDGE_USERS - 1}")
    second, _ = gcn_setup.submit(built, other, users + valid)
    assert (_codes(second) == [[lay.ERR_FILL_DECERR]] * EDGE_USERS + [[lay.ERR_NONE]] * 6), \
        _codes(second)
    assert [entry.detail for entry in second.log] == [model.bus_detail(low)] * EDGE_USERS
    _report_details("fault_fill_detail", second)
    built.wait(2)
    return finish(built, 1)


# Write errors

WRITE_WIDTH = 128
WRITE_NODE_WIDTH = 64

# Lines of the slot that fail, and the cycles by which a burst's response is held back
# so that the other failed burst's response returns first
EARLY_LINE = 20
LATE_LINE = 180
RESPONSE_DELAY = 3_000


@case
def fault_write_detail(seed):
    """Failed output writes log the failed burst's first address, and with two failed
    bursts the code and address of the one whose response returned first.

    Each job has one graph of 48 to 64 nodes with 128 output features, so its slot is 192
    to 256 lines. Job 1 fails line 20 with DECERR. Jobs 2 to 5 also fail line 180 with
    SLVERR. Job 2 holds back the response of line 20, job 3 that of line 180, and jobs 4
    and 5 leave the order to the memory model.
    """
    built = new_case("fault_write_detail", seed)
    rng = gcn_setup.rng_for(seed, 502)
    table_addr, weight_base, program_addr, stride = _gemm_job(built, rng, WRITE_NODE_WIDTH,
                                                              WRITE_WIDTH)
    words = ceil_div(WRITE_WIDTH, 32)
    built.enable()
    plans = [(False, None), (True, EARLY_LINE), (True, LATE_LINE), (True, None), (True, None)]
    for index, (second_error, delayed) in enumerate(plans):
        graph = gcn_setup.molecule(rng, int(rng.integers(48, 65)), name=f"write {index}")
        assert words * graph.nodes > LATE_LINE
        fields = built.job(program_addr, table_addr, weight_base, [graph], stride)
        slot = fields["output_base"]
        built.write_error(slot + 64 * EARLY_LINE, slot + 64 * EARLY_LINE + 64, lay.RESP_DECERR)
        if second_error:
            built.write_error(slot + 64 * LATE_LINE, slot + 64 * LATE_LINE + 64,
                              lay.RESP_SLVERR)
        if delayed is not None:
            line = slot + 64 * delayed
            built.raw_lines.append(f"slowb {line:x} {line + 64:x} {RESPONSE_DELAY}")
        expect = built.submit(fields)
        codes = _codes(expect)[0]
        if not second_error:
            assert codes == [lay.ERR_WRITE_DECERR], codes
        else:
            assert sorted(codes) == [lay.ERR_WRITE_SLVERR, lay.ERR_WRITE_DECERR], codes

        # The response held back returns last, so the other burst names the graph's error
        if delayed is not None:
            first = lay.ERR_WRITE_SLVERR if delayed == EARLY_LINE else lay.ERR_WRITE_DECERR
            outcomes = expect.graphs[0].outcomes
            outcomes.sort(key=lambda outcome: outcome.code != first)
            expect.max_optional_faults = 0
        print(f"fault_write_detail: job {index}, {graph.nodes} nodes, {words * graph.nodes} "
              f"lines, failed lines {EARLY_LINE}" + (f" and {LATE_LINE}" if second_error else "")
              + (f", response of line {delayed} held back" if delayed is not None else ""))
    built.wait(len(plans))
    return finish(built, 1)


# Layer-image read rate

RATE_TILES = 512
RATE_LATENCY = 200

# Least read rate in beats per thousand cycles from the image's first beat to its last. At
# full rate the port carries one beat a cycle, and the slack covers the other reads of the
# job that share the port and the ramp at either end of the image.
RATE_LEAST = 990


def _weight_rate(name, seed, weight_offset):
    """One small graph whose single layer image of 512 tiles is read at a fixed latency of
    200 cycles with every ready high and no gap between beats."""
    built = new_case(name, seed)
    built.settings.update({"latency_min": RATE_LATENCY, "latency_max": RATE_LATENCY,
                           "aw_ready": 100, "w_ready": 100, "ar_ready": 100, "r_valid": 100,
                           "b_valid": 100})
    rng = gcn_setup.rng_for(seed, 503)
    table_addr, weight_base, program_addr, stride = _gemm_job(
        built, rng, 32, 16, tiles=RATE_TILES, weight_offset=weight_offset)
    built.raw_lines.append(f"rate {weight_base:x} {weight_base + 1024 * RATE_TILES:x} "
                           f"{RATE_LEAST}")
    print(f"{name}: weight_base {weight_base:#x}, {RATE_TILES} tiles, least rate "
          f"{RATE_LEAST / 1000:.3f} beats per cycle")
    graph = gcn_setup.molecule(rng, 10, name="small")
    fields = built.job(program_addr, table_addr, weight_base, [graph], stride)
    built.enable()
    expect = built.submit(fields)
    assert _codes(expect) == [[lay.ERR_NONE]]
    built.wait(1)
    return finish(built, 1)


@case
def weight_rate_unaligned(seed):
    """The image's base 64-byte aligned but 0x3c0 past a 4 KiB page."""
    return _weight_rate("weight_rate_unaligned", seed, 0x3C0)


@case
def weight_rate_aligned(seed):
    """The image's base on a 4 KiB page."""
    return _weight_rate("weight_rate_aligned", seed, 0)


# Fills that never return

LOST_FILLS = 9
LOST_MEM_TERM = 40
CLEAN_MEM_TERM = 400
LOST_LATENCY = (20, 60)


@case
def lost_fills(seed):
    """Nine single-graph jobs in turn, each needing one new node-table row whose read is
    never answered, so that each graph expires in its load. Then a job on fresh tables,
    which must complete bit-exact with eight fewer read IDs."""
    built = new_case("lost_fills", seed)
    built.settings["latency_min"], built.settings["latency_max"] = LOST_LATENCY
    rng = gcn_setup.rng_for(seed, 504)
    setup = place_gcn(built, rng, gcn.GcnConfig(graph_output=False))
    codes = [gcn.NODE_VOCABS[0] - 1 - index for index in range(LOST_FILLS)]
    held = [gcn_setup.molecule(rng, int(rng.integers(4, 9)), name=f"held {i}")
            for i in range(LOST_FILLS)]
    for code in codes:
        _reserve_codes(held, node_code=(0, code))
    built.reg_write(lay.REG_WDOG_MEM_TERM, LOST_MEM_TERM)
    built.enable()
    for index, (graph, code) in enumerate(zip(held, codes)):
        graph.node_codes[0, 0] = code
        built.hold_reads(*_table_row(built, setup, 0, code), count=1_000_000)
        expect, _ = gcn_setup.submit(built, setup, [graph])
        expect.graphs[0].outcomes[:] = [model.Outcome(code=lay.ERR_WATCHDOG)]
        expect.graphs[0].words = {}
        expect.log[:] = [model.LogExpect(graph=0, code=lay.ERR_WATCHDOG,
                                         sources=model.ALL_SOURCES, detail=EXPIRED_IN_LOAD)]
        expect.max_optional_faults = 0
        built.wait(index + 1)

    # A clean job on fresh tables at the usual memory term
    built.reg_write(lay.REG_WDOG_MEM_TERM, CLEAN_MEM_TERM)
    fresh = place_gcn(built, rng, gcn.GcnConfig(graph_output=False))
    batch = [gcn_setup.molecule(rng, int(rng.integers(6, 30)), name=f"clean {i}")
             for i in range(12)]
    clean, _ = gcn_setup.submit(built, fresh, batch, generation=2)
    assert _codes(clean) == [[lay.ERR_NONE]] * len(batch)
    clean.max_optional_faults = 0
    built.wait(LOST_FILLS + 1)
    return finish(built, 2)
