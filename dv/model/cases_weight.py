"""Top-level cases of layer-image failures that meet loading waves and other records."""

import gcn_setup
import pgn_gcn as gcn
import pgn_layout as lay
import pgn_model as model
from cases_watchdog import _table_row
from gen_case import _reserve_codes, bad_rowptr_order, case, finish, new_case

# Memory latency of the sweeps, narrow so that a delay places the failure
SWEEP_LATENCY = (20, 40)


def _failing_copy(built, rng, setup):
    """A copy of the job's layer images whose first burst fails, and its first address."""
    images = gcn.images(rng, setup.cfg, setup.params)
    if not setup.cfg.graph_output:
        images = images[:2]
    base, offsets = built.weights(images)
    assert offsets[0] == 0
    built.read_error(base, base + 64, lay.RESP_SLVERR)
    return base


def _hold_until(built, low, trigger, delay):
    """Hold the first read burst of a 64-byte range until delay cycles after a trigger read."""
    built.raw_lines.append(f"holdt {low:x} {low + 64:x} 1 {trigger[0]:x} {trigger[1]:x} {delay}")


def _weight_bus_only(expect):
    """No graph of a job whose first image fails can write, so drop every outcome that does."""
    assert expect.code == lay.ERR_WEIGHT_BUS
    for graph in expect.graphs:
        graph.outcomes[:] = [outcome for outcome in graph.outcomes if not outcome.writes]
        graph.words = {}
        assert lay.ERR_WEIGHT_BUS in [outcome.code for outcome in graph.outcomes]


def load_bound(nodes, edges, mem_term):
    """Load watchdog bound of a wave of the given nodes and edges."""
    return (nodes + edges + 64) * (mem_term // 4) + 4 * mem_term


# A loading wave of a failed job whose node lookup is never answered

# Cycles from the held lookup's read to the image error, and to the next job's submission
IMAGE_DELAY = 300
NEXT_JOB_DELAY = 4_000

# Cycle by which both jobs must have completed
END_LIMIT = 100_000


@case
def fault_weight_loading(seed):
    """Job A's first image fails while its first wave waits on a node lookup that is never
    answered. Job B has the same tables, and every graph of it looks up the same node
    combination, so its waves would merge into A's fill if that fill stayed open. Every
    graph of B must be bit-exact, and both jobs must end long before A's load watchdog."""
    built = new_case("fault_weight_loading", seed)
    built.settings["max_cycles"] = END_LIMIT
    rng = gcn_setup.rng_for(seed, 401)
    setup = gcn_setup.place(built, rng, gcn.GcnConfig(graph_output=False))

    # Look up the held row from node 0 of the held graph and of every graph of B
    code = gcn.NODE_VOCABS[0] - 1
    held = gcn_setup.molecule(rng, 3, name="held")
    first = [held] + [gcn_setup.molecule(rng, int(rng.integers(5, 20)), name=f"a {i}")
                      for i in range(7)]
    second = [gcn_setup.molecule(rng, int(rng.integers(5, 30)), name=f"b {i}")
              for i in range(16)]
    _reserve_codes(first + second, node_code=(0, code))
    for graph in [held] + second:
        graph.node_codes[0, 0] = code
    row = _table_row(built, setup, 0, code)
    built.hold_reads(*row, count=1)
    lookup = built.watch(*row)

    # Fail A's image shortly after the held lookup's read
    image = _failing_copy(built, rng, setup)
    _hold_until(built, image, row, IMAGE_DELAY)
    fields = built.job(setup.program_addr, setup.table_addr, image, first, setup.stride)
    built.enable()
    expect = built.submit(fields)
    _weight_bus_only(expect)
    for graph in expect.graphs:
        assert [outcome.code for outcome in graph.outcomes] == [lay.ERR_WEIGHT_BUS]
    expect.max_optional_faults = 0

    # Submit B once A's wave waits on the lookup
    built.seen(lookup)
    built.delay(NEXT_JOB_DELAY)
    later, _ = gcn_setup.submit(built, setup, second)
    for graph in later.graphs:
        assert [outcome.code for outcome in graph.outcomes] == [lay.ERR_NONE]
    built.wait(2)

    # Report the bound of the held graph alone, below that of the held wave
    bound = load_bound(held.nodes, held.edges, lay.WDOG_MEM_TERM_RESET)
    built.raw_lines.append(f"limit {END_LIMIT} {bound}")
    print(f"gen_case: load watchdog bound at least {bound} cycles at memory term "
          f"{lay.WDOG_MEM_TERM_RESET}, run limit {END_LIMIT}")
    return finish(built, 1)


# An engine's fault record of a failed job

# Cycles from the malformed graph's row pointer read to the image error, one job each.
# The graph's own record came 500 to 1,600 cycles after that read on the reduced top.
RECORD_DELAYS = tuple(range(0, 1250, 50))


@case
def fault_weight_record_meet(seed):
    """Jobs whose first graph, the same in each, has a row pointer that runs backward, and
    whose first image fails at a delay after that graph's row pointer read, swept so that
    the image error comes before and after the graph's own fault. Each graph must get
    exactly one record, the malformed one ROWPTR_ORDER or WEIGHT_BUS and the others
    WEIGHT_BUS."""
    built = new_case("fault_weight_record_meet", seed, ring_sizes=(16, 8))
    built.settings["latency_min"], built.settings["latency_max"] = SWEEP_LATENCY
    rng = gcn_setup.rng_for(seed, 402)
    setup = gcn_setup.place(built, rng, gcn.GcnConfig(graph_output=False))
    malformed = bad_rowptr_order(gcn_setup.molecule(rng, 16, name="malformed"))
    built.enable()
    for index, delay in enumerate(RECORD_DELAYS):
        batch = [malformed] + [gcn_setup.molecule(rng, int(rng.integers(5, 20)),
                                                  name=f"molecule {i}") for i in range(3)]
        image = _failing_copy(built, rng, setup)
        fields = built.job(setup.program_addr, setup.table_addr, image, batch, setup.stride)
        desc = lay.decode_graph(built.memory.read(fields["graph_desc_addr"], 64))
        rowptr = (desc["rowptr_addr"], desc["rowptr_addr"] + 64)
        _hold_until(built, image, rowptr, delay)
        built.raw_lines.append(f"meet {image:x} 2 {index} 0 0")
        expect = built.submit(fields)
        _weight_bus_only(expect)
        assert ([outcome.code for outcome in expect.graphs[0].outcomes] ==
                [lay.ERR_ROWPTR_ORDER, lay.ERR_WEIGHT_BUS])
        expect.max_optional_faults = 1
        built.wait(index + 1)

    # Run a clean job on the good weights
    clean = [gcn_setup.molecule(rng, int(rng.integers(5, 20)), name=f"clean {i}")
             for i in range(4)]
    gcn_setup.submit(built, setup, clean)
    built.wait(len(RECORD_DELAYS) + 1)
    return finish(built, 1)


# A failed graph descriptor read of a failed job

# Cycles from the failing descriptor's read to its error and to the image error
DESC_DELAY = 300
IMAGE_OFFSETS = tuple(range(-200, 225, 25))


@case
def fault_weight_desc_meet(seed):
    """Jobs whose graph descriptor read fails and whose first image fails, the image error
    swept from before to after the descriptor error. A graph of the failed burst may carry
    DESC_BUS or WEIGHT_BUS, every other graph WEIGHT_BUS, and each exactly one record."""
    built = new_case("fault_weight_desc_meet", seed, ring_sizes=(32, 8))
    built.settings["latency_min"], built.settings["latency_max"] = SWEEP_LATENCY
    rng = gcn_setup.rng_for(seed, 403)
    setup = gcn_setup.place(built, rng, gcn.GcnConfig(graph_output=False))
    built.enable()
    for index, offset in enumerate(IMAGE_OFFSETS):
        # Fail a middle burst of a short job and the last burst of a long one
        count, bad = (6, 2) if index % 2 == 0 else (24, 20)
        resp = lay.RESP_SLVERR if index % 4 < 2 else lay.RESP_DECERR
        batch = [gcn_setup.molecule(rng, int(rng.integers(5, 20)), name=f"molecule {i}")
                 for i in range(count)]
        image = _failing_copy(built, rng, setup)
        fields = built.job(setup.program_addr, setup.table_addr, image, batch, setup.stride)
        failing = fields["graph_desc_addr"] + 64 * bad
        built.read_error(failing, failing + 64, resp)
        trigger = (failing, failing + 64)
        _hold_until(built, failing, trigger, DESC_DELAY)
        _hold_until(built, image, trigger, DESC_DELAY + offset)
        built.raw_lines.append(f"meet {image:x} 2 {index} {bad} 0")
        expect = built.submit(fields)
        _weight_bus_only(expect)
        assert ([outcome.code for outcome in expect.graphs[bad].outcomes] ==
                [lay.ERR_DESC_BUS, lay.ERR_WEIGHT_BUS])
        built.wait(index + 1)

    # Run a clean job on the good weights
    clean = [gcn_setup.molecule(rng, int(rng.integers(5, 20)), name=f"clean {i}")
             for i in range(4)]
    gcn_setup.submit(built, setup, clean)
    built.wait(len(IMAGE_OFFSETS) + 1)
    return finish(built, 1)
