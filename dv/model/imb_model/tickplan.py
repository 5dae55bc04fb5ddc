"""Clock plan of one control tick"""
import functools
import os

from .cordic_port import OWN_MOD, OWN_SYNC

# IMB_MODEL_DENSE=1 visits every clock of every unit, to check the plan against it
DENSE = os.environ.get("IMB_MODEL_DENSE", "") == "1"

OWNERS = {"sync": OWN_SYNC, "mod": OWN_MOD}


def side_clocks(model, unit):
    """Clocks in which the side logic of a unit can act, or None for every clock.

    A clock too many costs only time. A clock left out changes the replay, so
    a side that starts to compare against a new clock must list it here.
    """
    cordic = model.cordic
    engine = unit.engine
    owned = {offset for offset, owner, _ in cordic.slots if owner == OWNERS.get(unit.name)}
    results = {offset + cordic.latency for offset in owned}

    # sync: CORDIC slots and results, the flags, and the angle-wrap conditions
    # that follow every write of the register file
    if unit is model.sync:
        _, writes = engine.mac_clocks()
        return owned | results | {clock + 1 for clock in writes} | {engine.n_steps + 2}

    # cc: the k_ff copy at done, because the cut runs before F on its own clock
    if unit is model.cc:
        return {engine.n_steps + 2}

    # mod: CORDIC slots, helper starts, shadow request and the limit exports
    if unit is model.mod:
        helper = set(unit.helper_starts.values())
        return owned | helper | {unit.shadow_clock, engine.n_steps + 3}

    # outer: supervisor and helper starts, and the end of the next copy
    if unit is model.outer:
        return set(unit.clocks.values()) | {engine.n_steps + 2}
    return None


def build(model, active, last, dense=False):
    """Per visited clock: (clock, engine clocks, sides, commits, units done).

    An active engine is clocked where a MAC step reads its operands or writes
    back, and committed where it writes back. The CORDIC is clocked in every
    visited clock, and every result clock is visited.
    """
    cordic = model.cordic
    every = range(last + 1)
    visits = {}

    def visit(clock):
        return visits.setdefault(clock, ([], [], [], []))

    for clock in every if dense else (0, last):
        visit(clock)
    for offset, _, _ in cordic.slots:
        visit(offset)
        visit(offset + cordic.latency)

    # engines in unit order, as the clock-by-clock loop runs them
    for unit in active:
        engine = unit.engine
        reads, writes = (every, every) if dense else engine.mac_clocks()
        for clock in sorted(set(reads) | set(writes)):
            if clock <= last:
                visit(clock)[0].append((functools.partial(engine.clock, clock), unit))
        for clock in sorted(writes):
            if clock <= last:
                visit(clock)[2].append(engine.commit_clock)
        visit(engine.done_clock() - 1)[3].append(unit)

    # sides of every unit, active or not
    clocks = {unit.name: None if dense else side_clocks(model, unit) for unit in model.unit_list}
    for unit in model.unit_list:
        for clock in every if clocks[unit.name] is None else clocks[unit.name]:
            if clock <= last:
                visit(clock)
    for clock in sorted(visits):
        for unit in model.unit_list:
            if clocks[unit.name] is None or clock in clocks[unit.name]:
                visits[clock][1].append(unit.side)

    return [(clock,) + tuple(tuple(calls) for calls in visits[clock]) for clock in sorted(visits)]
