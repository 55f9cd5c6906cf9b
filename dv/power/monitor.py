"""Enabled-flop count of every cycle, from the clock-gate enables and the flop table of flops.py."""

import json
import re

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

INDEXED = re.compile(r"^(.*)\[(\d+)\]$")


def resolve(dut, path):
    """Handle of a dotted path below the top, generate blocks written as name[i]."""
    handle = dut
    for part in path.split("."):
        match = INDEXED.match(part)
        if match is None:
            handle = getattr(handle, part)
            continue
        try:
            handle = getattr(handle, part)
        except AttributeError:
            handle = getattr(handle, match.group(1))[int(match.group(2))]
    return handle


def reader(handle):
    if len(handle) < 32:
        return handle._handle.get_signal_val_long
    return lambda: int(handle.value)


class EnableMonitor:
    """Samples every gate enable once per cycle, in the low phase where the gate latches it.

    A flop counts as enabled in a cycle when the enable of its gate is high, and
    a flop on clk_core counts as enabled in every cycle.
    """

    def __init__(self, dut, table, clock="clk_core"):
        if isinstance(table, str):
            with open(table) as handle:
                table = json.load(handle)
        self.dut = dut
        self.clock = getattr(dut, clock)
        self.table = table
        self.units = sorted(table["units"])
        unit_index = {unit: index for index, unit in enumerate(self.units)}
        self.always_on = [table["units"][unit]["always_on"] for unit in self.units]
        self.gated = [table["units"][unit]["gated"] for unit in self.units]
        self.constant = [0] * len(self.units)
        self.reads = []
        keys = {}
        sources = {}
        for path, gate in table["gates"].items():
            if gate["signal"] is None:
                sources[path] = (None, gate["bit"])
                continue
            try:
                handle = resolve(dut, gate["signal"])
                key, bit = gate["signal"], gate["bit"]
            except AttributeError:
                handle = resolve(dut, gate["fallback"])
                key, bit = gate["fallback"], 0
            if key not in keys:
                keys[key] = len(self.reads)
                self.reads.append(reader(handle))
            sources[path] = (keys[key], bit)

        # a gate behind another gate needs every enable up its chain
        entries = {}
        for path, gate in sorted(table["gates"].items()):
            needed = [sources[path]]
            parent = gate.get("parent")
            while parent is not None:
                needed.append(sources[parent])
                parent = table["gates"][parent].get("parent")
            if any(index is None and not bit for index, bit in needed):
                continue
            needed = [(index, bit) for index, bit in needed if index is not None]
            unit = unit_index[gate["unit"]]
            if not needed:
                self.constant[unit] += gate["flops"]
                continue
            (index, bit), conditions = needed[0], tuple(needed[1:])
            entries.setdefault(index, []).append((bit, unit, gate["flops"], conditions))
        self.entries = sorted(entries.items())
        self.cycles = []
        self.edges = []
        self.active = None
        self.task = None

    def start(self, active=None):
        """Record every cycle from now on, or only cycles where active() is true."""
        self.active = active
        self.task = cocotb.start_soon(self._run())

    def stop(self):
        if self.task is not None:
            self.task.cancel()
            self.task = None

    def sample(self):
        counts = list(self.constant)
        values = [read() for read in self.reads]
        for index, entries in self.entries:
            value = values[index]
            if value:
                for bit, unit, flops, conditions in entries:
                    if (value >> bit) & 1:
                        if conditions and not all((values[i] >> b) & 1 for i, b in conditions):
                            continue
                        counts[unit] += flops
        return counts

    async def _run(self):
        falling = FallingEdge(self.clock)
        read_only = ReadOnly()
        edge = 0
        while True:
            await falling
            await read_only
            edge += 1
            if self.active is None or self.active():
                self.cycles.append(self.sample())
                self.edges.append(edge)

    def fractions(self, units):
        """Enabled fraction of the given units in every recorded cycle."""
        indices = [self.units.index(unit) for unit in units if unit in self.units]
        total = sum(self.always_on[i] + self.gated[i] for i in indices)
        fixed = sum(self.always_on[i] for i in indices)
        return total, [(fixed + sum(counts[i] for i in indices)) / total for counts in self.cycles]

    def report(self, scopes):
        """Flops, mean and worst enabled fraction of each scope, a scope being a list of units."""
        result = {}
        for name, units in scopes.items():
            total, values = self.fractions(units)
            if not values:
                raise RuntimeError("no cycle was recorded")
            worst = max(range(len(values)), key=values.__getitem__)
            ordered = sorted(values)
            result[name] = {
                "units": units,
                "flops": total,
                "always_on": sum(self.always_on[self.units.index(u)] for u in units if u in self.units),
                "cycles": len(values),
                "mean": sum(values) / len(values),
                "worst": values[worst],
                "worst_cycle": self.edges[worst],
                "p99": ordered[min(len(ordered) - 1, (99 * len(ordered)) // 100)],
                "best": min(values),
            }
        return result

    def write_cycles(self, path):
        with open(path, "w") as handle:
            handle.write("cycle," + ",".join(self.units) + "\n")
            for edge, counts in zip(self.edges, self.cycles):
                handle.write("%d,%s\n" % (edge, ",".join(str(count) for count in counts)))
