"""Top-level cases of one-cycle resets: at power-up, after jobs and in mid-traffic."""

import numpy as np

import gcn_setup
import pgn_gcn as gcn
import pgn_layout as lay
from gen_case import case, finish, new_case, place_gcn
from pgn_layout import ceil_div

PERF_MAC = 2
PERF_CONV_MAC = 14

# Cycles in which the memory port must stay silent after a reset, before any register
# access at power-up and before the rings are programmed again after a later reset
POWER_SILENT_CYCLES = 2000
RESET_SILENT_CYCLES = 500


def gemm_macs(program, graphs_list):
    """MAC and CONV_MAC of a job whose graphs all run every pass, from its program."""
    header = lay.decode_header(program[:64])
    passes = [lay.decode_pass(program[64 * (i + 1):64 * (i + 2)])
              for i in range(header["num_passes"])]

    # Mark the convolution layers, those with a routed pass
    layer_of_pass = []
    routed = set()
    layer = 0
    for word in passes:
        layer_of_pass.append(layer)
        if word["route_en"]:
            routed.add(layer)
        if word["layer_end"]:
            layer += 1

    # Count rows x in_width x out_width for each GEMM pass of each graph
    macs = 0
    conv_macs = 0
    for graph in graphs_list:
        for word, layer in zip(passes, layer_of_pass):
            if not word["gemm_en"]:
                continue
            rows = 1 if word["gemm_in_gvec"] else graph.nodes
            count = rows * word["in_width"] * word["out_width"]
            macs += count
            if layer in routed:
                conv_macs += count
    return macs, conv_macs


def expect_counters(built, jobs):
    """MAC and CONV_MAC since the last reset, from the jobs run after it."""
    macs = sum(gemm_macs(program, graph_list)[0] for program, graph_list in jobs)
    conv_macs = sum(gemm_macs(program, graph_list)[1] for program, graph_list in jobs)
    built.raw_lines.append(f"counter {PERF_MAC} {macs} {macs}")
    built.raw_lines.append(f"counter {PERF_CONV_MAC} {conv_macs} {conv_macs}")


def clean_job(built, setup, graph_list, **options):
    expect, _ = gcn_setup.submit(built, setup, graph_list, **options)
    for graph in expect.graphs:
        assert [outcome.code for outcome in graph.outcomes] == [lay.ERR_NONE]
    return expect


def rewrite_node_tables(built, setup, rng):
    """Rewrite every node table row in place, so that a stale cache entry gives a wrong sum."""
    config = lay.decode_table_cfg(built.memory.read(setup.table_addr, 256))
    fresh = gcn.make_params(rng, setup.cfg)
    row_bytes = 64 * ceil_div(setup.cfg.node_width, 32)
    for attr, rows in enumerate(fresh["node_tables"]):
        base = config["node_tables"][attr][0]
        for code, row in enumerate(rows):
            padded = np.zeros(row_bytes // 2, dtype=np.int64)
            padded[:len(row)] = row
            built.poke(base + code * row_bytes, padded.astype("<i2").tobytes())


@case
def reset_power_silent(seed):
    """Power-up from a random state with rst_n low for one edge and no register access,
    the memory port silent, then every register at its reset value and one job."""
    built = new_case("reset_power_silent", seed)
    built.settings["power_reset_low"] = 1
    built.settings["silent_cycles"] = POWER_SILENT_CYCLES
    rng = gcn_setup.rng_for(seed, 180)
    setup = place_gcn(built, rng, gcn.GcnConfig(graph_output=False))
    batch = [gcn_setup.molecule(rng, int(rng.integers(6, 30)), name=f"molecule {i}")
             for i in range(4)]
    built.enable()
    clean_job(built, setup, batch)
    built.wait(1)
    expect_counters(built, [(setup.program, batch)])
    return finish(built, 1)


@case
def reset_after_jobs(seed):
    """Jobs to their end, a one-cycle reset, node tables rewritten under the same
    generation, and a job that must see the new rows and counters counted from zero."""
    built = new_case("reset_after_jobs", seed)
    built.settings["silent_cycles"] = RESET_SILENT_CYCLES
    rng = gcn_setup.rng_for(seed, 181)
    setup = place_gcn(built, rng, gcn.GcnConfig(graph_output=False))
    batch = [gcn_setup.molecule(rng, int(rng.integers(6, 40)), name=f"molecule {i}")
             for i in range(8)]
    built.enable()
    clean_job(built, setup, batch[:4])
    clean_job(built, setup, batch[4:], ring=1)
    built.wait(2)

    # Reset, then a job of the same generation on tables that changed
    built.reset()
    rewrite_node_tables(built, setup, rng)
    built.enable()
    again = batch[2:6]
    clean_job(built, setup, again)
    built.wait(3)
    expect_counters(built, [(setup.program, again)])
    return finish(built, 1)


@case
def reset_mid_traffic(seed):
    """A one-cycle reset while a long job has reads and writes outstanding, then a job
    checked against the model and counters counted from zero."""
    built = new_case("reset_mid_traffic", seed)
    built.settings["silent_cycles"] = RESET_SILENT_CYCLES
    built.settings["reset_after_records"] = 2
    rng = gcn_setup.rng_for(seed, 182)
    setup = place_gcn(built, rng, gcn.GcnConfig(graph_output=False))
    small = [gcn_setup.molecule(rng, int(rng.integers(6, 20)), name=f"small {i}")
             for i in range(2)]
    long_batch = [gcn_setup.molecule(rng, int(rng.integers(20, 60)), name=f"long {i}")
                  for i in range(24)]
    built.enable()
    clean_job(built, setup, small)
    built.wait(1)

    # The long job is cut short by the reset, and nothing of it is checked after that
    clean_job(built, setup, long_batch, generation=2)
    built.reset()
    built.enable()
    after = long_batch[:3] + small
    clean_job(built, setup, after, generation=2)
    expect_counters(built, [(setup.program, after)])
    return finish(built, 2)
