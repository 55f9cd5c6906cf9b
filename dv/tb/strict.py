from .env import ApbDriver, Transaction, reader
from .mac import MacEnv
from .regmap import D


class Access(Transaction):
    """An APB access with the idle cycles before its setup phase and its own pprot."""

    __slots__ = ("idle", "pprot")

    def __init__(self, write, address, data=0, strb=0xF, idle=0, pprot=None):
        super().__init__(write, address, data, strb)
        self.idle = idle
        self.pprot = pprot


class ProtocolApb(ApbDriver):
    """APB4 master with set idle gaps, back-to-back transfers with psel held, and noise while psel is low."""

    def __init__(self, env):
        super().__init__(env)
        self.waited = 0
        self.noise = False
        self.last = None
        self.setups = 0
        self.back_to_back = 0
        self.waits = 0

    def drive(self, rng, edge):
        if self.state == self.IDLE:
            txn = self.queue[0] if self.queue else None
            if txn is not None and self.waited >= getattr(txn, "idle", 0):
                self.queue.popleft()
                if self.busy and self.psel.value == 1:
                    self.back_to_back += 1
                self.waited = 0
                self.current = txn
                txn.start_edge = edge + 1
                pprot = getattr(txn, "pprot", None)
                self.psel.value = 1
                self.penable.value = 0
                self.pwrite.value = int(txn.write)
                self.paddr.value = txn.address
                self.pwdata.value = txn.data if txn.write else rng.getrandbits(32)
                self.pstrb.value = txn.strb if txn.write else 0
                self.pprot.value = rng.randrange(8) if pprot is None else pprot
                self.state = self.SETUP
                self.busy = True
                self.setups += 1
                return
            if txn is not None:
                self.waited += 1
            if self.busy or self.noise:
                self.psel.value = 0
                self.penable.value = 0
                self.busy = False
                if self.noise:
                    # every other signal is free while psel is low
                    self.paddr.value = rng.getrandbits(16)
                    self.pwrite.value = rng.getrandbits(1)
                    self.pwdata.value = rng.getrandbits(32)
                    self.pstrb.value = rng.getrandbits(4)
                    self.pprot.value = rng.getrandbits(3)
            return
        self.busy = True
        if self.state == self.SETUP:
            self.penable.value = 1
            self.state = self.ACCESS
        else:
            self.waits += 1

    def retire(self, edge):
        txn = super().retire(edge)
        self.last = txn
        return txn


class StrictEnv(MacEnv):
    """irq in every cycle, IRQ_STATUS reads exactly, and the quiet outputs between reset release and ready."""

    def __init__(self, dut, seed=None, delay=0):
        super().__init__(dut, seed, delay)
        self.apb = ProtocolApb(self)
        self.read_pslverr = reader(dut.pslverr)
        self.status_reads = 0
        self.check_irq_every_cycle()

    def access(self, write, address, data=0, strb=0xF, idle=0, pprot=None):
        txn = Access(write, address, data, strb, idle, pprot)
        self.apb.queue.append(txn)
        return txn

    def _retire(self, edge):
        super()._retire(edge)
        txn = self.apb.last
        self.apb.last = None
        if txn is None or txn.write or txn.pslverr or txn.address != D["REG_IRQ_STATUS"]:
            return
        self.status_reads += 1
        if txn.model is not None and txn.data != txn.model[0]:
            self.sb.error("IRQ_STATUS read completing at edge %d: expected %#x, seen %#x"
                          % (edge, txn.model[0], txn.data))

    def _sample(self):
        super()._sample()
        edge = self.edge
        # the environment reads the quanta only every 8 cycles while no class is pending
        if self.rst_driven and edge & 7 and not self.read_pfc_classes():
            quanta = self.read_pfc_quanta()
            if quanta:
                self.sb.error("cycle %d: pfc_quanta %#x with no class pending" % (edge, quanta))
        if self.rst_driven and self.in_reset:
            readies = [lane.ready_now for lane in self.enq + self.rel]
            pready = self.read_pready()
            if any(readies) or pready:
                self.sb.error("cycle %d, after reset release and before the engine is ready: readies %s, pready %d"
                              % (edge, readies, pready))


class BackgroundReads:
    """Keeps the APB port busy with back-to-back reads of the given addresses while on."""

    def __init__(self, env, addresses):
        self.env = env
        self.addresses = list(addresses)
        self.on = False
        self.count = 0
        self.longest = 0
        self.last = None
        env.drive_hooks.append(self.drive)

    def drive(self, edge):
        env = self.env
        last = self.last
        if last is not None and last.done and last.start_edge is not None:
            self.longest = max(self.longest, last.edge - last.start_edge)
        if self.on and not env.apb.queue and env.rst_driven:
            self.last = env.access(False, env.rng.choice(self.addresses), idle=0)
            self.count += 1


class IrqWrites:
    """Every 10 to 80 cycles a W1C write of random IRQ_STATUS bits or a new IRQ_ENABLE, while on."""

    def __init__(self, env):
        self.env = env
        self.on = False
        self.next = 0
        self.count = 0
        env.drive_hooks.append(self.drive)

    def drive(self, edge):
        env = self.env
        if not self.on or edge < self.next or not env.rst_driven or env.in_reset:
            return
        rng = env.rng
        address = D["REG_IRQ_STATUS"] if rng.random() < 0.6 else D["REG_IRQ_ENABLE"]
        env.access(True, address, rng.randrange(8) | rng.choice((0, 0xFFFFFFF8)), 0xF, idle=0)
        self.count += 1
        self.next = edge + rng.randrange(10, 80)


async def run(dut, scenario, seed=None, **options):
    env = StrictEnv(dut, seed)
    await env.start()
    await scenario(env, **options)
    env.finish()
    return env
