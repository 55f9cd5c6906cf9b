import random

import cocotb
import pytest

import sched_runner
from sched_env import (
    BUILD, ERR_ENABLE, ERR_STATUS, ID, NODE_CFG, NODE_DEFICIT, NODE_QUANTUM, OUTSTANDING, OVERHEAD, PAUSE_CLEAR,
    PAUSE_INCR, QUANTUM_MAX, QUANTUM_MIN, QUEUE_BURST, QUEUE_CFG, QUEUE_COUNT, QUEUE_DEFICIT, QUEUE_PAUSE,
    QUEUE_QUANTUM, QUEUE_RATE, QUEUE_SHAPE, QUEUE_TOKENS, QUEUE_TOKENS_FRAC, CTRL, SchedEnv, node_reg, port_reg,
    queue_reg)

CYCLES = 20000
SEGMENT = 400
FULL_RATE = 0x258000


def packet_length(port, queue, rng):
    roll = rng.random()
    if roll < 0.4:
        return 64
    if roll < 0.7:
        return rng.randint(64, 1518)
    if roll < 0.85:
        return rng.choice((9000, 16383, 1, 8192))
    return rng.randint(1, 16383)


def quantum(rng):
    return rng.choice((QUANTUM_MIN, QUANTUM_MIN + 1, 16384, 20000, 50000, QUANTUM_MAX, rng.randint(QUANTUM_MIN, 200000)))


async def configure_port(env, rng, port):
    """Nodes and queues of one disabled port: a mix of strict and DWRR members, some queues shaped."""
    for node in range(4):
        await env.set_node(port, node, strict=rng.random() < 0.25, quantum=quantum(rng))
    for queue in range(env.prios):
        shaped = rng.random() < 0.3
        await env.set_queue(port, queue, strict=rng.random() < 0.2, node=rng.randrange(4), quantum=quantum(rng),
                            shape=int(shaped), rate=rng.choice((FULL_RATE // 4, FULL_RATE, rng.randint(1, 0xFFFFFF))),
                            burst=rng.choice((0, 1600, 20000, rng.randint(0, (1 << 20) - 1))))
    await env.write(port_reg(port, OVERHEAD), rng.choice((0, 20, 24, 255)))
    await env.write(port_reg(port, PAUSE_INCR), rng.choice((0x9600, 0xFFFF, 0x1000, rng.randint(1, 0xFFFF))))


async def configure(env, rng):
    await env.write(ERR_ENABLE, rng.randrange(16))
    for port in range(env.ports):
        await configure_port(env, rng, port)
        # timers come out of reset at 0xFFFF
        await env.write(port_reg(port, PAUSE_CLEAR), 0xFF)
        await env.enable_port(port)


def top_up(env, rng, depth):
    """Keep some packets waiting in random queues of every port."""
    for port in range(env.ports):
        for _ in range(rng.randint(depth, 4 * depth) * 8 // env.ports):
            env.notify(port, rng.randrange(env.prios), count=rng.randint(1, 3))


def random_frame(env, rng, port, short=True, at=None):
    classes = rng.randrange(256)
    times = [rng.choice((0, rng.randint(1, 64 if short else 600))) for _ in range(8)]
    env.send_pfc(port, classes, times, at)


async def status_sweep(env, rng, reads=12):
    """Reads of every kind, each compared with the model by the environment."""
    port = rng.randrange(env.ports)
    queue = rng.randrange(env.prios)
    addresses = [ERR_STATUS, ERR_ENABLE, ID, BUILD, port_reg(port, OUTSTANDING), port_reg(port, CTRL),
                 port_reg(port, PAUSE_INCR), port_reg(port, OVERHEAD), port_reg(port, PAUSE_CLEAR),
                 node_reg(port, rng.randrange(4), NODE_DEFICIT), node_reg(port, rng.randrange(4), NODE_CFG),
                 node_reg(port, rng.randrange(4), NODE_QUANTUM)]
    for offset in (QUEUE_CFG, QUEUE_QUANTUM, QUEUE_SHAPE, QUEUE_RATE, QUEUE_BURST, QUEUE_COUNT, QUEUE_DEFICIT,
                   QUEUE_TOKENS, QUEUE_TOKENS_FRAC, QUEUE_PAUSE):
        addresses.append(queue_reg(port, queue, offset))
    rng.shuffle(addresses)
    for address in addresses[:reads]:
        await env.read(address)


async def change_under_traffic(env, rng):
    """Registers that may change while the port runs."""
    port = rng.randrange(env.ports)
    queue = rng.randrange(env.prios)
    choice = rng.randrange(7)
    if choice == 0:
        await env.set_queue(port, queue, quantum=quantum(rng))
    elif choice == 1:
        await env.set_node(port, rng.randrange(4), quantum=quantum(rng))
    elif choice == 2:
        await env.set_queue(port, queue, rate=rng.choice((FULL_RATE, rng.randint(0, 0xFFFFFF))))
    elif choice == 3:
        await env.set_queue(port, queue, burst=rng.choice((0, 1518, rng.randint(0, (1 << 20) - 1))))
    elif choice == 4:
        await env.write(port_reg(port, OVERHEAD), rng.randrange(256))
    elif choice == 5:
        await env.write(port_reg(port, PAUSE_INCR), rng.randint(0, 0xFFFF))
    else:
        await env.set_queue(port, queue, shape=rng.randrange(2))


async def reshape_port(env, rng, port):
    """Node and strict flags change only with the port disabled."""
    await env.enable_port(port, False)
    await env.run(rng.randint(0, 40))
    for _ in range(rng.randint(1, 4)):
        if rng.random() < 0.5:
            await env.set_node(port, rng.randrange(4), strict=rng.random() < 0.3)
        else:
            await env.set_queue(port, rng.randrange(env.prios), strict=rng.random() < 0.25, node=rng.randrange(4))
    await env.run(rng.randint(0, 40))
    await env.enable_port(port)


async def locked_write(env, rng):
    """A locked register written while its port is enabled answers pslverr."""
    port = rng.randrange(env.ports)
    enabled, _ = await env.read(port_reg(port, CTRL))
    if not enabled & 1:
        return
    if rng.random() < 0.5:
        address = queue_reg(port, rng.randrange(env.prios), QUEUE_CFG)
    else:
        address = node_reg(port, rng.randrange(4), NODE_CFG)
    pslverr = await env.write(address, rng.randrange(0x40))
    env.expect(pslverr == 1, "locked write %#06x with port %d enabled answered pslverr %d" % (address, port, pslverr))


def set_backpressure(env, rng):
    for port in range(env.ports):
        roll = rng.random()
        env.pace[port] = None
        if roll < 0.4:
            env.take_prob[port] = 1.0
        elif roll < 0.85:
            env.take_prob[port] = rng.choice((0.1, 0.3, 0.5, 0.8, rng.random()))
        else:
            env.take_prob[port] = 1.0
            env.pace[port] = rng.choice((37.5, 12.5, 100.0))
        env.latency[port] = rng.choice(((1, 64), (1, 1), (1, 4), (60, 64), (64, 64), (20, 40)))


async def segment(env, rng):
    top_up(env, rng, 10)
    env.notice_rate = rng.choice((1.0, 0.5, 0.2))
    if rng.random() < 0.3:
        set_backpressure(env, rng)

    for port in range(env.ports):
        if rng.random() < 0.15:
            random_frame(env, rng, port, short=rng.random() < 0.7)
    if rng.random() < 0.1:
        # a storm, one frame every few cycles on one port
        port = rng.randrange(env.ports)
        at = env.cycle
        for _ in range(rng.randint(20, 60)):
            at += rng.randint(1, 4)
            random_frame(env, rng, port, at=at)
    if rng.random() < 0.2:
        port = rng.randrange(env.ports)
        env.send_pfc(port, rng.randrange(256), 0)

    action = rng.randrange(10)
    if action == 0:
        await env.write(port_reg(rng.randrange(env.ports), PAUSE_CLEAR), rng.randrange(256), strb=rng.choice((1, 0xF)))
    elif action in (1, 2, 3):
        await change_under_traffic(env, rng)
    elif action == 4:
        await reshape_port(env, rng, rng.randrange(env.ports))
    elif action == 5:
        await locked_write(env, rng)
    elif action == 6:
        port = rng.randrange(env.ports)
        await env.enable_port(port, False)
        await env.run(rng.randint(10, 150))
        await env.enable_port(port)
    elif action == 7:
        status, _ = await env.read(ERR_STATUS)
        if status:
            await env.write(ERR_STATUS, status & rng.randrange(16))
        await env.write(ERR_ENABLE, rng.randrange(16))
    await status_sweep(env, rng, rng.randint(2, 8))


async def reset_under_traffic(env, rng):
    """Reset with traffic, frames and reads in flight, then an access and a notice as the readies rise."""
    port = rng.randrange(env.ports)
    queue = rng.randrange(env.prios)
    accesses = []

    def first():
        env.notice_rate = 1.0
        env.notify(port, queue, count=3)
        accesses.append(env.submit(False, queue_reg(port, queue, QUEUE_PAUSE)))

    await env.run(rng.randint(0, 3))
    await env.reset(rng.randint(1, 5), first=first)
    await env.until(lambda: accesses and accesses[0].done, 40, "the read issued as the readies rose")
    after = [cycle for cycle, _, _ in env.notices_sent if cycle > env.live_cycle]
    env.expect(after and after[0] == env.live_cycle + 1,
               "notice offered as the readies rose in cycle %d was taken at edge %s" % (env.live_cycle, after[:1]))
    env.expect(accesses[0].start == env.live_cycle and accesses[0].pslverr == 0,
               "read offered as the readies rose started in cycle %s, readies rose in cycle %s"
               % (accesses[0].start, env.live_cycle))
    await configure(env, rng)


async def drain(env):
    """Lets the backlog go out and every report come back, then reads every count."""
    env.notices.clear()
    for port in range(env.ports):
        env.take_prob[port] = 1.0
        env.pace[port] = None
        env.frames[port].clear()
        await env.write(port_reg(port, PAUSE_CLEAR), 0xFF)
    await env.run(600)
    for port in range(env.ports):
        for queue in range(env.prios):
            await env.read(queue_reg(port, queue, QUEUE_COUNT))
        await env.read(port_reg(port, OUTSTANDING))


async def random_traffic(env, rng):
    env.length = packet_length
    await configure(env, rng)
    set_backpressure(env, rng)
    reset_at = CYCLES // 2 + rng.randint(-2000, 2000)
    reset_done = False
    start = env.cycle
    while env.cycle - start < CYCLES:
        await segment(env, rng)
        await env.run(rng.randint(SEGMENT // 2, SEGMENT))
        if not reset_done and env.cycle - start >= reset_at:
            reset_done = True
            await reset_under_traffic(env, rng)

    await drain(env)

    taken = sum(len(records) for records in env.taken)
    env.log.info("%d grants taken, %d notices, %d frames over %d cycles", taken, len(env.notices_sent),
                 sum(len(frames) for frames in env.pfc_sent), env.cycle)
    env.expect(reset_done, "the reset under traffic did not run")
    env.expect(taken > 1000, "only %d grants taken" % taken)
    env.expect(env.reads_compared > 0, "no register read was compared with the model")


@cocotb.test()
async def random_sched(dut):
    env = SchedEnv(dut)
    rng = random.Random(env.seed * 7919 + 1)
    await env.start()
    await random_traffic(env, rng)
    env.finish()


@pytest.mark.parametrize("build, seed", [("default", 5101), ("min", 5102), ("max", 5103)])
def test_random(build, seed):
    sched_runner.run(build, "test_sched_random", "random_sched", seed)
