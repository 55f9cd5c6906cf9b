import json
import os
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

PROBE = "bv_gls_probe"
RESET_CYCLES = 8
AFTER_READY = 200


def known(handle):
    return handle.value.is_resolvable


def unknown_outputs(dut, names):
    return [name for name in names if not known(getattr(dut, name))]


def all_high(handle):
    return known(handle) and int(handle.value) == (1 << len(handle)) - 1


def any_high(handle):
    return known(handle) and int(handle.value) != 0


def write_result(name, values):
    path = os.environ.get("BV_GLS_OUT")
    if path:
        Path(path, name + ".json").write_text(json.dumps(values, indent=2) + "\n")


def state_bits():
    """Values of every flop and latch state net of the netlist, as the probe module gathers them."""
    probe = cocotb.tops[PROBE]
    text = str(probe.state.value)
    names = [tuple(entry) for entry in json.loads(Path(os.environ["BV_GLS_STATE"]).read_text())]
    if len(text) != len(names):
        raise AssertionError("probe has %d state bits, the netlist %d" % (len(text), len(names)))
    # the probe vector is declared [N-1:0], so its string starts with the last bit
    return dict(zip(reversed(names), text))


async def from_x(dut, clock, reset, clock_ps, idle, control, readies, valids, ready_limit, ready_exact=False):
    """Reset from an all-X start and the control outputs after the release.

    idle(dut) drives every input known. Through reset, readies, valids and pready
    must be low. From the release on every control output must be known, no
    valid may rise, and every ready must be all ones by ready_limit cycles after
    the release, or at exactly that cycle when ready_exact is set.
    """
    errors = []
    clock = getattr(dut, clock)
    reset = getattr(dut, reset)

    # nothing driven and no clock edge yet, so every flop and latch must still be X
    start = state_bits()
    defined = sorted(name for (name, _), bit in start.items() if bit not in "xX")
    if defined:
        errors.append("%d of %d state bits not X at time 0, first %s" % (len(defined), len(start), defined[:5]))

    # inputs known, reset asserted, then the clock
    idle(dut)
    reset.value = 0
    Clock(clock, clock_ps, unit="ps").start(start_high=False)

    # reset held with the clock running
    low_in_reset = tuple(dict.fromkeys(readies + valids + ("pready",)))
    known_from = None
    for cycle in range(RESET_CYCLES):
        await FallingEdge(clock)
        await ReadOnly()
        high = [name for name in low_in_reset if not known(getattr(dut, name))
                or int(getattr(dut, name).value)]
        if high:
            errors.append("cycle %d of reset: %s not low" % (cycle, ", ".join(high)))
        if unknown_outputs(dut, control):
            known_from = None
        elif known_from is None:
            known_from = cycle
    await FallingEdge(clock)
    reset.value = 1

    # every control output known from the release on
    ready_cycle = {}
    cycle = 0
    first_unknown = None
    while cycle < ready_limit + AFTER_READY:
        await ReadOnly()
        bad = unknown_outputs(dut, control)
        if bad and first_unknown is None:
            first_unknown = (cycle, bad)
        if bad:
            errors.append("cycle %d after release: %s not known" % (cycle, ", ".join(bad)))
        for name in readies:
            if name not in ready_cycle and all_high(getattr(dut, name)):
                ready_cycle[name] = cycle
        raised = [name for name in valids if any_high(getattr(dut, name))]
        if raised:
            errors.append("cycle %d after release: %s high with no request offered" % (cycle, ", ".join(raised)))
        await FallingEdge(clock)
        cycle += 1

    # cycle 0 is the falling edge where the reset rises, so cycle n is n edges after the release
    first_ready = min(ready_cycle.values()) if ready_cycle else None
    for name in readies:
        if name not in ready_cycle:
            errors.append("%s never rose within %d cycles of the release" % (name, cycle))
        elif ready_exact and ready_cycle[name] != ready_limit:
            errors.append("%s rose %d cycles after the release, the specification gives %d"
                          % (name, ready_cycle[name], ready_limit))
        elif ready_cycle[name] > ready_limit:
            errors.append("%s rose %d cycles after the release, the specification's limit is %d"
                          % (name, ready_cycle[name], ready_limit))
    end = state_bits()
    still_x = {}
    still_x_kinds = {}
    for (name, kind), bit in end.items():
        if bit in "xXzZ":
            scope = name.split(".", 1)[0] if "." in name.split("/", 1)[0] else "(top)"
            still_x[scope] = still_x.get(scope, 0) + 1
            still_x_kinds[kind] = still_x_kinds.get(kind, 0) + 1
    result = {
        "state_bits": len(start),
        "state_bits_x_at_start": len(start) - len(defined),
        "reset_cycles": RESET_CYCLES,
        "control_known_from_reset_cycle": known_from,
        "checked_cycles": cycle,
        "first_ready_cycle": first_ready,
        "ready_cycle": ready_cycle,
        "ready_limit": ready_limit,
        "first_unknown": first_unknown,
        "state_bits_x_at_end": sum(still_x.values()),
        "state_bits_x_at_end_by_scope": still_x,
        "state_bits_x_at_end_by_cell": still_x_kinds,
        "errors": errors,
    }
    write_result("from_x", result)
    cocotb.log.info("from X: %s", json.dumps(result))
    if errors:
        raise AssertionError("%d check(s) failed, first: %s" % (len(errors), "; ".join(errors[:6])))
