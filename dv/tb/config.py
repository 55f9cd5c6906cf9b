import copy

from .regmap import D


class Config:
    """Software view of the shadowed register set, encoded through the register map."""

    def __init__(self, regs):
        self.regs = regs
        self.shared = regs.cells
        self.hdrm = 0
        self.ewma_weight = 0
        self.gprof = [dict(reserve=0, alpha=D["ALPHA_ONE"], lossless=0, hdrm_limit=0, xon=0)
                      for _ in range(D["NUM_GPROF"])]
        self.qprof = [dict(reserve=0, alpha=D["ALPHA_ONE"], ecn=0, ewma=0, curve=0)
                      for _ in range(D["NUM_QPROF"])]
        self.curves = [dict(k=[0] * (D["NUM_SEGS"] + 1), p=[0] * D["NUM_SEGS"], slope=[0] * D["NUM_SEGS"])
                       for _ in range(D["NUM_CURVES"])]
        self.gsel = [[0] * regs.prios for _ in range(regs.ports)]
        self.qsel = [[0] * regs.prios for _ in range(regs.ports)]
        self.pfc = [dict(enable=0, quanta=0xFFFF, refresh=0) for _ in range(regs.ports)]

    def copy(self):
        other = copy.copy(self)
        for name in ("gprof", "qprof", "curves", "gsel", "qsel", "pfc"):
            setattr(other, name, copy.deepcopy(getattr(self, name)))
        return other

    # derived values
    def group_reserve(self, port, prio):
        return self.gprof[self.gsel[port][prio]]["reserve"]

    def queue_reserve(self, port, queue):
        return self.qprof[self.qsel[port][queue]]["reserve"]

    def group_profile(self, port, prio):
        return self.gprof[self.gsel[port][prio]]

    def queue_profile(self, port, queue):
        return self.qprof[self.qsel[port][queue]]

    def group_reserve_sum(self, live=None):
        total = 0
        for port, prio in self.regs.groups():
            reserve = self.group_reserve(port, prio)
            if live is not None:
                reserve = max(reserve, live[(port, prio)])
            total += reserve
        return total

    def queue_reserve_sum(self, live=None):
        total = 0
        for port, queue in self.regs.groups():
            reserve = self.queue_reserve(port, queue)
            if live is not None:
                reserve = max(reserve, live[(port, queue)])
            total += reserve
        return total

    def obeys_rule(self, live_group=None, live_queue=None):
        cells = self.regs.cells
        return (self.group_reserve_sum(live_group) + self.shared + self.hdrm <= cells
                and self.queue_reserve_sum(live_queue) + self.shared <= cells)

    # encoding
    def registers(self):
        regs = self.regs
        mask = regs.cnt_mask
        values = {
            D["REG_SHARED_POOL_SIZE"]: self.shared & mask,
            D["REG_HDRM_POOL_SIZE"]: self.hdrm & mask,
            D["REG_EWMA_WEIGHT"]: self.ewma_weight & 0xF,
        }
        for index, prof in enumerate(self.gprof):
            values[regs.gprof(index, "RESERVE")] = prof["reserve"] & mask
            values[regs.gprof(index, "CTRL")] = (prof["alpha"] << D["PROF_ALPHA_LSB"]) | \
                (prof["lossless"] << D["GPROF_LOSSLESS_BIT"])
            values[regs.gprof(index, "HDRM_LIMIT")] = prof["hdrm_limit"] & mask
            values[regs.gprof(index, "XON_OFFSET")] = prof["xon"] & mask
        for index, prof in enumerate(self.qprof):
            values[regs.qprof(index, "RESERVE")] = prof["reserve"] & mask
            values[regs.qprof(index, "CTRL")] = (prof["alpha"] << D["PROF_ALPHA_LSB"]) | \
                (prof["ecn"] << D["QPROF_ECN_EN_BIT"]) | (prof["ewma"] << D["QPROF_EWMA_EN_BIT"]) | \
                (prof["curve"] << D["QPROF_CURVE_LSB"])
        for index, curve in enumerate(self.curves):
            for k, value in enumerate(curve["k"]):
                values[regs.curve_k(index, k)] = value & mask
            for i, value in enumerate(curve["p"]):
                values[regs.curve_p(index, i)] = value & 0xFFFF
            for i, value in enumerate(curve["slope"]):
                values[regs.curve_slope(index, i)] = value
        for port in range(regs.ports):
            values[regs.gsel(port)] = sum(sel << (D["SEL_FIELD_STRIDE"] * i) for i, sel in enumerate(self.gsel[port]))
            values[regs.qsel(port)] = sum(sel << (D["SEL_FIELD_STRIDE"] * i) for i, sel in enumerate(self.qsel[port]))
            values[regs.pfc(port, "CTRL")] = self.pfc[port]["enable"] << D["PFC_ENABLE_BIT"]
            values[regs.pfc(port, "QUANTA")] = self.pfc[port]["quanta"] & 0xFFFF
            values[regs.pfc(port, "REFRESH")] = self.pfc[port]["refresh"] & 0xFFFF
        return values


def slope_term(shift, right, enable=1):
    return (enable << D["SLOPE_EN_BIT"]) | (right << D["SLOPE_RIGHT_BIT"]) | shift


def slope(term0=0, term1=0):
    return term0 | (term1 << D["SLOPE_TERM1_LSB"])


def _random_curve(rng, depth):
    ks = sorted(rng.randrange(0, depth + 1) for _ in range(D["NUM_SEGS"] + 1))
    if rng.random() < 0.1:
        ks = [ks[0]] * len(ks)
    ps = sorted(rng.randrange(0, 0x10000) for _ in range(D["NUM_SEGS"]))
    slopes = []
    for _ in range(D["NUM_SEGS"]):
        terms = []
        for _ in range(2):
            if rng.random() < 0.3:
                terms.append(0)
            else:
                terms.append(slope_term(rng.randrange(16), rng.randrange(2)))
        slopes.append(slope(*terms))
    return dict(k=ks, p=ps, slope=slopes)


def random_config(rng, regs, lossless=False, ecn=True, pfc=False):
    """A random configuration that obeys the configuration rule from zero live use."""
    cfg = Config(regs)
    cells = regs.cells
    cfg.shared = rng.randrange(cells // 16, cells + 1) if rng.random() < 0.8 else rng.randrange(0, cells // 16)
    if lossless:
        cfg.hdrm = rng.randrange(0, (cells - cfg.shared) // 2 + 1)
    cfg.ewma_weight = rng.randrange(16)

    for port in range(regs.ports):
        cfg.gsel[port] = [rng.randrange(D["NUM_GPROF"]) for _ in range(regs.prios)]
        cfg.qsel[port] = [rng.randrange(D["NUM_QPROF"]) for _ in range(regs.prios)]
    for prof in cfg.gprof:
        prof["alpha"] = rng.randrange(8)
        prof["lossless"] = int(lossless and rng.random() < 0.5)
        prof["hdrm_limit"] = rng.randrange(0, max(1, cfg.hdrm // 2) + 1) if prof["lossless"] else rng.randrange(64)
        prof["xon"] = rng.randrange(0, 256)
    for prof in cfg.qprof:
        prof["alpha"] = rng.randrange(8)
        prof["ecn"] = int(ecn and rng.random() < 0.6)
        prof["ewma"] = int(ecn and rng.random() < 0.3)
        prof["curve"] = rng.randrange(D["NUM_CURVES"])
    depth = max(64, cells // 32)
    cfg.curves = [_random_curve(rng, depth) for _ in range(D["NUM_CURVES"])]
    for port in range(regs.ports):
        cfg.pfc[port] = dict(enable=int(pfc and rng.random() < 0.7),
                             quanta=rng.randrange(0x10000),
                             refresh=0 if rng.random() < 0.4 else rng.randrange(1, 200))

    # reserves within what the pools leave, scaled down until the rule holds
    group_budget = cells - cfg.shared - cfg.hdrm
    queue_budget = cells - cfg.shared
    for prof in cfg.gprof:
        prof["reserve"] = rng.randrange(0, 2 * max(1, group_budget // max(1, regs.ports * regs.prios)) + 1)
    for prof in cfg.qprof:
        prof["reserve"] = rng.randrange(0, 2 * max(1, queue_budget // max(1, regs.ports * regs.prios)) + 1)
    while cfg.group_reserve_sum() > group_budget:
        for prof in cfg.gprof:
            prof["reserve"] //= 2
    while cfg.queue_reserve_sum() > queue_budget:
        for prof in cfg.qprof:
            prof["reserve"] //= 2
    assert cfg.obeys_rule()
    return cfg


def step_towards(old, new):
    """The shrink commit of the shrink, wait, grow order: every size is the smaller of the two."""
    mid = new.copy()
    mid.shared = min(old.shared, new.shared)
    mid.hdrm = min(old.hdrm, new.hdrm)
    for index in range(len(mid.gprof)):
        mid.gprof[index]["reserve"] = min(old.gprof[index]["reserve"], new.gprof[index]["reserve"])
    for index in range(len(mid.qprof)):
        mid.qprof[index]["reserve"] = min(old.qprof[index]["reserve"], new.qprof[index]["reserve"])
    mid.gsel = copy.deepcopy(old.gsel)
    mid.qsel = copy.deepcopy(old.qsel)
    return mid


def mutate_config(rng, old, lossless=False, ecn=True, pfc=False):
    """A new random configuration with the same selects, so the shrink, wait, grow order applies per profile."""
    new = random_config(rng, old.regs, lossless=lossless, ecn=ecn, pfc=pfc)
    new.gsel = copy.deepcopy(old.gsel)
    new.qsel = copy.deepcopy(old.qsel)
    cells = old.regs.cells
    while new.group_reserve_sum() + new.shared + new.hdrm > cells:
        for prof in new.gprof:
            prof["reserve"] //= 2
        if new.group_reserve_sum() == 0:
            break
    while new.queue_reserve_sum() + new.shared > cells:
        for prof in new.qprof:
            prof["reserve"] //= 2
        if new.queue_reserve_sum() == 0:
            break
    assert new.obeys_rule()
    return new
