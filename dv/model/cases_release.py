"""Top-level cases of the barrier lead, of slot fetches that end with their wave, and of a
fill that never returns while every engine looks up its combination."""

import gat_pna_setup
import gcn_setup
import pgn_asm as asm
import pgn_gat as gat
import pgn_gcn as gcn
import pgn_gin as gin
import pgn_layout as lay
import pgn_model as model
from cases_expiry import _hold_after
from cases_fault import EXPIRED_IN_COMPUTE, SHORT_MEM_TERM, WDOG_COMPUTE_PROGRAM, _expect_watchdog
from cases_gat_pna import _mixed_sizes, _place
from cases_gin import gin_config, molecules
from cases_watchdog import _table_row
from gen_case import _reserve_codes, bad_col_range, bad_rowptr_end, case, finish, new_case
from pgn_layout import ceil_div

PERF_BARRIER_IDLE = 3
LEAD = lay.REG_BARRIER_LEAD
LEAD_MAX = lay.BARRIER_LEAD_MAX

# Weight buffer tiles that the images of the two program slots share
BUFFER_TILES = 1024


def set_lead(built, value, held=None):
    """Write the barrier lead and read back the value that the register holds."""
    built.reg_write(LEAD, value)
    built.reg_check(LEAD, value if held is None else held)


def watched_job(built, setup, graph_list, stride, **options):
    """A job's descriptor, and a watch on its graph arrays, whose first read comes only
    after the job has entered its program slot."""
    low = built.next_addr
    fields = built.job(setup.program_addr, setup.table_addr, setup.weight_base, graph_list,
                       stride, **options)
    return fields, built.watch(low, fields["graph_desc_addr"])


def graph_range(built, fields, index):
    """Bytes of one graph's arrays, which the job placed one after another."""
    desc = lay.decode_graph(built.memory.read(fields["graph_desc_addr"] + 64 * index, 64))
    edge_bytes = max(64, ceil_div(8 * desc["num_edges"], 64) * 64)
    return desc["rowptr_addr"], desc["edge_attr_addr"] + edge_bytes


def mixed_batch(rng, small, large=(64,)):
    """Molecules of one to 40 nodes and a few large ones, so that waves differ in length."""
    batch = [gcn_setup.molecule(rng, int(n), name=f"large {n}") for n in large]
    batch += molecules(rng, small, 1, 40)
    return batch


# Register


@case
def lead_zero(seed):
    """A barrier lead of 0, held as 1, and a GCN job of mixed wave sizes run at it."""
    built = new_case("lead_zero", seed)
    rng = gcn_setup.rng_for(seed, 301)
    setup = gcn_setup.place(built, rng, gcn.GcnConfig(graph_output=True))

    # Written values and the value held
    for value, held in ((0, 1), (0x1F, 0xF), (0x10, 1), (0xFFFFFFF7, 7), (0, 1)):
        set_lead(built, value, held)

    batch = mixed_batch(rng, 14)
    batch.append(gcn_setup.random_graph(rng, 48, 600, name="random 48"))
    fields, watch = watched_job(built, setup, batch, setup.stride)
    built.enable()
    built.submit(fields)

    # Read the lead while the job runs
    built.seen(watch)
    built.reg_check(LEAD, 1)
    built.wait(1)
    built.reg_check(LEAD, 1)
    return finish(built, 1)


# Images that do not fit beside the other program slot


def padded_gcn(built, rng, cfg, tiles):
    """A node-level GCN job whose two layer images are padded to the given tile counts."""
    params = gcn.make_params(rng, cfg)
    table_addr, _, _ = built.tables(params["node_tables"], params["edge_tables"], cfg.node_width,
                                    gcn.EDGE_ROW_WORDS, gcn.NODE_GROUPS)
    layer_images = gcn.images(rng, cfg, params)[:2]
    for image, count in zip(layer_images, tiles):
        assert len(image["data"]) <= 1024 * count
        image["data"] = bytes(image["data"]) + bytes(1024 * count - len(image["data"]))
    weight_base, offsets = built.weights(layer_images)
    text = gcn.program_text(cfg, layer_images, offsets)
    program, _ = asm.assemble(text)
    stride = 64 * 64 * ceil_div(cfg.hidden, 32)
    return gcn_setup.GcnJob(cfg, params, table_addr, weight_base, built.program(program),
                            program, stride, text)


@case
def lead_slot_wait(seed):
    """A job of 400 image tiles behind one of 812, which must wait to enter its program
    slot, and a small job that fits beside it, all submitted at once."""
    built = new_case("lead_slot_wait", seed)
    built.settings["max_cycles"] = 1_000_000
    rng = gcn_setup.rng_for(seed, 302)
    cfg = gcn.GcnConfig(graph_output=False)
    first_tiles = (512, 300)
    second_tiles = (300, 100)
    assert sum(first_tiles) + sum(second_tiles) > BUFFER_TILES
    first = padded_gcn(built, rng, cfg, first_tiles)
    second = padded_gcn(built, rng, cfg, second_tiles)
    third = gcn_setup.place(built, rng, cfg)
    built.enable()
    gcn_setup.submit(built, first, molecules(rng, 12, 5, 40, prefix="first"))
    gcn_setup.submit(built, second, molecules(rng, 8, 5, 40, prefix="second"))
    gcn_setup.submit(built, third, molecules(rng, 6, 5, 40, prefix="third"))
    built.wait(3)
    return finish(built, 1)


# The same jobs at every lead


def identical_runs(built, submit_job, count):
    """The same job at the reset lead, at lead 1 and at the largest lead, one after
    another, each graph equal to the model and to its first run."""
    built.enable()
    built.snap(0)
    results = [submit_job()]
    built.wait(1)
    built.snap(1)
    for value in (1, LEAD_MAX):
        set_lead(built, value)
        results.append(submit_job())
        built.wait(len(results))
        built.snap(len(results))
    for run in (1, 2):
        for index in range(count):
            built.raw_lines.append(f"same 0 {index} {run} {index}")
    return results


@case
def lead_identical_gin(seed):
    """Five-layer GIN on molecules of 1 to 64 nodes at the reset lead, at 1 and at 15."""
    built = new_case("lead_identical_gin", seed)
    rng = gcn_setup.rng_for(seed, 303)
    setup = gin.place(built, rng, gin_config(rng))
    batch = mixed_batch(rng, 9, large=(64, 52))
    batch.append(gcn_setup.random_graph(rng, 20, 200, name="dense"))

    def submit_job():
        fields = built.job(setup.program_addr, setup.table_addr, setup.weight_base, batch,
                           setup.stride)
        return built.submit(fields)

    identical_runs(built, submit_job, len(batch))
    return finish(built, 1)


@case
def lead_identical_gat(seed):
    """GAT on molecules of 1 to 64 nodes at the reset lead, at 1 and at 15."""
    built = new_case("lead_identical_gat", seed)
    rng = gcn_setup.rng_for(seed, 304)
    batch = _mixed_sizes(rng, 8)
    setup = _place(built, rng, gat, batch)

    def submit_job():
        expect, _ = gat_pna_setup.submit(built, setup, batch)
        return expect

    identical_runs(built, submit_job, len(batch))
    return finish(built, 1)


# A lead written while a job runs

# The barrier idle time of a job at lead 1 must exceed this share of the same job's at the
# largest lead, in percent
IDLE_RATIO = 200


@case
def lead_mid_job(seed):
    """The same GIN job four times, two large graphs among 26 of one to three nodes. The
    lead is changed from 1 to 15 while the first job runs and from 15 to 1 while the third
    runs, so the first and fourth must run at 1 and the second and third at 15, which the
    barrier idle time of each job shows."""
    built = new_case("lead_mid_job", seed)
    built.settings["max_cycles"] = 3_000_000
    rng = gcn_setup.rng_for(seed, 305)
    setup = gin.place(built, rng, gin_config(rng))
    batch = [gcn_setup.molecule(rng, 64, name=f"large {index}") for index in range(2)]
    batch += molecules(rng, 26, 1, 3, prefix="small")

    set_lead(built, 1)
    built.enable()
    built.snap(0)
    changes = {0: LEAD_MAX, 2: 1}
    for job in range(4):
        # A new generation for every job, so that each starts with a cold cache
        fields, watch = watched_job(built, setup, batch, setup.stride, generation=job + 1)
        built.submit(fields)
        if job in changes:
            built.seen(watch)
            set_lead(built, changes[job])
        built.wait(job + 1)
        built.snap(job + 1)

    # Jobs 1 and 4 idle at the barrier far longer than jobs 2 and 3
    for slow in ((0, 1), (3, 4)):
        for fast in ((1, 2), (2, 3)):
            built.raw_lines.append(f"above {PERF_BARRIER_IDLE} {slow[0]} {slow[1]} {fast[0]} "
                                   f"{fast[1]} {IDLE_RATIO}")
    return finish(built, 4)


# Faults at the largest lead


@case
def lead_faults(seed):
    """At lead 15, a graph of two nodes whose layer 1 slot fetch never returns stays in
    compute until its wave expires, while 100 molecules run up to the lead past it, and
    two malformed graphs fault."""
    built = new_case("lead_faults", seed)
    built.settings["latency_max"] = 200
    built.settings["max_cycles"] = 1_200_000
    built.settings["idle_limit"] = 600_000
    rng = gcn_setup.rng_for(seed, 306)
    built.reg_write(lay.REG_WDOG_MEM_TERM, SHORT_MEM_TERM)
    set_lead(built, LEAD_MAX)

    cfg = gcn.GcnConfig(node_width=32, hidden=16, graph_output=False)
    params = gcn.make_params(rng, cfg)
    table_addr, _, edge_refs = built.tables(params["node_tables"], params["edge_tables"],
                                            cfg.node_width, gcn.EDGE_ROW_WORDS, gcn.NODE_GROUPS)
    w0 = gcn.gemm_tiles(rng, params["w0"])
    w1 = gcn.gemm_tiles(rng, params["w1"])
    weight_base, offsets = built.weights([{"data": w0}, {"data": w1}])
    program, _ = asm.assemble(WDOG_COMPUTE_PROGRAM.format(
        offset0=offsets[0], tiles0=len(w0) // 1024, offset1=offsets[1], tiles1=len(w1) // 1024))
    program_addr = built.program(program)

    # An edge code of the held graph alone, which declares every slot to stay alone
    code = gcn.EDGE_VOCABS[0] - 1
    held = gcn_setup.molecule(rng, 2, name="held")
    others = molecules(rng, 100, 3, 12)
    _reserve_codes([held] + others, edge_code=(0, code))
    held.edge_codes[0, 0] = code
    held.num_slots = 32
    others[19] = bad_col_range(others[19])
    others[59] = bad_rowptr_end(others[59])
    batch = [held] + others

    row_bytes = 64 * gcn.EDGE_ROW_WORDS
    row = edge_refs[0][0] + code * row_bytes
    built.hold_reads(row, row + row_bytes, count=1)
    fields = built.job(program_addr, table_addr, weight_base, batch, 64 * 64)
    built.enable()
    expect = built.submit(fields)
    wanted = {20: lay.ERR_COL_RANGE, 60: lay.ERR_ROWPTR_END}
    for index, result in enumerate(expect.graphs[1:], start=1):
        got = [outcome.code for outcome in result.outcomes]
        assert got == [wanted.get(index, lay.ERR_NONE)], (index, got)
    _expect_watchdog(expect, {0}, EXPIRED_IN_COMPUTE)
    built.wait(1)
    return finish(built, 1)


# Slot fetch of a wave that ends with every graph recorded

# The failing row returns this many cycles after the held row's read, so that both reads
# are outstanding together
FAIL_DELAY = 2_000

# Cycles after the failing row's read within which its error must have recorded the
# graph: the delay, the longest read latency and a margin for the record's write
FAIL_MARGIN = 10_000


@case
def wave_end_fetch(seed):
    """A two-node graph whose layer 1 slot fetch reads two edge rows, one never answered
    and one answered late with SLVERR, so that its wave ends with the graph recorded
    while a table read of the fetch is outstanding. The graphs after it, 15 in its own
    job and 24 in a second job, must be bit-exact without a WATCHDOG record."""
    built = new_case("wave_end_fetch", seed)
    built.settings["latency_max"] = 200
    built.settings["max_cycles"] = 1_000_000
    built.settings["idle_limit"] = 600_000
    rng = gcn_setup.rng_for(seed, 307)
    built.reg_write(lay.REG_WDOG_MEM_TERM, SHORT_MEM_TERM)

    cfg = gcn.GcnConfig(node_width=32, hidden=16, graph_output=False)
    params = gcn.make_params(rng, cfg)
    table_addr, _, edge_refs = built.tables(params["node_tables"], params["edge_tables"],
                                            cfg.node_width, gcn.EDGE_ROW_WORDS, gcn.NODE_GROUPS)
    w0 = gcn.gemm_tiles(rng, params["w0"])
    w1 = gcn.gemm_tiles(rng, params["w1"])
    weight_base, offsets = built.weights([{"data": w0}, {"data": w1}])
    program, _ = asm.assemble(WDOG_COMPUTE_PROGRAM.format(
        offset0=offsets[0], tiles0=len(w0) // 1024, offset1=offsets[1], tiles1=len(w1) // 1024))
    program_addr = built.program(program)

    # Edge 0 takes the failing row in slot 0, edge 1 the held row in slot 1. The fetch
    # asks for slot 0 first, so its error records the graph while slot 1 is still read.
    failing_code = (0, gcn.EDGE_VOCABS[0] - 1)
    held_code = (1, gcn.EDGE_VOCABS[1] - 1)
    ended = gcn_setup.isolated(rng, 2, [(0, 1), (1, 0)], name="ended")
    first = molecules(rng, 15, 4, 12, prefix="first")
    second = molecules(rng, 24, 4, 30, prefix="second")
    for reserved in (held_code, failing_code):
        _reserve_codes([ended] + first + second, edge_code=reserved)
    ended.edge_codes[0, failing_code[0]] = failing_code[1]
    ended.edge_codes[1, held_code[0]] = held_code[1]
    ended.num_slots = 32

    row_bytes = 64 * gcn.EDGE_ROW_WORDS
    held_low = edge_refs[held_code[0]][0] + held_code[1] * row_bytes
    failing_low = edge_refs[failing_code[0]][0] + failing_code[1] * row_bytes
    held_row = (held_low, held_low + row_bytes)
    failing_row = (failing_low, failing_low + row_bytes)
    built.hold_reads(*held_row, count=1)
    built.read_error(*failing_row, lay.RESP_SLVERR)
    _hold_after(built, *failing_row, held_row, FAIL_DELAY)

    built.enable()
    job = built.job(program_addr, table_addr, weight_base, [ended] + first, 64 * 64)
    expect = built.submit(job)
    assert [outcome.code for outcome in expect.graphs[0].outcomes] == [lay.ERR_FILL_SLVERR]

    # A fetch that waits for the held row before it asks for the failing one lets the
    # wave expire instead, and a partner, if any, may expire with it. Once the failing
    # row has been read, its error must record the graph long before any expiry.
    failing = built.watch(*failing_row)
    built.raw_lines.append(f"early 0 0 {failing} {FAIL_MARGIN}")
    for index, result in enumerate(expect.graphs):
        result.outcomes.append(model.Outcome(code=lay.ERR_WATCHDOG))
        expect.log.append(model.LogExpect(graph=index, code=lay.ERR_WATCHDOG,
                                          sources=model.ALL_SOURCES, required=False))
    expect.max_optional_faults = 2
    later = built.job(program_addr, table_addr, weight_base, second, 64 * 64)
    built.submit(later)
    built.wait(2)
    return finish(built, 1)


# A fill that never returns while every engine looks up its combination


@case
def mshr_held_fill(seed):
    """The first read of one node-table row, which node 0 of each of 64 graphs looks up,
    never returns. Waves that merged into its fill expire in their load, and every graph
    whose first array read follows the first WATCHDOG record must be bit-exact."""
    built = new_case("mshr_held_fill", seed)
    built.settings["max_cycles"] = 2_000_000
    built.settings["idle_limit"] = 600_000
    rng = gcn_setup.rng_for(seed, 308)
    built.reg_write(lay.REG_WDOG_MEM_TERM, SHORT_MEM_TERM)
    setup = gcn_setup.place(built, rng, gcn.GcnConfig(graph_output=False))

    # Node 0 of every graph, and no other node, takes the held row
    code = gcn.NODE_VOCABS[0] - 1
    batch = molecules(rng, 64, 4, 40)
    _reserve_codes(batch, node_code=(0, code))
    for graph in batch:
        graph.node_codes[0, 0] = code
    built.hold_reads(*_table_row(built, setup, 0, code), count=1)
    fields = built.job(setup.program_addr, setup.table_addr, setup.weight_base, batch,
                       setup.stride)
    built.enable()
    expect = built.submit(fields)

    # Any graph may expire, and at least one must
    for index, result in enumerate(expect.graphs):
        result.outcomes.append(model.Outcome(code=lay.ERR_WATCHDOG))
        expect.log.append(model.LogExpect(graph=index, code=lay.ERR_WATCHDOG,
                                          sources=model.ALL_SOURCES, required=False))
        watch = built.watch(*graph_range(built, fields, index))
        built.raw_lines.append(f"late 0 {index} {watch}")
    built.raw_lines.append("optional 0 1")
    built.raw_lines.append("latemin 8")
    built.wait(1)
    return finish(built, 1)
