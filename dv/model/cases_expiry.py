"""Top-level cases of watchdog expiries in mid-pass and of late fills after an expiry."""

import numpy as np

import gcn_setup
import pgn_asm as asm
import pgn_gcn as gcn
import pgn_gin as gin
import pgn_layout as lay
import pgn_model as model
from cases_fault import EXPIRED_IN_COMPUTE, EXPIRED_IN_LOAD
from cases_watchdog import TERM, _table_row
from gen_case import case, finish, new_case, place_gcn

PERF_MAC = 2
PERF_CONV_MAC = 14

# Layer 0 reads no edge vectors, so a held edge row stalls the wave before layer 1. Layer
# 1 projects and routes in one pass whose sequences are chains of 16-lane table ops,
# which keeps each routed chunk busy for hundreds of cycles.
MID_CHUNK_PROGRAM = """\
program regions=4 wpn=1 out_kind=node out_region=3 out_width=32
layer image_offset={offset0} image_tiles={tiles0} edge_word_offset=0 edge_words=0
pass gemm gemm_in=0 gemm_out=1 in_width=32 tile=0 shift=12 out_width=32
layer image_offset={offset1} image_tiles={tiles1} edge_word_offset=0 edge_words=1
pass gemm route gemm_in=1 gemm_out=2 in_width=32 tile=0 shift=12 out_width=32
    src=2 dst=1 out=3 edge_chunk=0 agg=sum
    msg SQRT T0, SRC
    msg EXP T1, T0
    msg LOG T2, T1
    msg RECIP T3, T2
    msg SQRT T1, T3
    msg SHR T2, T1, 8
    msg ADD T3, SRC, EDGE
    msg ADD T0, T3, T2
    upd SQRT T1, AGG
    upd EXP T2, T1
    upd LOG T3, T2
    upd RECIP T1, T3
    upd SQRT T2, T1
    upd EXP T3, T2
    upd LOG T1, T3
    upd RECIP T2, T1
    upd SQRT T3, T2
    upd SHR T1, T3, 8
    upd ADD T2, AGG, DST
    upd ADD T0, T2, T1
"""

MID_CHUNK_WIDTH = 32
MID_CHUNK_TERM = 512
MID_CHUNK_PASSES = 2
MID_CHUNK_LAYERS = 2

# Edge rows held for the stalled graphs, one (attribute, code) each
HELD_EDGE_ROWS = ((0, 4), (0, 3), (1, 5), (1, 4))

# Each stalled star has a node count of its own, by which the watchdog probe knows its
# wave. Its row is released once the wave has counted its compute bound less the lead,
# so the release follows the star wherever its stall began. The pass starts about 35
# counted cycles after a release and lasts 1,300 to 1,700 cycles for these stars, so
# these leads keep each expiry well inside it. The fourth row is never answered.
MID_CHUNK_NODES = (6, 7, 8, 9)
MID_CHUNK_LEAD = (300, 650, 1_000)

# The released graphs must expire in compute in pass 1, which is layer 1, and the graph
# whose row never returns in compute at any pass
EXPIRED_IN_LAST_PASS = (0xE000FFFF << 32) | 0x40000000 | (1 << 8) | 1


def star_bound(nodes, passes, layers, term, wpn=1):
    """Compute bound of a star alone in its wave."""
    return 640 * (64 + nodes + nodes - 1) * passes * wpn + layers * term


def _aim(built, row, nodes, lead, pass_index, bound):
    """Hold a row's first read until the star of a node count has counted bound - lead
    compute cycles, and require the star to expire inside the given pass."""
    built.raw_lines.append(f"aim {row[0]:x} {row[1]:x} {nodes} {bound - lead} {pass_index} "
                           f"{bound} -1 0")


def _aim_reference(built, row, nodes, first, offset, pass_index, bound):
    """The same, with the lead taken from the star's reference in the run: the offset,
    the reference's passes from the first one up to the aimed one, and half the aimed
    pass."""
    built.raw_lines.append(f"aim {row[0]:x} {row[1]:x} {nodes} 0 {pass_index} {bound} "
                           f"{first} {offset}")


def _stars(rng, sizes, rows, prefix):
    """Stars into node 0 that pair with no graph, each with its first edge on one row."""
    stars = []
    for nodes, (attr, code) in zip(sizes, rows):
        graph = gcn_setup.star(rng, nodes, 0, name=f"{prefix} {nodes}")
        _clear_codes(graph, rows)
        graph.edge_codes[0, attr] = code
        graph.num_slots = 32
        stars.append(graph)
    return stars


def _references(stars, rows):
    """Copies of stars whose first edge takes a code that is never held, one the star does
    not use where there is one, which run their passes to the end, so that the probe
    knows how long each pass lasts."""
    held = {attr: {code for row_attr, code in rows if row_attr == attr} for attr, _ in rows}
    copies = []
    for graph, (attr, _) in zip(stars, rows):
        copy = gcn_setup.copy_graph(graph, name=f"reference {graph.nodes}")
        codes = set(range(gcn.EDGE_VOCABS[attr])) - held[attr]
        unused = codes - set(int(code) for code in graph.edge_codes[:, attr])
        copy.edge_codes[0, attr] = min(unused or codes)
        copies.append(copy)
    return copies


def _unique_sizes(sizes, graphs_list):
    """No other graph, alone or with a partner, may have an aimed star's node count."""
    counts = [graph.nodes for graph in graphs_list]
    taken = set(counts) | {a + b for i, a in enumerate(counts) for b in counts[i + 1:]}
    assert not taken & set(sizes), f"a wave of the other graphs may have {taken & set(sizes)} nodes"


def _clear_codes(graph, rows):
    """Move a graph's edges off the held rows."""
    graph.edge_codes = graph.edge_codes.copy()
    for attr, code in rows:
        column = graph.edge_codes[:, attr]
        graph.edge_codes[:, attr] = np.where(column == code, 0, column)


def _hold_after(built, low, high, trigger, delay):
    """Hold the first read burst touching a range until delay cycles after a trigger read."""
    built.raw_lines.append(f"holdt {low:x} {high:x} 1 {trigger[0]:x} {trigger[1]:x} {delay}")


def _gemm_macs(graph):
    """Multiply-accumulates of each GEMM pass of the mid-chunk program."""
    return graph.nodes * MID_CHUNK_WIDTH * MID_CHUNK_WIDTH


@case
def wdog_compute_mid_chunk(seed):
    """Waves that stall on an edge row before layer 1, three of them released shortly
    before their compute bound so that they expire while the pass projects and routes."""
    built = new_case("wdog_compute_mid_chunk", seed)
    built.settings["latency_max"] = 200
    built.settings["max_cycles"] = 600_000
    rng = gcn_setup.rng_for(seed, 120)
    cfg = gcn.GcnConfig(node_width=MID_CHUNK_WIDTH, hidden=MID_CHUNK_WIDTH, graph_output=False)
    params = gcn.make_params(rng, cfg)
    table_addr, _, edge_refs = built.tables(params["node_tables"], params["edge_tables"],
                                            cfg.node_width, gcn.EDGE_ROW_WORDS, gcn.NODE_GROUPS)
    w0 = gcn.gemm_tiles(rng, params["w0"])
    w1 = gcn.gemm_tiles(rng, params["w1"])
    images = [{"data": w0}, {"data": w1}]
    weight_base, offsets = built.weights(images)
    program, _ = asm.assemble(MID_CHUNK_PROGRAM.format(
        offset0=offsets[0], tiles0=len(w0) // 1024, offset1=offsets[1], tiles1=len(w1) // 1024))
    program_addr = built.program(program)
    stride = 64 * 64

    # Stars into node 0, so every message goes to one MPU, a reference star for each
    # released one, and molecules too large to share an aimed star's node count
    stalled = _stars(rng, MID_CHUNK_NODES, HELD_EDGE_ROWS, "stalled")
    released_sizes = MID_CHUNK_NODES[:len(MID_CHUNK_LEAD)]
    references = _references(stalled[:len(MID_CHUNK_LEAD)], HELD_EDGE_ROWS)
    others = [gcn_setup.molecule(rng, int(rng.integers(12, 21)), name=f"molecule {i}")
              for i in range(8)]
    after = [gcn_setup.molecule(rng, int(rng.integers(33, 41)), name=f"after {i}")
             for i in range(16)]
    for graph in others + after:
        _clear_codes(graph, HELD_EDGE_ROWS)
        graph.num_slots = graph.slots_used(3)
    _unique_sizes(MID_CHUNK_NODES, others + after)

    # Release each row its lead before its star's expiry, and never the fourth
    row_bytes = 64 * gcn.EDGE_ROW_WORDS
    rows = [(edge_refs[attr][0] + code * row_bytes, edge_refs[attr][0] + (code + 1) * row_bytes)
            for attr, code in HELD_EDGE_ROWS]
    for row, nodes, lead in zip(rows, released_sizes, MID_CHUNK_LEAD):
        bound = star_bound(nodes, MID_CHUNK_PASSES, MID_CHUNK_LAYERS, MID_CHUNK_TERM)
        _aim(built, row, nodes, lead, 1, bound)
    built.hold_reads(*rows[-1], count=1)

    built.reg_write(lay.REG_WDOG_MEM_TERM, MID_CHUNK_TERM)
    built.enable()
    built.submit(built.job(program_addr, table_addr, weight_base, references, stride))
    built.wait(1)
    first = built.submit(built.job(program_addr, table_addr, weight_base, stalled + others,
                                   stride))
    second = built.submit(built.job(program_addr, table_addr, weight_base, after, stride))

    # Every stalled graph expires, the released ones inside the last pass
    for index in range(len(stalled)):
        result = first.graphs[index]
        result.outcomes[:] = [model.Outcome(code=lay.ERR_WATCHDOG)]
        result.words = {}
        detail = EXPIRED_IN_LAST_PASS if index < len(MID_CHUNK_LEAD) else EXPIRED_IN_COMPUTE
        first.log.append(model.LogExpect(graph=index, code=lay.ERR_WATCHDOG,
                                         sources=model.ALL_SOURCES, detail=detail))
    first.max_optional_faults = 0

    # Count each released graph's layer 1 GEMM, at least in part, and never the GEMM of
    # the graph that stays stalled, so that a release after its expiry fails the case
    settled = sum(2 * _gemm_macs(graph) for graph in references + others + after)
    settled += sum(_gemm_macs(graph) for graph in stalled)
    settled_conv = sum(_gemm_macs(graph) for graph in references + others + after)
    released = [_gemm_macs(graph) for graph in stalled[:len(MID_CHUNK_LEAD)]]
    least = sum(released) - min(released) + 1
    for counter, base in ((PERF_MAC, settled), (PERF_CONV_MAC, settled_conv)):
        built.raw_lines.append(f"counter {counter} {base + least} {base + sum(released)}")
    for result in second.graphs:
        assert [outcome.code for outcome in result.outcomes] == [lay.ERR_NONE]
    built.wait(3)
    return finish(built, 1)


# Expiries while the flushed units may still have feature-memory reads queued

# One held edge row for each star, and how many counted cycles before the star's expiry
# it is released
FLUSH_ROWS = ((0, 4), (0, 3), (1, 5), (1, 4))
FLUSH_NODES = (6, 7, 8, 9)
FLUSH_LEAD = (300, 500, 700, 900)


@case
def wdog_flush_contention(seed):
    """A star on four engines stalls before its projecting and routing pass and resumes
    shortly before its compute bound, so that it expires while its GEMM rows, source
    pieces and destination pieces contend for the feature memory. The engines' next
    waves must be bit-exact."""
    built = new_case("wdog_flush_contention", seed)
    built.settings["latency_max"] = 200
    built.settings["max_cycles"] = 600_000
    rng = gcn_setup.rng_for(seed, 122)
    cfg = gcn.GcnConfig(node_width=MID_CHUNK_WIDTH, hidden=MID_CHUNK_WIDTH, graph_output=False)
    params = gcn.make_params(rng, cfg)
    table_addr, _, edge_refs = built.tables(params["node_tables"], params["edge_tables"],
                                            cfg.node_width, gcn.EDGE_ROW_WORDS, gcn.NODE_GROUPS)
    w0 = gcn.gemm_tiles(rng, params["w0"])
    w1 = gcn.gemm_tiles(rng, params["w1"])
    weight_base, offsets = built.weights([{"data": w0}, {"data": w1}])
    program, _ = asm.assemble(MID_CHUNK_PROGRAM.format(
        offset0=offsets[0], tiles0=len(w0) // 1024, offset1=offsets[1], tiles1=len(w1) // 1024))
    program_addr = built.program(program)
    stride = 64 * 64

    # Stars that pair with no graph, each with one edge on its own held row, and their
    # references
    stalled = _stars(rng, FLUSH_NODES, FLUSH_ROWS, "stalled")
    references = _references(stalled, FLUSH_ROWS)

    # Each engine's next waves, loaded during the stall and run after the flush
    after = [gcn_setup.molecule(rng, int(rng.integers(24, 41)), name=f"after {i}")
             for i in range(24)]
    for graph in after:
        _clear_codes(graph, FLUSH_ROWS)
        graph.num_slots = graph.slots_used(3)
    _unique_sizes(FLUSH_NODES, after)

    # Release each row its lead before its star's expiry
    row_bytes = 64 * gcn.EDGE_ROW_WORDS
    for (attr, code), nodes, lead in zip(FLUSH_ROWS, FLUSH_NODES, FLUSH_LEAD):
        low = edge_refs[attr][0] + code * row_bytes
        bound = star_bound(nodes, MID_CHUNK_PASSES, MID_CHUNK_LAYERS, MID_CHUNK_TERM)
        _aim(built, (low, low + row_bytes), nodes, lead, 1, bound)

    built.reg_write(lay.REG_WDOG_MEM_TERM, MID_CHUNK_TERM)
    built.enable()
    built.submit(built.job(program_addr, table_addr, weight_base, references, stride))
    built.wait(1)
    first = built.submit(built.job(program_addr, table_addr, weight_base, stalled, stride))
    second = built.submit(built.job(program_addr, table_addr, weight_base, after, stride))
    for index in range(len(stalled)):
        result = first.graphs[index]
        result.outcomes[:] = [model.Outcome(code=lay.ERR_WATCHDOG)]
        result.words = {}
        first.log.append(model.LogExpect(graph=index, code=lay.ERR_WATCHDOG,
                                         sources=model.ALL_SOURCES,
                                         detail=EXPIRED_IN_LAST_PASS))
    first.max_optional_faults = 0
    for result in second.graphs:
        assert [outcome.code for outcome in result.outcomes] == [lay.ERR_NONE]

    # Count part of every star's layer 1 GEMM, so that a star that expired before its
    # row returned fails the case
    base = sum(2 * _gemm_macs(graph) for graph in references + after)
    base += sum(_gemm_macs(graph) for graph in stalled)
    base_conv = sum(_gemm_macs(graph) for graph in references + after)
    layer1 = [_gemm_macs(graph) for graph in stalled]
    least = sum(layer1) - min(layer1) + 1
    for counter, counted in ((PERF_MAC, base), (PERF_CONV_MAC, base_conv)):
        built.raw_lines.append(f"counter {counter} {counted + least} {counted + sum(layer1)}")
    built.wait(3)
    return finish(built, 1)


# Expiries inside the in-place pass of GIN

# A projecting layer without edge vectors, so that the wave has run a pass and shows its
# node count to the probe when a held edge row stalls it, and then one GIN layer at width
# 32. In layer 1, pass 1 routes, pass 2 runs the first linear layer and writes its batch
# norm through the staging buffer into the GEMM's own output region, and pass 3 runs the
# second linear layer.
IN_PLACE_WIDTH = 32
IN_PLACE_TERM = 512
IN_PLACE_PASS = 2
IN_PLACE_PASSES = 4
IN_PLACE_LAYERS = 2

IN_PLACE_PROGRAM = """\
program regions=2 wpn=1 out_kind=node out_region=0 out_width={width}
layer image_offset={offset0} image_tiles={tiles0} edge_word_offset=0 edge_words=0
pass gemm gemm_in=0 gemm_out=1 in_width={width} tile=0 shift={weight_bits} out_width={width}
layer image_offset={offset1} image_tiles={tiles1} edge_word_offset=0 edge_words={edge_words}
"""

# One held edge row for each star, and the star's node count. The pass is short (72 to 84
# cycles for these stars), so each row is released by the lengths that the star's
# reference ran the routed pass and the in-place pass to in the same run: the lead is
# the routed pass, half the in-place pass and the offset, the counted cycles from a
# release to the routed pass (the slot vectors and a pass switch) less the cycles that
# the probe counts past the bound. At seed 1 in the simulator these came to 65 and 4.
IN_PLACE_ROWS = ((0, 4), (0, 3), (1, 5), (1, 4))
IN_PLACE_NODES = (6, 7, 8, 9)
IN_PLACE_OFFSET = 61

# Answer every burst after one latency and never stall a handshake, so that the cycles
# from a release to the in-place pass do not depend on the memory's random stream
IN_PLACE_MEMORY = {"latency_min": 100, "latency_max": 100, "b_latency_max": 1, "aw_ready": 100,
                   "w_ready": 100, "ar_ready": 100, "r_valid": 100, "b_valid": 100,
                   "r_interleave": 0}

EXPIRED_IN_PLACE = (0xE000FFFF << 32) | 0x40000000 | (IN_PLACE_PASS << 8) | 1


@case
def wdog_in_place(seed):
    """Stars on four engines stall on an edge row before their only GIN layer and resume
    shortly before their compute bound, so that they expire while the in-place pass writes
    its batch norm into the GEMM's output region. The engines' next waves must be
    bit-exact."""
    built = new_case("wdog_in_place", seed)
    built.settings.update(IN_PLACE_MEMORY)
    built.settings["max_cycles"] = 800_000
    rng = gcn_setup.rng_for(seed, 123)
    cfg = gin.formats(rng, gin.GinConfig(width=IN_PLACE_WIDTH, layers=1, graph_output=False))
    params = gin.make_params(rng, cfg)
    table_addr, _, edge_refs = built.tables(params["node_tables"], params["edge_tables"],
                                            cfg.width, gin.EDGE_ROW_WORDS, gin.NODE_GROUPS)
    projection = gcn.gemm_tiles(rng, gin._matrix(rng, cfg.width, cfg.width, 1.0,
                                                 cfg.weight_bits))
    layer = gin.images(rng, cfg, params)[0]
    weight_base, offsets = built.weights([{"data": projection}, layer])
    fields = {"width": cfg.width, "weight_bits": cfg.weight_bits, "eps_bits": cfg.eps_bits,
              "scale_bits": cfg.scale_bits, "home": 1, "other": 0, "w1": layer["w1"],
              "w2": layer["w2"], "const": layer["const"]}
    text = IN_PLACE_PROGRAM.format(offset0=offsets[0], tiles0=len(projection) // 1024,
                                   offset1=offsets[1], tiles1=len(layer["data"]) // 1024,
                                   edge_words=cfg.edge_words, **fields)
    text += gin.GIN_ROUTED.format(**fields) + gin.GIN_MLP.format(**fields)
    program, _ = asm.assemble(text)
    program_addr = built.program(program)
    stride = 64 * 64 * cfg.wpn

    # Stars that pair with no graph, each with one edge on its own held row, and their
    # references
    stalled = _stars(rng, IN_PLACE_NODES, IN_PLACE_ROWS, "stalled")
    references = _references(stalled, IN_PLACE_ROWS)

    # Each engine's next waves, loaded during the stall and run after the flush
    after = [gcn_setup.molecule(rng, int(rng.integers(24, 41)), name=f"after {i}")
             for i in range(24)]
    for graph in after:
        _clear_codes(graph, IN_PLACE_ROWS)
        graph.num_slots = graph.slots_used(3)
    _unique_sizes(IN_PLACE_NODES, after)

    # Release each row by its reference's passes before its star's expiry
    row_bytes = 64 * gin.EDGE_ROW_WORDS
    for (attr, code), nodes in zip(IN_PLACE_ROWS, IN_PLACE_NODES):
        low = edge_refs[attr][0] + code * row_bytes
        bound = star_bound(nodes, IN_PLACE_PASSES, IN_PLACE_LAYERS, IN_PLACE_TERM, cfg.wpn)
        _aim_reference(built, (low, low + row_bytes), nodes, IN_PLACE_PASS - 1, IN_PLACE_OFFSET,
                       IN_PLACE_PASS, bound)

    built.reg_write(lay.REG_WDOG_MEM_TERM, IN_PLACE_TERM)
    built.enable()
    built.submit(built.job(program_addr, table_addr, weight_base, references, stride))
    built.wait(1)
    first = built.submit(built.job(program_addr, table_addr, weight_base, stalled, stride))
    second = built.submit(built.job(program_addr, table_addr, weight_base, after, stride))

    # Every star expires in pass 2, which is in layer 1, so a release that comes too early
    # or too late fails the case on the detail word and on the probe
    for index in range(len(stalled)):
        result = first.graphs[index]
        result.outcomes[:] = [model.Outcome(code=lay.ERR_WATCHDOG)]
        result.words = {}
        first.log.append(model.LogExpect(graph=index, code=lay.ERR_WATCHDOG,
                                         sources=model.ALL_SOURCES, detail=EXPIRED_IN_PLACE))
    first.max_optional_faults = 0
    for result in second.graphs:
        assert [outcome.code for outcome in result.outcomes] == [lay.ERR_NONE]
    built.wait(3)
    return finish(built, 1)


# Late fills onto the same engine and wave context

# The late fills return this many cycles after the loading job's first table read, and the
# loading job's held row this many cycles after that
LATE_DELAY = 1_000
LOAD_HOLD = 4_000


def _node_code(graph_list, attr, code, replacement):
    for graph in graph_list:
        graph.node_codes = graph.node_codes.copy()
        column = graph.node_codes[:, attr]
        graph.node_codes[:, attr] = np.where(column == code, replacement, column)


def _expire_in_load(expect, index):
    expect.graphs[index].outcomes = [model.Outcome(code=lay.ERR_WATCHDOG)]
    expect.graphs[index].words = {}
    expect.log.append(model.LogExpect(graph=index, code=lay.ERR_WATCHDOG,
                                      sources=model.ALL_SOURCES, detail=EXPIRED_IN_LOAD))


@case
def wdog_late_fill_same_slot(seed):
    """A late node-table fill of an expired wave arrives while every engine loads a new wave."""
    import cases_release

    built = new_case("wdog_late_fill_same_slot", seed)
    rng = gcn_setup.rng_for(seed, 121)
    setup = place_gcn(built, rng, gcn.GcnConfig(graph_output=False))
    built.reg_write(lay.REG_WDOG_MEM_TERM, TERM)

    # Reserve codes for the expired graphs and for each loading job
    late = (gcn.NODE_VOCABS[0] - 1, gcn.NODE_VOCABS[0] - 2)
    waiting = (gcn.NODE_VOCABS[3] - 1, gcn.NODE_VOCABS[3] - 2)

    def alone(name, nodes):
        graph = gcn_setup.molecule(rng, nodes, name=name)
        graph.num_slots = 32
        return graph

    expired = [alone("expired 0", 20), alone("expired 1", 20)]
    loading = [[alone(f"loading {j} {i}", int(rng.integers(33, 41))) for i in range(8)]
               for j in range(2)]
    between = [alone(f"between {i}", int(rng.integers(8, 13))) for i in range(8)]
    every = expired + loading[0] + loading[1] + between
    _node_code(every, 0, late[0], 0)
    _node_code(every, 0, late[1], 0)
    _node_code(every, 3, waiting[0], 0)
    _node_code(every, 3, waiting[1], 0)
    for graph, code in zip(expired, late):
        graph.node_codes[0, 0] = code
    for graph_list, code in zip(loading, waiting):
        for graph in graph_list:
            graph.node_codes[0, 3] = code

    # Return each expired graph's row once its loading job has read its own held row, and
    # that row after it, so that the late fill arrives while the loading waves wait. The
    # expired graph must have its record before its late fill returns, and every graph
    # of the loading job must have started its load and have no record yet.
    for late_code, waiting_code in zip(late, waiting):
        trigger = _table_row(built, setup, 3, waiting_code)
        _hold_after(built, *_table_row(built, setup, 0, late_code), trigger, LATE_DELAY)
        _hold_after(built, *trigger, trigger, LATE_DELAY + LOAD_HOLD)

    # Run each expiry in a job of its own. A wave context reused lowest first meets the
    # first late fill in its next load and the second in the load after next.
    built.enable()
    done = 0
    jobs = ((expired[:1], True), (loading[0], False), (expired[1:], True), (between, False),
            (loading[1], False))
    late_rows = iter(_table_row(built, setup, 0, code)[0] for code in late)
    for index, (graph_list, expires) in enumerate(jobs):
        expect, fields = gcn_setup.submit(built, setup, graph_list)
        if expires:
            _expire_in_load(expect, 0)
            late_low = next(late_rows)
            built.raw_lines.append(f"meet {late_low:x} 0 {index} 0 0")
        elif any(graph_list is batch for batch in loading):
            for graph in range(len(graph_list)):
                watch = built.watch(*cases_release.graph_range(built, fields, graph))
                built.raw_lines.append(f"meet {late_low:x} 1 {index} {graph} {watch}")
        done += 1
        built.wait(done)
    return finish(built, 1)
