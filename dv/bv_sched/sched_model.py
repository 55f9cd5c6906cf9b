from collections import deque

# fixed widths and limits
NUM_NODES = 4
NUM_LANES = 2
PFC_CLASSES = 8
ADDRESS_PORTS = 8
ADDRESS_QUEUES = 8
LEN_MAX = (1 << 14) - 1
QUANTUM_MIN = 16383
QUANTUM_MAX = (1 << 20) - 1
QUANTUM_RESET = 16384
DEFICIT_MIN = -(1 << 21)
DEFICIT_BOUND = QUANTUM_MAX
FRAC_W = 16
TOKEN_MIN = -(1 << 37)
RATE_MASK = (1 << 24) - 1
BURST_MASK = (1 << 20) - 1
TOKEN_BOUND = BURST_MASK << FRAC_W
OVERHEAD_MASK = 0xFF
OVERHEAD_RESET = 20
PAUSE_MAX = 0xFFFF
INCR_MASK = 0xFFFF
INCR_RESET = 0x9600
OUT_DEPTH = 32
WORD_MASK = 0xFFFFFFFF
BUILD_CELLS_UNIT = 256

# error status bits
ERR_ENQ_RANGE = 1 << 0
ERR_ENQ_OVERFLOW = 1 << 1
ERR_RPT_EMPTY = 1 << 2
ERR_RPT_ZERO = 1 << 3
ERR_MASK = 0xF

# global registers
REG_ID = 0x0000
REG_BUILD = 0x0004
REG_ERR_STATUS = 0x0010
REG_ERR_ENABLE = 0x0014
ID_VALUE = 0x42530100

# port block
REG_PORT_BASE = 0x0100
PORT_STRIDE = 0x20
PORT_CTRL = 0x00
PORT_PAUSE_INCR = 0x04
PORT_OVERHEAD = 0x08
PORT_PAUSE_CLEAR = 0x0C
PORT_OUTSTANDING = 0x10

# node block
REG_NODE_BASE = 0x0400
NODE_STRIDE = 0x10
NODE_CFG = 0x0
NODE_QUANTUM = 0x4
NODE_DEFICIT = 0x8

# queue block
REG_QUEUE_BASE = 0x1000
QUEUE_STRIDE = 0x40
QUEUE_CFG = 0x00
QUEUE_QUANTUM = 0x04
QUEUE_SHAPE = 0x08
QUEUE_RATE = 0x0C
QUEUE_BURST = 0x10
QUEUE_COUNT = 0x14
QUEUE_DEFICIT = 0x18
QUEUE_TOKENS = 0x1C
QUEUE_TOKENS_FRAC = 0x20
QUEUE_PAUSE = 0x24

# register fields
CTRL_ENABLE_BIT = 0
CFG_STRICT_BIT = 0
QUEUE_CFG_NODE_LSB = 4
SHAPE_ENABLE_BIT = 0

PORT_OFFSETS = (PORT_CTRL, PORT_PAUSE_INCR, PORT_OVERHEAD, PORT_PAUSE_CLEAR, PORT_OUTSTANDING)
NODE_OFFSETS = (NODE_CFG, NODE_QUANTUM, NODE_DEFICIT)
QUEUE_OFFSETS = (
    QUEUE_CFG, QUEUE_QUANTUM, QUEUE_SHAPE, QUEUE_RATE, QUEUE_BURST,
    QUEUE_COUNT, QUEUE_DEFICIT, QUEUE_TOKENS, QUEUE_TOKENS_FRAC, QUEUE_PAUSE,
)
READ_ONLY = {
    ("global", REG_ID), ("global", REG_BUILD),
    ("port", PORT_OUTSTANDING),
    ("node", NODE_DEFICIT),
    ("queue", QUEUE_COUNT), ("queue", QUEUE_DEFICIT), ("queue", QUEUE_TOKENS),
    ("queue", QUEUE_TOKENS_FRAC), ("queue", QUEUE_PAUSE),
}


def port_addr(port, offset):
    return REG_PORT_BASE + PORT_STRIDE * port + offset


def node_addr(port, node, offset):
    return REG_NODE_BASE + NODE_STRIDE * (NUM_NODES * port + node) + offset


def queue_addr(port, queue, offset):
    return REG_QUEUE_BASE + QUEUE_STRIDE * (ADDRESS_QUEUES * port + queue) + offset


def cnt_width(num_cells):
    # $clog2(num_cells + 1)
    return num_cells.bit_length()


def strobe_mask(strb):
    mask = 0
    for lane in range(4):
        if strb >> lane & 1:
            mask |= 0xFF << (8 * lane)
    return mask


class BoundError(AssertionError):
    """A deficit or a bucket passed an upper bound that the specification rules out."""


def floor_deficit(value):
    return DEFICIT_MIN if value < DEFICIT_MIN else value


def select(eligible, strict, deficit, quantum, pointer, size):
    """Pick among the eligible members of one level: (member, refill, dwrr)."""
    best = -1
    for member in eligible:
        if strict[member]:
            best = member
    if best >= 0:
        return best, False, False

    order = []
    for step in range(1, size + 1):
        member = (pointer + step) % size
        if member in eligible:
            order.append(member)
    for member in order:
        if deficit[member] > 0:
            return member, False, True
    for member in order:
        if deficit[member] + quantum[member] > 0:
            return member, True, True
    return order[0], True, True


class _Status(int):
    # status reads the same as an attribute or as a call
    def __call__(self):
        return int(self)


class _Port:
    __slots__ = (
        "enable", "pause_incr", "overhead",
        "node_strict", "node_quantum", "node_deficit", "node_ptr",
        "queue_strict", "queue_node", "queue_quantum", "queue_ptr", "queue_deficit",
        "shape", "rate", "burst", "tokens", "count", "timer",
        "shaped", "accumulator", "outstanding", "forfeit_check", "last_pick",
    )

    def __init__(self, prios):
        self.enable = 0
        self.pause_incr = INCR_RESET
        self.overhead = OVERHEAD_RESET
        self.node_strict = [0] * NUM_NODES
        self.node_quantum = [QUANTUM_RESET] * NUM_NODES
        self.node_deficit = [0] * NUM_NODES
        self.node_ptr = NUM_NODES - 1
        self.queue_strict = [0] * prios
        self.queue_node = [0] * prios
        self.queue_quantum = [QUANTUM_RESET] * prios
        self.queue_ptr = [prios - 1] * NUM_NODES
        self.queue_deficit = [0] * prios
        self.shape = [0] * prios
        self.shaped = ()
        self.rate = [0] * prios
        self.burst = [0] * prios
        self.tokens = [0] * prios
        self.count = [0] * prios
        self.timer = [PAUSE_MAX] * prios
        self.accumulator = 0
        self.outstanding = deque()
        # a dwrr member can be empty with a positive deficit only after a pick or a configuration write,
        # so the forfeit looks at the last picked queue, or at every member after a write
        self.forfeit_check = False
        self.last_pick = -1


class SchedModel:
    def __init__(self, num_ports=4, num_prios=8, num_cells=16384):
        if not 1 <= num_ports <= ADDRESS_PORTS:
            raise ValueError("num_ports outside the port field")
        if not 1 <= num_prios <= ADDRESS_QUEUES:
            raise ValueError("num_prios outside the queue field")
        self.num_ports = num_ports
        self.num_prios = num_prios
        self.num_cells = num_cells
        self.cnt_w = cnt_width(num_cells)
        self.build_value = (
            num_ports
            | num_prios << 4
            | self.cnt_w << 8
            | (num_cells // BUILD_CELLS_UNIT) << 16
        ) & WORD_MASK
        self.reset()

    def reset(self):
        self.ports = [_Port(self.num_prios) for _ in range(self.num_ports)]
        self.err_status = 0
        self.err_enable = 0
        self.grant_valid = [False] * self.num_ports
        self.grant_queue = [0] * self.num_ports
        self.irq = False

    # helper reads

    def count(self, port, queue):
        return self.ports[port].count[queue]

    def deficit(self, port, queue):
        return self.ports[port].queue_deficit[queue]

    def node_deficit(self, port, node):
        return self.ports[port].node_deficit[node]

    def tokens(self, port, queue):
        return self.ports[port].tokens[queue]

    def timer(self, port, queue):
        return self.ports[port].timer[queue]

    def outstanding(self, port):
        return len(self.ports[port].outstanding)

    @property
    def status(self):
        return _Status(self.err_status)

    def eligible(self, port, queue):
        state = self.ports[port]
        return bool(
            state.count[queue] > 0
            and state.timer[queue] == 0
            and (not state.shape[queue] or state.tokens[queue] >= 0)
        )

    # pick

    def _pick(self, state):
        """(queue, nodes refilled, queues refilled) of the pick of this cycle, or None."""
        count, timer, shape, tokens = state.count, state.timer, state.shape, state.tokens
        queues_by_node = ([], [], [], [])
        for queue in range(self.num_prios):
            if count[queue] and not timer[queue] and (not shape[queue] or tokens[queue] >= 0):
                queues_by_node[state.queue_node[queue]].append(queue)
        nodes = [node for node in range(NUM_NODES) if queues_by_node[node]]
        if not nodes:
            return None

        node, node_refill, node_dwrr = select(
            nodes, state.node_strict, state.node_deficit, state.node_quantum, state.node_ptr, NUM_NODES)
        members = queues_by_node[node]
        queue, queue_refill, queue_dwrr = select(
            members, state.queue_strict, state.queue_deficit, state.queue_quantum,
            state.queue_ptr[node], self.num_prios)

        if node_dwrr:
            state.node_ptr = node
        if queue_dwrr:
            state.queue_ptr[node] = queue
        return (
            queue,
            nodes if node_refill else (),
            members if queue_refill else (),
        )

    # edge

    def edge(self, enq=(), take=(), rpt=None, pfc=None, write=None):
        ports = self.ports
        prios = self.num_prios
        errors = 0

        # picks of the cycle that ends here
        picks = {}
        for index, state in enumerate(ports):
            if not state.enable or len(state.outstanding) >= OUT_DEPTH:
                continue
            if self.grant_valid[index] and index not in take:
                continue
            pick = self._pick(state)
            if pick is not None:
                picks[index] = pick

        # report heads, with the configuration held before the edge
        charges = {}
        if rpt:
            for index, length in rpt.items():
                state = ports[index]
                if not state.outstanding:
                    errors |= ERR_RPT_EMPTY
                    continue
                queue = state.outstanding.popleft()
                if length == 0:
                    errors |= ERR_RPT_ZERO
                    continue
                charges[index] = (queue, length)

        # deficits, then the forfeit of empty members
        for index, state in enumerate(ports):
            pick = picks.get(index)
            charge = charges.get(index)
            if pick is not None:
                self._update_deficits(state, pick[1], pick[2], charge)
            elif charge is not None:
                self._update_deficits(state, (), (), charge)
            if state.forfeit_check:
                self._forfeit(state, range(self.num_prios), range(NUM_NODES))
            elif state.last_pick >= 0 and not state.count[state.last_pick]:
                self._forfeit(state, (state.last_pick,), (state.queue_node[state.last_pick],))
            state.forfeit_check = False
            state.last_pick = pick[0] if pick is not None else -1

        # counts, lane 0 first, then the picks
        for port, queue in enq:
            if port >= self.num_ports or queue >= prios:
                errors |= ERR_ENQ_RANGE
                continue
            count = ports[port].count
            if count[queue] >= self.num_cells:
                errors |= ERR_ENQ_OVERFLOW
                continue
            count[queue] += 1
        for index, pick in picks.items():
            ports[index].count[pick[0]] -= 1

        # tokens
        for index, state in enumerate(ports):
            charge = charges.get(index)
            for queue in state.shaped:
                cap = state.burst[queue] << FRAC_W
                value = state.tokens[queue] + state.rate[queue]
                if value > cap:
                    value = cap
                if value > TOKEN_BOUND:
                    raise BoundError("queue %d tokens %#x are above %d bytes" % (queue, value, BURST_MASK))
                if charge is not None and charge[0] == queue:
                    value -= (charge[1] + state.overhead) << FRAC_W
                    if value < TOKEN_MIN:
                        value = TOKEN_MIN
                state.tokens[queue] = value

        # pause timers
        clear_port = -1
        clear_bits = 0
        if write is not None:
            clear_port, clear_bits = self._pause_clear(write)
        for index, state in enumerate(ports):
            frame = pfc.get(index) if pfc else None
            timer = state.timer
            tick = False
            if any(timer):
                total = state.accumulator + state.pause_incr
                tick = total > INCR_MASK
                state.accumulator = total & INCR_MASK
            if not tick and frame is None and clear_port != index:
                continue
            for queue in range(prios):
                if frame is not None and frame[0] >> queue & 1:
                    timer[queue] = frame[1][queue] & PAUSE_MAX
                elif clear_port == index and clear_bits >> queue & 1:
                    timer[queue] = 0
                elif tick and timer[queue]:
                    timer[queue] -= 1

        # outstanding lists and grant registers
        for index in range(self.num_ports):
            pick = picks.get(index)
            if pick is not None:
                ports[index].outstanding.append(pick[0])
                self.grant_valid[index] = True
                self.grant_queue[index] = pick[0]
            elif index in take:
                self.grant_valid[index] = False

        # register write, then the error bits of this edge
        error = None
        if write is not None:
            error = self._write(*write)
        self.err_status |= errors
        self.irq = bool(self.err_status & self.err_enable)
        return error

    def _update_deficits(self, state, refill_nodes, refill_queues, charge):
        node_deficit = state.node_deficit
        queue_deficit = state.queue_deficit

        # members refilled are eligible with no eligible strict member, so all are dwrr
        for node in refill_nodes:
            node_deficit[node] += state.node_quantum[node]
        for queue in refill_queues:
            queue_deficit[queue] += state.queue_quantum[queue]
        touched_nodes = list(refill_nodes)
        touched_queues = list(refill_queues)

        if charge is not None:
            queue, length = charge
            node = state.queue_node[queue]
            if not state.queue_strict[queue]:
                queue_deficit[queue] -= length
                touched_queues.append(queue)
            if not state.node_strict[node]:
                node_deficit[node] -= length
                touched_nodes.append(node)

        for node in touched_nodes:
            value = node_deficit[node]
            if value > DEFICIT_BOUND:
                raise BoundError("node %d deficit %d is above %d" % (node, value, DEFICIT_BOUND))
            node_deficit[node] = floor_deficit(value)
        for queue in touched_queues:
            value = queue_deficit[queue]
            if value > DEFICIT_BOUND:
                raise BoundError("queue %d deficit %d is above %d" % (queue, value, DEFICIT_BOUND))
            queue_deficit[queue] = floor_deficit(value)

    def _forfeit(self, state, queues, nodes):
        count = state.count
        queue_node = state.queue_node
        for queue in queues:
            if not count[queue] and not state.queue_strict[queue] and state.queue_deficit[queue] > 0:
                state.queue_deficit[queue] = 0
        for node in nodes:
            if state.node_strict[node] or state.node_deficit[node] <= 0:
                continue
            if not any(count[queue] for queue in range(self.num_prios) if queue_node[queue] == node):
                state.node_deficit[node] = 0

    # registers

    def _decode(self, addr):
        """(kind, port, index, offset) of a listed register of this build, or None."""
        if addr & 3:
            return None
        if addr in (REG_ID, REG_BUILD, REG_ERR_STATUS, REG_ERR_ENABLE):
            return ("global", 0, 0, addr)
        if REG_PORT_BASE <= addr < REG_PORT_BASE + PORT_STRIDE * ADDRESS_PORTS:
            port, offset = divmod(addr - REG_PORT_BASE, PORT_STRIDE)
            if port < self.num_ports and offset in PORT_OFFSETS:
                return ("port", port, 0, offset)
            return None
        if REG_NODE_BASE <= addr < REG_NODE_BASE + NODE_STRIDE * NUM_NODES * ADDRESS_PORTS:
            slot, offset = divmod(addr - REG_NODE_BASE, NODE_STRIDE)
            port, node = divmod(slot, NUM_NODES)
            if port < self.num_ports and offset in NODE_OFFSETS:
                return ("node", port, node, offset)
            return None
        if REG_QUEUE_BASE <= addr < REG_QUEUE_BASE + QUEUE_STRIDE * ADDRESS_QUEUES * ADDRESS_PORTS:
            slot, offset = divmod(addr - REG_QUEUE_BASE, QUEUE_STRIDE)
            port, queue = divmod(slot, ADDRESS_QUEUES)
            if port < self.num_ports and queue < self.num_prios and offset in QUEUE_OFFSETS:
                return ("queue", port, queue, offset)
        return None

    def _value(self, kind, port, index, offset):
        if kind == "global":
            return {
                REG_ID: ID_VALUE,
                REG_BUILD: self.build_value,
                REG_ERR_STATUS: self.err_status,
                REG_ERR_ENABLE: self.err_enable,
            }[offset]
        state = self.ports[port]
        if kind == "port":
            return {
                PORT_CTRL: state.enable,
                PORT_PAUSE_INCR: state.pause_incr,
                PORT_OVERHEAD: state.overhead,
                PORT_PAUSE_CLEAR: 0,
                PORT_OUTSTANDING: len(state.outstanding),
            }[offset]
        if kind == "node":
            return {
                NODE_CFG: state.node_strict[index],
                NODE_QUANTUM: state.node_quantum[index],
                NODE_DEFICIT: state.node_deficit[index] & WORD_MASK,
            }[offset]
        tokens = state.tokens[index]
        return {
            QUEUE_CFG: state.queue_strict[index] | state.queue_node[index] << QUEUE_CFG_NODE_LSB,
            QUEUE_QUANTUM: state.queue_quantum[index],
            QUEUE_SHAPE: state.shape[index],
            QUEUE_RATE: state.rate[index],
            QUEUE_BURST: state.burst[index],
            QUEUE_COUNT: state.count[index],
            QUEUE_DEFICIT: state.queue_deficit[index] & WORD_MASK,
            QUEUE_TOKENS: (tokens >> FRAC_W) & WORD_MASK,
            QUEUE_TOKENS_FRAC: tokens & ((1 << FRAC_W) - 1),
            QUEUE_PAUSE: state.timer[index],
        }[offset]

    def read(self, addr):
        decoded = self._decode(addr)
        if decoded is None:
            return 0, True
        return self._value(*decoded), False

    def _merge(self, decoded, data, strb):
        mask = strobe_mask(strb)
        return (data & mask) | (self._value(*decoded) & ~mask & WORD_MASK)

    def _pause_clear(self, write):
        """(port, bits) of a PAUSE_CLEAR write that completes without error, else (-1, 0)."""
        addr, data, strb = write
        decoded = self._decode(addr)
        if decoded is None or decoded[0] != "port" or decoded[3] != PORT_PAUSE_CLEAR:
            return -1, 0
        return decoded[1], self._merge(decoded, data, strb) & 0xFF

    def _write(self, addr, data, strb):
        decoded = self._decode(addr)
        if decoded is None:
            return True
        kind, port, index, offset = decoded
        if (kind, offset) in READ_ONLY:
            return True
        if kind == "global":
            if offset == REG_ERR_STATUS:
                # lanes without a strobe write no ones, so they clear nothing
                self.err_status &= ~(data & strobe_mask(strb)) & ERR_MASK
            else:
                self.err_enable = self._merge(decoded, data, strb) & ERR_MASK
            return False

        value = self._merge(decoded, data, strb)
        state = self.ports[port]
        locked = (kind == "node" and offset == NODE_CFG) or (kind == "queue" and offset == QUEUE_CFG)
        if locked and state.enable:
            return True
        quantum = (kind == "node" and offset == NODE_QUANTUM) or (kind == "queue" and offset == QUEUE_QUANTUM)
        if quantum and not QUANTUM_MIN <= value <= QUANTUM_MAX:
            return True

        if kind == "port":
            if offset == PORT_CTRL:
                state.enable = value >> CTRL_ENABLE_BIT & 1
            elif offset == PORT_PAUSE_INCR:
                state.pause_incr = value & INCR_MASK
            elif offset == PORT_OVERHEAD:
                state.overhead = value & OVERHEAD_MASK
            # PAUSE_CLEAR acts on the timers of this edge and holds nothing
        elif kind == "node":
            if offset == NODE_CFG:
                state.node_strict[index] = value >> CFG_STRICT_BIT & 1
                state.forfeit_check = True
            else:
                state.node_quantum[index] = value
        elif offset == QUEUE_CFG:
            state.queue_strict[index] = value >> CFG_STRICT_BIT & 1
            state.queue_node[index] = value >> QUEUE_CFG_NODE_LSB & (NUM_NODES - 1)
            state.forfeit_check = True
        elif offset == QUEUE_QUANTUM:
            state.queue_quantum[index] = value
        elif offset == QUEUE_SHAPE:
            state.shape[index] = value >> SHAPE_ENABLE_BIT & 1
            state.shaped = tuple(queue for queue, on in enumerate(state.shape) if on)
        elif offset == QUEUE_RATE:
            state.rate[index] = value & RATE_MASK
        elif offset == QUEUE_BURST:
            state.burst[index] = value & BURST_MASK
        return False
