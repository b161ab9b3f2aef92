"""Interrupt coalescing cases: batches by count and by timer, masking, and a serviced run."""

import gcn_setup
import pgn_gcn as gcn
import pgn_layout as lay
from gen_case import case, finish, new_case, place_gcn

NEVER = 0xFFFFFFFF
COMPLETION = 0x1
ERROR = 0x2
POLL_LIMIT = 400_000


def _regw(built, offset, value):
    built.steps.append(f"regw {offset:x} {value:x}")


def _regr(built, offset, value, mask=0xFFFFFFFF):
    built.steps.append(f"regr {offset:x} {value:x} {mask:x}")


def _until(built, offset, value, mask=0xFFFFFFFF, limit=POLL_LIMIT):
    built.steps.append(f"until {offset:x} {value:x} {mask:x} {limit}")


def _irq(built, level):
    built.steps.append(f"irq {level}")


def _completion_is(built, value):
    _regr(built, lay.REG_IRQ_STATUS, COMPLETION if value else 0, COMPLETION)


def _setup(name, seed, salt):
    built = new_case(name, seed, cq_size=16)
    rng = gcn_setup.rng_for(seed, salt)
    setup = place_gcn(built, rng, gcn.GcnConfig(graph_output=True))
    return built, rng, setup


def _job(built, rng, setup, nodes=12):
    graph = gcn_setup.molecule(rng, nodes, name=f"molecule {nodes}")
    gcn_setup.submit(built, setup, [graph])


def _masked(built, count, timer):
    _regw(built, lay.REG_IRQ_MASK, ERROR)
    _regw(built, lay.REG_IRQ_COAL_COUNT, count)
    _regw(built, lay.REG_IRQ_COAL_TIMER, timer)


def _unmask_and_drain(built, jobs):
    _regw(built, lay.REG_IRQ_MASK, COMPLETION | ERROR)
    built.wait(jobs)


@case
def irq_coal_count(seed):
    """Three entries signalled together by the count, with the timer off."""
    built, rng, setup = _setup("irq_coal_count", seed, 31)
    _masked(built, 3, NEVER)
    built.enable()
    for index in range(3):
        _job(built, rng, setup, 8 + 4 * index)
        _until(built, lay.REG_CQ_PROD, index + 1)
        _completion_is(built, index == 2)
        _irq(built, 0)
    _unmask_and_drain(built, 3)
    return finish(built, 1)


@case
def irq_coal_timer(seed):
    """A batch ended by the timer, then a count lowered below the entries waiting."""
    built, rng, setup = _setup("irq_coal_timer", seed, 32)
    timer = 3000
    _masked(built, 100, timer)
    built.enable()
    _job(built, rng, setup)
    _until(built, lay.REG_CQ_PROD, 1)
    _completion_is(built, False)
    built.delay(timer - 200)
    _completion_is(built, False)
    built.delay(400)
    _completion_is(built, True)
    _regw(built, lay.REG_IRQ_STATUS, COMPLETION)
    _completion_is(built, False)

    # A lower count ends the next batch at once
    _regw(built, lay.REG_IRQ_COAL_TIMER, NEVER)
    _job(built, rng, setup, 20)
    _job(built, rng, setup, 16)
    _until(built, lay.REG_CQ_PROD, 3)
    _completion_is(built, False)
    _regw(built, lay.REG_IRQ_COAL_COUNT, 2)
    _completion_is(built, True)
    _irq(built, 0)
    _unmask_and_drain(built, 3)
    return finish(built, 1)


@case
def irq_coal_both(seed):
    """Count and timer both set: the count ends one batch and the timer the next."""
    built, rng, setup = _setup("irq_coal_both", seed, 33)
    timer = 6000
    _masked(built, 2, 50 * timer)
    built.enable()
    _job(built, rng, setup, 10)
    _job(built, rng, setup, 14)
    _until(built, lay.REG_CQ_PROD, 1)
    _completion_is(built, False)
    _until(built, lay.REG_CQ_PROD, 2)
    _completion_is(built, True)
    _regw(built, lay.REG_IRQ_STATUS, COMPLETION)

    # The timer ends a batch that the count would not
    _regw(built, lay.REG_IRQ_COAL_TIMER, timer)
    _job(built, rng, setup, 18)
    _until(built, lay.REG_CQ_PROD, 3)
    _completion_is(built, False)
    built.delay(timer + 200)
    _completion_is(built, True)
    _unmask_and_drain(built, 3)
    return finish(built, 1)


@case
def irq_coal_mask(seed):
    """A masked completion is set but keeps irq low, and raises it when unmasked."""
    built, rng, setup = _setup("irq_coal_mask", seed, 34)
    _masked(built, 0, 0)
    built.enable()
    _job(built, rng, setup)
    _until(built, lay.REG_CQ_PROD, 1)
    _completion_is(built, True)
    _irq(built, 0)
    _regw(built, lay.REG_IRQ_MASK, COMPLETION | ERROR)
    built.wait(1)
    _regw(built, lay.REG_IRQ_MASK, ERROR)
    _job(built, rng, setup, 20)
    _until(built, lay.REG_CQ_PROD, 2)
    _completion_is(built, True)
    _irq(built, 0)
    _unmask_and_drain(built, 2)
    return finish(built, 1)


@case
def irq_coal_service(seed):
    """A host that services every interrupt while batches of four or a timer signal."""
    built, rng, setup = _setup("irq_coal_service", seed, 35)
    _regw(built, lay.REG_IRQ_COAL_COUNT, 4)
    _regw(built, lay.REG_IRQ_COAL_TIMER, 4000)
    built.enable()
    jobs = 10
    for index in range(jobs):
        _job(built, rng, setup, int(rng.integers(4, 40)))
    built.wait(jobs)
    return finish(built, 1)
