"""A shorter GIN batch for looking into the utilization figures."""

import gcn_setup
import pgn_gin as gin
import pgn_layout as lay
from cases_gin import gin_config, submit, workload
from gen_case import case, finish, new_case


@case
def gin_batch_128(seed):
    """The first 128 graphs of the GIN batch's workload, with the counters read at the end."""
    built = new_case("gin_batch_128", seed)
    built.settings["max_cycles"] = 8_000_000
    rng = gcn_setup.rng_for(seed, 45)
    setup = gin.place(built, rng, gin_config(rng))
    batch = workload(rng, 1024)[:128]
    built.enable()
    built.steps.append(f"regw {lay.REG_PERF_CTRL:x} 1")
    submit(built, setup, batch)
    built.wait(1)
    built.steps.append("perf")
    return finish(built, 1)
