import cocotb
import pytest

from tb import runner, scenarios
from tb.config import Config
from tb.regmap import D, RC, RO, WO

FULL = 0xFFFFFFFF


def reset_values(env):
    """Reset value of every register, as the specification lists them."""
    regs = env.regs
    values = Config(regs).registers()
    values[D["REG_ID"]] = D["ID_VALUE"]
    values[D["REG_BUILD"]] = ((env.ports << D["BUILD_PORTS_LSB"]) | (env.prios << D["BUILD_PRIOS_LSB"])
                              | (regs.cnt_w << D["BUILD_CNT_W_LSB"]) | ((env.cells // 256) << D["BUILD_CELLS_LSB"]))
    for address, _, _ in regs.all_registers():
        values.setdefault(address, 0)
    return values


def written_all_ones(env):
    """What reads back after writing all ones to each read-write register."""
    regs = env.regs
    count = regs.cnt_mask
    select = sum(7 << (D["SEL_FIELD_STRIDE"] * prio) for prio in range(env.prios))
    values = {
        D["REG_CTRL"]: 1 << D["CTRL_CG_FORCE_BIT"],
        D["REG_IRQ_ENABLE"]: (1 << D["IRQ_W"]) - 1,
        D["REG_SHARED_POOL_SIZE"]: count,
        D["REG_HDRM_POOL_SIZE"]: count,
        D["REG_EWMA_WEIGHT"]: 0xF,
    }
    for profile in range(D["NUM_GPROF"]):
        values[regs.gprof(profile, "RESERVE")] = count
        values[regs.gprof(profile, "CTRL")] = 0x7 | (1 << D["GPROF_LOSSLESS_BIT"])
        values[regs.gprof(profile, "HDRM_LIMIT")] = count
        values[regs.gprof(profile, "XON_OFFSET")] = count
    for profile in range(D["NUM_QPROF"]):
        values[regs.qprof(profile, "RESERVE")] = count
        values[regs.qprof(profile, "CTRL")] = 0x7 | (1 << D["QPROF_ECN_EN_BIT"]) | (1 << D["QPROF_EWMA_EN_BIT"]) \
            | (3 << D["QPROF_CURVE_LSB"])
    for curve in range(D["NUM_CURVES"]):
        for k in range(D["NUM_SEGS"] + 1):
            values[regs.curve_k(curve, k)] = count
        for i in range(D["NUM_SEGS"]):
            values[regs.curve_p(curve, i)] = 0xFFFF
            values[regs.curve_slope(curve, i)] = 0x3F | (0x3F << D["SLOPE_TERM1_LSB"])
    for port in range(env.ports):
        values[regs.gsel(port)] = select
        values[regs.qsel(port)] = select
        values[regs.pfc(port, "CTRL")] = 1
        values[regs.pfc(port, "QUANTA")] = 0xFFFF
        values[regs.pfc(port, "REFRESH")] = 0xFFFF
    return values


def unlisted(env):
    """Addresses that hold no register in any build."""
    regs = env.regs
    rows = [0x0024, 0x003C, 0x004C, 0x00FC, 0x0180, 0x01FC, 0x0280, 0x02FC, 0x0600, 0x0FFC, 0x184C,
            0x1850, 0x1FFC, 0x2800, 0x3000, 0x8000, 0xFFFC, 0x0440, 0x04FC]
    for curve in range(D["NUM_CURVES"]):
        rows.append(regs.curve_slope(curve, D["NUM_SEGS"] - 1) + 4)
        rows.append(regs.curve_k(curve, 0) + D["CURVE_STRIDE"] - 4)
    for port in range(8):
        rows.append(regs.pfc(port, "REFRESH") + 4)
    return rows


async def register_map(env):
    """Reset values, field widths, byte strobes, error answers, W1C and read-to-clear."""
    regs = env.regs
    defaults = reset_values(env)

    # reset values
    for address, name, kind in regs.all_registers():
        txn = await env.read(address)
        env.check(txn.pslverr == 0, "%s (%#06x) read answered pslverr" % (name, address))
        if kind == WO:
            env.check(txn.data == 0, "%s (%#06x) reads %#x, write-only registers read 0" % (name, address, txn.data))
        elif kind != RC:
            env.check(txn.data == defaults[address],
                      "%s (%#06x) resets to %#x, expected %#x" % (name, address, txn.data, defaults[address]))

    # every field of every read-write register, written all ones
    ones = written_all_ones(env)
    for address, value in ones.items():
        await env.write(address, FULL)
        txn = await env.read(address)
        env.check(txn.data == value, "%#06x written all ones reads %#x, expected %#x" % (address, txn.data, value))
        await env.write(address, defaults[address])

    # byte strobes
    address = D["REG_SHARED_POOL_SIZE"]
    start = defaults[address]
    for strobe in range(16):
        await env.write(address, start)
        await env.write(address, 0x5A5A5A5A, strobe)
        mask = sum(0xFF << (8 * lane) for lane in range(4) if strobe >> lane & 1)
        want = ((start & ~mask) | (0x5A5A5A5A & mask)) & regs.cnt_mask
        txn = await env.read(address)
        env.check(txn.data == want, "SHARED_POOL_SIZE strobe %#x reads %#x, expected %#x" % (strobe, txn.data, want))
    await env.write(address, start)
    address = regs.gsel(0)
    select = ones[address]
    await env.write(address, FULL, 0b0101)
    txn = await env.read(address)
    env.check(txn.data == select & 0x00FF00FF, "GSEL0 strobe 0101 reads %#x" % txn.data)
    await env.write(address, 0)

    # error answers: unlisted addresses, entries outside the build, misaligned, read-only
    before = {}
    for address, _, kind in regs.all_registers():
        if kind != RC:
            before[address] = (await env.read(address)).data
    errors = unlisted(env) + regs.out_of_build()
    errors += [address + offset for address in (D["REG_SHARED_POOL_SIZE"], D["REG_ID"], regs.gcnt(0, 0, "STATE"))
               for offset in (1, 2, 3)]
    for address in errors:
        txn = await env.read(address)
        env.check(txn.pslverr == 1, "read of %#06x did not answer pslverr" % address)
        txn = await env.write(address, FULL)
        env.check(txn.pslverr == 1, "write of %#06x did not answer pslverr" % address)
    for address, name, kind in regs.all_registers():
        if kind == RO:
            txn = await env.write(address, FULL)
            env.check(txn.pslverr == 1, "write of read-only %s (%#06x) did not answer pslverr" % (name, address))
    for address, value in before.items():
        txn = await env.read(address)
        env.check(txn.data == value, "%#06x changed from %#x to %#x after error accesses" % (address, value, txn.data))

    # interrupt status is write-one-to-clear, error counters clear on read
    malformed = [await env.send(0, 0, 0, 0, 0) for _ in range(3)]
    for ticket in malformed:
        scenarios.expect_outcome(env, ticket, D["RSN_MALFORMED"], label="length 0")
    await env.cycles(16)
    bit = 1 << D["IRQ_MALFORMED_BIT"]
    status = D["REG_IRQ_STATUS"]
    txn = await env.read(status)
    env.check(txn.data == bit, "IRQ_STATUS reads %#x after malformed requests" % txn.data)
    await env.write(status, 0)
    env.check((await env.read(status)).data == bit, "IRQ_STATUS changed by writing 0")
    await env.write(status, bit ^ ((1 << D["IRQ_W"]) - 1))
    env.check((await env.read(status)).data == bit, "IRQ_STATUS changed by writing 1 to other bits")
    await env.write(D["REG_IRQ_ENABLE"], bit)
    await env.cycles(1)
    env.check(int(env.dut.irq.value) == 1, "irq low with MALFORMED set and enabled")
    await env.write(status, bit)
    env.check((await env.read(status)).data == 0, "IRQ_STATUS not cleared by writing 1")
    env.check(int(env.dut.irq.value) == 0, "irq high after IRQ_STATUS was cleared")
    count = D["REG_MALFORMED_COUNT"]
    env.check((await env.read(count)).data == 3, "MALFORMED_COUNT does not read 3")
    env.check((await env.read(count)).data == 0, "MALFORMED_COUNT does not read 0 after a read")

    # commit copies the shadow set, and reads return the shadow set
    shadow = D["REG_SHARED_POOL_SIZE"]
    await env.write(shadow, 0)
    env.check((await env.read(shadow)).data == 0, "SHARED_POOL_SIZE shadow does not read back 0")
    kept = await env.send(0, 0, 0, 0, 1)
    scenarios.expect_outcome(env, kept, D["RSN_ADMIT"], label="shadow write without commit")
    await env.write(D["REG_COMMIT"], 0)
    still = await env.send(0, 0, 0, 0, 1)
    scenarios.expect_outcome(env, still, D["RSN_ADMIT"], label="COMMIT written with bit 0 clear")
    await env.write(D["REG_COMMIT"], 1 << D["COMMIT_BIT"])
    dropped = await env.send(0, 0, 0, 0, 1)
    scenarios.expect_outcome(env, dropped, D["RSN_DROP_THRESH"], label="shared pool committed to 0")
    env.written[shadow] = 0
    await scenarios.release_all(env, [kept, still])
    await scenarios.check_empty(env)
    await scenarios.quiesce(env)


@cocotb.test()
async def apb_map(dut):
    await scenarios.run(dut, register_map)


@pytest.mark.parametrize("build, seed", [("default", 601), ("min", 602)])
def test_apb_map(build, seed):
    runner.run(build, "test_top_apb", "apb_map", seed)
