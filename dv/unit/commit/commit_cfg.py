import copy

import bv_regs as regs

NUM_KNEES = regs.NUM_SEGS + 1
WEIGHT_CODES = 1 << regs.EWMA_WEIGHT_W


class Limits:
    """Largest sizes the random configurations use in one build.

    Every reserve stays at or below reserve_max and every pool at or below its
    maximum, so the configuration rule holds through any sequence of commits,
    including a shrink while cells still sit in a reserve.
    """

    def __init__(self, build):
        cells = build.NUM_CELLS
        self.reserve_max = min(256, cells // 4 // build.NUM_GROUPS)
        self.shared_max = cells // 2
        self.hdrm_max = cells // 4
        self.count_max = (1 << build.CNT_W) - 1


class Config:
    """One configuration set as software writes it, in field form."""

    def __init__(self, build):
        self.build = build
        groups = build.NUM_GROUPS
        ports = build.NUM_PORTS
        self.shared = build.NUM_CELLS
        self.hdrm = 0
        self.weight = 0
        self.g_reserve = [0] * regs.NUM_GPROF
        self.g_alpha = [regs.ALPHA_ONE] * regs.NUM_GPROF
        self.g_lossless = [0] * regs.NUM_GPROF
        self.g_limit = [0] * regs.NUM_GPROF
        self.g_xon = [0] * regs.NUM_GPROF
        self.q_reserve = [0] * regs.NUM_QPROF
        self.q_alpha = [regs.ALPHA_ONE] * regs.NUM_QPROF
        self.q_ecn = [0] * regs.NUM_QPROF
        self.q_ewma = [0] * regs.NUM_QPROF
        self.q_curve = [0] * regs.NUM_QPROF
        self.curve_k = [[0] * NUM_KNEES for _ in range(regs.NUM_CURVES)]
        self.curve_p = [[0] * regs.NUM_SEGS for _ in range(regs.NUM_CURVES)]
        self.curve_slope = [[(0, 0)] * regs.NUM_SEGS for _ in range(regs.NUM_CURVES)]
        self.gsel = [0] * groups
        self.qsel = [0] * groups
        self.pfc_en = [0] * ports
        self.quanta = [(1 << regs.QUANTA_W) - 1] * ports
        self.refresh = [0] * ports
        self.bus_values = None

    def copy(self):
        build = self.build
        self.build = None
        twin = copy.deepcopy(self)
        self.build = twin.build = build
        twin.bus_values = None
        return twin

    # per-group and per-queue views

    def group_reserve(self, group):
        return self.g_reserve[self.gsel[group]]

    def group_lossless(self, group):
        return self.g_lossless[self.gsel[group]]

    def group_alpha(self, group):
        return self.g_alpha[self.gsel[group]]

    def reserve_total(self):
        return sum(self.g_reserve[profile] for profile in self.gsel)

    # register image

    def registers(self):
        build = self.build
        prios = build.NUM_PRIOS
        image = {
            regs.REG_SHARED_POOL_SIZE: self.shared,
            regs.REG_HDRM_POOL_SIZE: self.hdrm,
            regs.REG_EWMA_WEIGHT: self.weight,
        }
        for index in range(regs.NUM_GPROF):
            base = regs.REG_GPROF_BASE + regs.PROF_STRIDE * index
            image[base + regs.GPROF_RESERVE] = self.g_reserve[index]
            image[base + regs.GPROF_CTRL] = (
                self.g_alpha[index] << regs.PROF_ALPHA_LSB
                | self.g_lossless[index] << regs.GPROF_LOSSLESS_BIT
            )
            image[base + regs.GPROF_HDRM_LIMIT] = self.g_limit[index]
            image[base + regs.GPROF_XON_OFFSET] = self.g_xon[index]
        for index in range(regs.NUM_QPROF):
            base = regs.REG_QPROF_BASE + regs.PROF_STRIDE * index
            image[base + regs.QPROF_RESERVE] = self.q_reserve[index]
            image[base + regs.QPROF_CTRL] = (
                self.q_alpha[index] << regs.PROF_ALPHA_LSB
                | self.q_ecn[index] << regs.QPROF_ECN_EN_BIT
                | self.q_ewma[index] << regs.QPROF_EWMA_EN_BIT
                | self.q_curve[index] << regs.QPROF_CURVE_LSB
            )
        for curve in range(regs.NUM_CURVES):
            base = regs.REG_CURVE_BASE + regs.CURVE_STRIDE * curve
            for k in range(NUM_KNEES):
                image[base + regs.CURVE_K0 + 4 * k] = self.curve_k[curve][k]
            for k in range(regs.NUM_SEGS):
                image[base + regs.CURVE_P0 + 4 * k] = self.curve_p[curve][k]
                term0, term1 = self.curve_slope[curve][k]
                image[base + regs.CURVE_SLOPE0 + 4 * k] = term0 | term1 << regs.SLOPE_TERM1_LSB
        for port in range(build.NUM_PORTS):
            group_select = 0
            queue_select = 0
            for prio in range(prios):
                group_select |= self.gsel[port * prios + prio] << (regs.SEL_FIELD_STRIDE * prio)
                queue_select |= self.qsel[port * prios + prio] << (regs.SEL_FIELD_STRIDE * prio)
            image[regs.REG_GSEL_BASE + regs.SEL_STRIDE * port] = group_select
            image[regs.REG_QSEL_BASE + regs.SEL_STRIDE * port] = queue_select
            base = regs.REG_PFC_BASE + regs.PFC_STRIDE * port
            image[base + regs.PFC_CTRL] = self.pfc_en[port] << regs.PFC_ENABLE_BIT
            image[base + regs.PFC_QUANTA] = self.quanta[port]
            image[base + regs.PFC_REFRESH] = self.refresh[port]
        return image

    def writes_from(self, older):
        """Register writes that take the shadow set from older to this one."""
        new_image = self.registers()
        old_image = older.registers()
        return [(address, value) for address, value in new_image.items() if old_image[address] != value]

    # active configuration buses

    def buses(self):
        build = self.build
        width = build.CNT_W
        slope_codes = []
        for curve in range(regs.NUM_CURVES):
            for term0, term1 in self.curve_slope[curve]:
                slope_codes.append(term0 | term1 << regs.SLOPE_TERM_W)
        return {
            "cfg_shared_size": self.shared,
            "cfg_hdrm_size": self.hdrm,
            "cfg_ewma_weight": min(self.weight, regs.EWMA_WEIGHT_MAX),
            "cfg_gprof_reserve": pack(self.g_reserve, width),
            "cfg_gprof_hdrm_limit": pack(self.g_limit, width),
            "cfg_gprof_xon_offset": pack(self.g_xon, width),
            "cfg_gprof_alpha": pack(self.g_alpha, regs.ALPHA_W),
            "cfg_gprof_lossless": pack(self.g_lossless, 1),
            "cfg_qprof_reserve": pack(self.q_reserve, width),
            "cfg_qprof_alpha": pack(self.q_alpha, regs.ALPHA_W),
            "cfg_qprof_ecn_en": pack(self.q_ecn, 1),
            "cfg_qprof_ewma_en": pack(self.q_ewma, 1),
            "cfg_qprof_curve": pack(self.q_curve, regs.CURVE_SEL_W),
            "cfg_gsel": pack(self.gsel, regs.PROF_SEL_W),
            "cfg_qsel": pack(self.qsel, regs.PROF_SEL_W),
            "cfg_curve_k": pack([k for knees in self.curve_k for k in knees], width),
            "cfg_curve_p": pack([p for starts in self.curve_p for p in starts], regs.PROB_W),
            "cfg_curve_slope": pack(slope_codes, regs.SLOPE_W),
            "cfg_pfc_en": pack(self.pfc_en, 1),
            "cfg_pfc_quanta": pack(self.quanta, regs.QUANTA_W),
            "cfg_pfc_refresh": pack(self.refresh, regs.REFRESH_W),
        }


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= value << (index * width)
    return word


# random values

def random_reserve(rng, limits):
    pick = rng.random()
    if pick < 0.3:
        return 0
    if pick < 0.6:
        return rng.randint(1, min(16, limits.reserve_max))
    return rng.randint(1, limits.reserve_max)


def random_shared(rng, limits):
    pick = rng.random()
    if pick < 0.05:
        return 0
    if pick < 0.35:
        return rng.randint(1, min(256, limits.shared_max))
    if pick < 0.75:
        return rng.randint(1, min(2048, limits.shared_max))
    return rng.randint(1, limits.shared_max)


def random_hdrm(rng, limits):
    pick = rng.random()
    if pick < 0.1:
        return 0
    if pick < 0.5:
        return rng.randint(1, min(256, limits.hdrm_max))
    return rng.randint(1, limits.hdrm_max)


def random_limit(rng, limits):
    pick = rng.random()
    if pick < 0.15:
        return 0
    if pick < 0.6:
        return rng.randint(1, 64)
    return rng.randint(1, min(512, limits.hdrm_max))


def random_slope_term(rng):
    if rng.random() < 0.3:
        return 0
    return 1 << regs.SLOPE_EN_BIT | rng.getrandbits(1) << regs.SLOPE_RIGHT_BIT | rng.getrandbits(4)


def randomize_curve(rng, cfg, curve, limits):
    knees = sorted(rng.randint(0, min(4096, limits.count_max)) for _ in range(NUM_KNEES))
    cfg.curve_k[curve] = knees
    cfg.curve_p[curve] = [rng.getrandbits(regs.PROB_W) for _ in range(regs.NUM_SEGS)]
    cfg.curve_slope[curve] = [
        (random_slope_term(rng), random_slope_term(rng)) for _ in range(regs.NUM_SEGS)
    ]


def random_config(rng, build, limits):
    cfg = Config(build)
    cfg.shared = random_shared(rng, limits)
    cfg.hdrm = random_hdrm(rng, limits)
    cfg.weight = rng.randrange(WEIGHT_CODES)
    for index in range(regs.NUM_GPROF):
        cfg.g_reserve[index] = random_reserve(rng, limits)
        cfg.g_alpha[index] = rng.randrange(1 << regs.ALPHA_W)
        cfg.g_lossless[index] = rng.getrandbits(1)
        cfg.g_limit[index] = random_limit(rng, limits)
        cfg.g_xon[index] = rng.randint(0, 128)
    for index in range(regs.NUM_QPROF):
        cfg.q_reserve[index] = random_reserve(rng, limits)
        cfg.q_alpha[index] = rng.randrange(1 << regs.ALPHA_W)
        cfg.q_ecn[index] = rng.getrandbits(1)
        cfg.q_ewma[index] = rng.getrandbits(1)
        cfg.q_curve[index] = rng.randrange(regs.NUM_CURVES)
    for curve in range(regs.NUM_CURVES):
        randomize_curve(rng, cfg, curve, limits)
    cfg.gsel = [rng.randrange(regs.NUM_GPROF) for _ in cfg.gsel]
    cfg.qsel = [rng.randrange(regs.NUM_QPROF) for _ in cfg.qsel]
    cfg.pfc_en = [rng.getrandbits(1) for _ in cfg.pfc_en]
    cfg.quanta = [rng.getrandbits(regs.QUANTA_W) for _ in cfg.quanta]
    cfg.refresh = [rng.choice((0, rng.randint(1, 300))) for _ in cfg.refresh]
    return cfg


# changes under traffic

MUTATIONS = (
    "shared_cut", "shared_set", "hdrm_cut", "hdrm_set", "alpha", "reserve_cut",
    "reserve_set", "limit", "lossless", "gsel", "qsel", "queue_flags", "weight",
    "pfc", "curve", "none",
)
MUTATION_WEIGHTS = (8, 5, 5, 3, 10, 6, 4, 4, 5, 4, 4, 2, 2, 1, 1, 2)


def mutate(rng, cfg, limits, live):
    """A new shadow set from cfg with one to three random changes.

    live holds the ingress shared use and the headroom pool use as the model
    sees them now, so that a cut lands below the current use.
    """
    new = cfg.copy()
    labels = []
    for _ in range(rng.randint(1, 3)):
        kind = rng.choices(MUTATIONS, MUTATION_WEIGHTS)[0]
        labels.append(kind)
        gprof = rng.randrange(regs.NUM_GPROF)
        qprof = rng.randrange(regs.NUM_QPROF)
        if kind == "shared_cut":
            new.shared = rng.randint(0, live["shared"]) if live["shared"] else rng.randint(0, 64)
        elif kind == "shared_set":
            new.shared = random_shared(rng, limits)
        elif kind == "hdrm_cut":
            new.hdrm = rng.randint(0, live["hdrm"]) if live["hdrm"] else rng.randint(0, 16)
        elif kind == "hdrm_set":
            new.hdrm = random_hdrm(rng, limits)
        elif kind == "alpha":
            for _ in range(rng.randint(1, 3)):
                new.g_alpha[rng.randrange(regs.NUM_GPROF)] = rng.randrange(1 << regs.ALPHA_W)
                new.q_alpha[rng.randrange(regs.NUM_QPROF)] = rng.randrange(1 << regs.ALPHA_W)
        elif kind == "reserve_cut":
            new.g_reserve[gprof] = rng.randint(0, new.g_reserve[gprof])
            new.q_reserve[qprof] = rng.randint(0, new.q_reserve[qprof])
        elif kind == "reserve_set":
            new.g_reserve[gprof] = random_reserve(rng, limits)
            new.q_reserve[qprof] = random_reserve(rng, limits)
        elif kind == "limit":
            new.g_limit[gprof] = random_limit(rng, limits)
        elif kind == "lossless":
            new.g_lossless[gprof] ^= 1
        elif kind == "gsel":
            for _ in range(rng.randint(1, 4)):
                new.gsel[rng.randrange(len(new.gsel))] = rng.randrange(regs.NUM_GPROF)
        elif kind == "qsel":
            for _ in range(rng.randint(1, 4)):
                new.qsel[rng.randrange(len(new.qsel))] = rng.randrange(regs.NUM_QPROF)
        elif kind == "queue_flags":
            new.q_ecn[qprof] = rng.getrandbits(1)
            new.q_ewma[qprof] = rng.getrandbits(1)
            new.q_curve[qprof] = rng.randrange(regs.NUM_CURVES)
        elif kind == "weight":
            new.weight = rng.randrange(WEIGHT_CODES)
        elif kind == "pfc":
            port = rng.randrange(len(new.pfc_en))
            new.pfc_en[port] ^= 1
            new.refresh[port] = rng.choice((0, rng.randint(1, 300)))
        elif kind == "curve":
            randomize_curve(rng, new, rng.randrange(regs.NUM_CURVES), limits)
    return new, labels
