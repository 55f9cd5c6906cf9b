import logging
from collections import deque

from .regmap import D

VERDICT_MIN = 5
RESPONSE_MIN = 7
# the requirement's bound from request to verdict
VERDICT_LIMIT = 6
# cycles from acceptance to the first cycle an output can be valid
FIRST_VALID = {"vrd": VERDICT_MIN - 1, "rsp": RESPONSE_MIN - 1}

# an irq status change that no error event of the last QUIET_EDGES edges can still reach
QUIET_EDGES = 12

ERROR_REASONS = (D["RSN_DROP_HDRM"], D["RSN_MALFORMED"])


class Scoreboard:
    """Feeds every batch to the model and checks every output and APB answer against it."""

    def __init__(self, env):
        self.env = env
        self.model = env.model
        self.log = logging.getLogger("bv.scoreboard")
        self.errors = []
        self.expect = {"vrd": (deque(), deque()), "rsp": (deque(), deque())}
        self.latency = {"vrd": [], "rsp": []}
        self.rc_sum = {}
        self.last_error_edge = -(1 << 30)
        self.rc_addresses = {address: (name, index) for address, name, index in env.regs.statistics()}
        self.checked = {"vrd": 0, "rsp": 0, "apb": 0, "pfc": 0}
        self.outcomes = {}

    def error(self, text):
        self.errors.append(text)
        if len(self.errors) <= 20:
            self.log.error(text)

    def reset(self):
        for kind in self.expect:
            for queue in self.expect[kind]:
                for ticket in queue:
                    ticket.lost = True
                    ticket.done = True
                queue.clear()

    def quiet(self, edge):
        return edge - self.last_error_edge > QUIET_EDGES

    # batches

    def batch(self, edge, enq, rel, pfc_ready):
        model = self.model
        verdicts, responses = model.step(
            edge,
            enq=(enq[0].op if enq[0] else None, enq[1].op if enq[1] else None),
            rel=(rel[0].op if rel[0] else None, rel[1].op if rel[1] else None),
            pfc_ready=pfc_ready,
        )
        for lane in (0, 1):
            ticket = enq[lane]
            if ticket is not None:
                verdict = verdicts[lane]
                if verdict is None:
                    self.error("model gave no verdict for enqueue lane %d at edge %d" % (lane, edge))
                    continue
                ticket.accept_edge = edge
                ticket.expected = verdict
                self.expect["vrd"][lane].append(ticket)
                self.outcomes[("vrd", verdict.reason)] = self.outcomes.get(("vrd", verdict.reason), 0) + 1
                if verdict.reason in ERROR_REASONS:
                    self.last_error_edge = edge
            ticket = rel[lane]
            if ticket is not None:
                response = responses[lane]
                if response is None:
                    self.error("model gave no response for release lane %d at edge %d" % (lane, edge))
                    continue
                ticket.accept_edge = edge
                ticket.expected = response
                self.expect["rsp"][lane].append(ticket)
                key = ("rsp", response.error, response.mark)
                self.outcomes[key] = self.outcomes.get(key, 0) + 1
                if response.error:
                    self.last_error_edge = edge

    # outputs

    def output(self, kind, lane, edge, payload):
        queue = self.expect[kind][lane]
        if not queue:
            self.error("%s%d: unexpected output %s at edge %d" % (kind, lane, payload, edge))
            return None
        ticket = queue.popleft()
        expected = ticket.expected
        if kind == "vrd":
            want = (expected.tag, expected.admit, expected.reason)
            names = "tag, admit, reason"
            minimum = VERDICT_MIN
        else:
            want = (expected.tag, expected.mark, expected.error)
            names = "tag, mark, error"
            minimum = RESPONSE_MIN
        self.checked[kind] += 1
        if payload != want:
            self.error("%s%d at edge %d: (%s) expected %s, seen %s, for %s accepted at edge %d"
                       % (kind, lane, edge, names, want, payload, ticket.op, ticket.accept_edge))
        latency = edge - ticket.accept_edge
        if latency < minimum:
            self.error("%s%d tag %#x taken %d cycles after acceptance, earliest is %d"
                       % (kind, lane, expected.tag, latency, minimum))
        self.latency[kind].append(latency)
        ticket.seen = payload
        ticket.out_edge = edge
        ticket.done = True
        return ticket

    def pending(self):
        return sum(len(queue) for kind in self.expect for queue in self.expect[kind])

    # apb

    def apb(self, edge, txn):
        model = self.model
        self.checked["apb"] += 1
        if txn.write:
            error = model.apb_write(edge, txn.address, txn.data, txn.strb)
            txn.model = (None, error)
            if txn.pslverr != error:
                self.error("APB write %#06x data %#x strb %#x at edge %d: pslverr expected %d, seen %d"
                           % (txn.address, txn.data, txn.strb, edge, error, txn.pslverr))
            return
        if txn.address in self.rc_addresses and not txn.pslverr:
            possible = model.rc_accept(edge, txn.address, txn.data, txn.start_edge)
            txn.model = (None, 0)
            self.rc_sum[txn.address] = self.rc_sum.get(txn.address, 0) + txn.data
            if not possible:
                self.error("APB read %#06x (%s%s) at edge %d returned %d, more than the events not yet read"
                           % ((txn.address,) + self.rc_addresses[txn.address] + (edge, txn.data)))
            return
        data, error = model.apb_read(edge, txn.address)
        txn.model = (data, error)
        if txn.pslverr != error:
            self.error("APB read %#06x at edge %d: pslverr expected %d, seen %d"
                       % (txn.address, edge, error, txn.pslverr))
            return
        if error:
            return
        if txn.address == D["REG_IRQ_STATUS"] and not self.quiet(edge):
            return
        if txn.window is not None:
            window = txn.window + [data]
            if txn.data not in window:
                name, index = self.env.live_names[txn.address]
                self.error("APB read %#06x (%s%s) at edge %d: expected one of %s over the access, seen %#x"
                           % (txn.address, name, "" if index is None else index, edge,
                              sorted(set("%#x" % value for value in window)), txn.data))
            return
        if txn.data != data:
            self.error("APB read %#06x at edge %d: expected %#x, seen %#x" % (txn.address, edge, data, txn.data))

    def statistic_total(self, address):
        name, index = self.rc_addresses[address]
        if index is None:
            return self.model.errors(name)
        return self.model.stat(name, index)

    # pfc

    def pfc(self, edge, valid, class_en, quanta, ports):
        model = self.model
        for port in range(ports):
            want_valid, want_classes, want_quanta = model.pfc_presented(port)
            seen_valid = (valid >> port) & 1
            seen_classes = (class_en >> (8 * port)) & 0xFF
            if seen_valid == want_valid and seen_classes == want_classes and quanta is None:
                continue
            expected_quanta = 0
            for prio, value in enumerate(want_quanta):
                expected_quanta |= value << (16 * prio)
            if quanta is None:
                seen_quanta = expected_quanta
            else:
                seen_quanta = (quanta >> (128 * port)) & ((1 << 128) - 1)
            if (seen_valid, seen_classes, seen_quanta) != (want_valid, want_classes, expected_quanta):
                self.error("PFC port %d in cycle %d: expected valid %d classes %#04x quanta %s, seen valid %d "
                           "classes %#04x quanta %s" % (
                               port, edge, want_valid, want_classes, _quanta_text(expected_quanta),
                               seen_valid, seen_classes, _quanta_text(seen_quanta)))
        self.checked["pfc"] += 1


def _quanta_text(value):
    return "[" + " ".join("%04x" % ((value >> (16 * prio)) & 0xFFFF) for prio in range(8)) + "]"


class ReadWindow:
    """Checks each watched read-to-clear value against the model's count in some cycle of the access."""

    def __init__(self, env, targets):
        self.env = env
        self.targets = dict(targets)
        self.open = {}
        self.reads = 0
        self.nonzero = 0
        env.sample_hooks.append(self.sample)
        env.retire_hooks.append(self.retire)

    def counted(self, address):
        name, index = self.targets[address]
        return self.env.model.counted(name, index)

    def sample(self, edge):
        txn = self.env.apb.current
        if txn is not None and not txn.write and txn.address in self.targets:
            self.open.setdefault(txn, []).append(self.counted(txn.address))

    def retire(self, edge):
        for txn in [txn for txn in self.open if txn.done]:
            window = self.open.pop(txn) + [self.counted(txn.address)]
            name, index = self.targets[txn.address]
            if txn.pslverr:
                self.env.sb.error("read of %s%s answered pslverr" % (name, index))
                continue
            before = self.env.sb.rc_sum[txn.address] - txn.data
            allowed = sorted(set(value - before for value in window))
            self.reads += 1
            self.nonzero += txn.data != 0
            if txn.data not in allowed:
                self.env.sb.error("%s%s read at edge %d (access from edge %d): %d, the model counts one of %s "
                                  "unread events over the access" % (name, index, edge, txn.start_edge,
                                                                      txn.data, allowed))


class OutputLatency:
    """An output whose lane is empty and ready when it first can be valid must be taken at the next edge."""

    def __init__(self, env):
        self.env = env
        self.keys = [(kind, lane) for kind in ("vrd", "rsp") for lane in (0, 1)]
        self.waiting = {key: deque() for key in self.keys}
        self.ready = {key: {} for key in self.keys}
        self.last_out = {key: None for key in self.keys}
        self.strict = 0
        self.late = 0
        env.sample_hooks.append(self.sample)
        env.retire_hooks.append(self.retire)

    def sample(self, edge):
        for kind, lanes in (("vrd", self.env.vrd), ("rsp", self.env.rsp)):
            for lane in lanes:
                history = self.ready[(kind, lane.lane)]
                history[edge] = lane.ready_driven
                history.pop(edge - 200, None)

    def retire(self, edge):
        for key in self.keys:
            kind, lane = key
            queue = self.env.sb.expect[kind][lane]
            fresh = []
            for ticket in reversed(queue):
                if ticket.accept_edge != edge:
                    break
                fresh.append(ticket)
            self.waiting[key].extend(reversed(fresh))
            waiting = self.waiting[key]
            while waiting and waiting[0].done:
                ticket = waiting.popleft()
                if ticket.lost or ticket.out_edge is None:
                    self.last_out[key] = None
                    continue
                first = ticket.accept_edge + FIRST_VALID[kind]
                previous = self.last_out[key]
                if (previous is None or previous <= first) and self.ready[key].get(first) == 1:
                    self.strict += 1
                    if ticket.out_edge != first + 1:
                        self.late += 1
                        self.env.sb.error("%s%d tag %#x accepted at edge %d taken at edge %d, with its lane empty "
                                          "and ready in cycle %d" % (kind, lane, ticket.op.tag, ticket.accept_edge,
                                                                     ticket.out_edge, first))
                self.last_out[key] = ticket.out_edge
