"""Top-level cases of watchdog expiries and of responses that never return."""

import gcn_setup
import pgn_gcn as gcn
import pgn_layout as lay
import pgn_model as model
from gen_case import case, finish, new_case, place_gcn
from pgn_layout import ceil_div

# Memory term of these cases, short so that an expiry comes early
TERM = 1024

# A late table read returns at this cycle of the run, after its wave has expired
LATE_CYCLE = 50_000


def _setup(name, seed, salt):
    built = new_case(name, seed)
    rng = gcn_setup.rng_for(seed, salt)
    setup = place_gcn(built, rng, gcn.GcnConfig(graph_output=False))
    batch = [gcn_setup.molecule(rng, int(rng.integers(6, 30)), name=f"molecule {i}")
             for i in range(16)]
    built.reg_write(lay.REG_WDOG_MEM_TERM, TERM)
    return built, rng, setup, batch


def _expect_watchdog(expect, held, writes=0):
    """The held graph faults with WATCHDOG, and at most one other graph with it."""
    expect.graphs[held].outcomes = [model.Outcome(code=lay.ERR_WATCHDOG, writes=writes)]
    for index, other in enumerate(expect.graphs):
        if index != held:
            other.outcomes.append(model.Outcome(code=lay.ERR_WATCHDOG, writes=writes))
            expect.log.append(model.LogExpect(graph=index, code=lay.ERR_WATCHDOG,
                                              sources=model.ALL_SOURCES, required=False))
    expect.log.append(model.LogExpect(graph=held, code=lay.ERR_WATCHDOG,
                                      sources=model.ALL_SOURCES))
    expect.max_optional_faults = 1


def _unique_code(batch, held, attr=0):
    """A code of a node attribute that no graph but the held one uses."""
    used = set()
    for index, graph in enumerate(batch):
        if index != held:
            used.update(int(code) for code in graph.node_codes[:, attr])
    for code in range(gcn.NODE_VOCABS[attr] - 1, -1, -1):
        if code not in used:
            return code
    raise ValueError("every code of the attribute is in use")


def _table_row(built, setup, attr, code):
    """Byte range of one node table row."""
    config = lay.decode_table_cfg(built.memory.read(setup.table_addr, 256))
    base, _ = config["node_tables"][attr]
    row_bytes = 64 * ceil_div(setup.cfg.node_width, 32)
    return base + code * row_bytes, base + (code + 1) * row_bytes


def _held_fill(name, seed, salt, until):
    """A graph whose node lookup reads a table row held until a cycle, or for ever."""
    built, rng, setup, batch = _setup(name, seed, salt)
    held = 5
    code = _unique_code(batch, held)
    batch[held].node_codes = batch[held].node_codes.copy()
    batch[held].node_codes[0, 0] = code
    low, high = _table_row(built, setup, 0, code)
    built.hold_reads(low, high, count=1, until=until)
    fields = built.job(setup.program_addr, setup.table_addr, setup.weight_base, batch,
                       setup.stride, isolate=True)
    built.enable()
    expect = built.submit(fields)
    _expect_watchdog(expect, held)
    built.wait(1)

    # Run the held graph again, with others, in a job of the same generation
    again = [batch[held]] + batch[:6] + [batch[held]]
    gcn_setup.submit(built, setup, again)
    built.wait(2)
    return finish(built, 1)


@case
def wdog_write_response(seed):
    """One output write is never answered, so its wave expires in write-back."""
    built, rng, setup, batch = _setup("wdog_write_response", seed, 31)
    held = 6
    fields = built.job(setup.program_addr, setup.table_addr, setup.weight_base, batch,
                       setup.stride, isolate=True)
    slot = fields["output_base"] + held * fields["output_stride"]
    built.hold_writes(slot, slot + fields["output_stride"])
    built.enable()
    expect = built.submit(fields)
    _expect_watchdog(expect, held, writes=2)
    built.wait(1)

    # Run a second job, which needs the wave context of the lost write back
    gcn_setup.submit(built, setup, [gcn_setup.molecule(rng, int(rng.integers(6, 30)))
                                    for _ in range(16)])
    built.wait(2)
    return finish(built, 1)


@case
def wdog_late_fill(seed):
    """A node-table read returns after its wave expired, and later graphs use its row."""
    return _held_fill("wdog_late_fill", seed, 32, LATE_CYCLE)


@case
def wdog_lost_fill(seed):
    """A node-table read never returns, and later graphs use the same combination."""
    return _held_fill("wdog_lost_fill", seed, 33, 0)
