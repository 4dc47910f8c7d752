import cocotb
from cocotb.triggers import FallingEdge

from edac_code import CODE_BITS, CODE_MASK, DATA_BITS
from edac_env import EdacEnv
from edac_model import CTRL, CTRL_WB_EN, PARITY_ERRORS, Request, strobe_mask

# FLOPS OF HELD WRITE DATA
# The input register keeps the encoded write data of its two entries side by side, and the
# issue stage keeps the code of the access in decode.
INPUT_CODES = "input_code_q"
DECODE_CODE = "held_code_q"
ENTRIES = 2


def issue_flop(env, name, width):
    scope = env.dut.u_edac.u_issue
    try:
        handle = getattr(scope, name)
    except AttributeError:
        raise AssertionError(f"no {name} in {scope._path}, so held write data cannot be upset") from None
    if len(handle) != width:
        raise AssertionError(f"{handle._path} has {len(handle)} bits, expected {width}")
    return handle


def read_flop(handle):
    text = str(handle.value)
    return int(text, 2)


def bit_mask(*bits):
    mask = 0
    for bit in bits:
        mask |= 1 << bit
    return mask


def flip_entries(env, flips):
    """Invert the bits of each (code, mask) in the input register entry holding that code. Every
    flip goes in one write, because a second deposit in the same phase would undo the first."""
    handle = issue_flop(env, INPUT_CODES, ENTRIES * CODE_BITS)
    value = read_flop(handle)
    flipped = value
    for code, mask in flips:
        found = [entry for entry in range(ENTRIES) if value >> entry * CODE_BITS & CODE_MASK == code]
        if len(found) != 1:
            raise AssertionError(f"edge {env.edge}: {handle._path} = {value:#x} holds code {code:#012x} "
                                 f"in {len(found)} entries")
        flipped ^= mask << found[0] * CODE_BITS
        env.log.info("edge %d: held code %#012x in input entry %d flipped by %#x", env.edge, code, found[0], mask)
    handle.value = flipped


BEFORE = {}  # id of a HostItem: (data, flips) of its word before the write was taken


def remember(env, item):
    word = env.model.word(item.request.addr)
    BEFORE[id(item)] = (word.data, word.flips)


def tell_model(env, item, mask):
    """Expectation of a write whose held code took the flips of `mask`: a full write stores them,
    a partial write corrects one flip and fails on two, counted as parity errors only."""
    model = env.model
    request = item.request
    flips = bin(mask).count("1")
    if request.kind == "write":
        model.flip(request.addr, mask)
        return
    model.parity_error()
    if flips == 2:
        word = model.word(request.addr)
        word.data, word.flips = BEFORE[id(item)]
        expect = item.expect
        expect.error = 1
        expect.corrected = 0
        expect.events = []


async def stall_then_hold(env, requests, fillers):
    """Fill the response buffer with reads while the host takes nothing, so that `requests`
    wait in the input register. Returns their items once taken."""
    env.backpressure(rsp_ready=0.0)
    for addr in fillers:
        env.send(Request(False, addr))
    items = []
    for request in requests:
        item = env.send(request)
        remember(env, item)
        items.append(item)
    await env.until(lambda: all(item.expect is not None for item in items), limit=200)
    await env.cycles(3)
    await FallingEdge(env.dut.clk)
    return items


async def read_back(env, addresses):
    for addr in addresses:
        env.send(Request(False, addr))
    await env.drain()


@cocotb.test()
async def test_held_input_register(dut):
    """Single and double flips of the held code of a full and of a partial write while both wait
    in the input register: the full write stores the flips, which a later read corrects or
    reports, and the partial write corrects one flip before its merge and fails on two."""
    env = EdacEnv(dut, seed=701, watchdog=60_000)
    await env.start()
    await env.write(CTRL, CTRL_WB_EN)
    config = env.config
    rng = env.rng
    base = config.words // 2
    for flips, label in ((1, "single"), (2, "double")):
        full_addr, partial_addr = base, base + 1
        base += 8
        env.send(Request(True, partial_addr, rng.getrandbits(32)))
        await env.drain()
        full = Request(True, full_addr, 0x1234_5600 | flips)
        partial = Request(True, partial_addr, 0x5A5A_5A5A ^ flips, 0b0001)
        items = await stall_then_hold(env, [full, partial], [base + 2 * k for k in range(4)])
        mask = bit_mask(*rng.sample(range(8), flips))
        flip_entries(env, [(env.model.encode(item.request.wdata), mask) for item in items])
        for item in items:
            tell_model(env, item, mask)
        env.backpressure(rsp_ready=1.0)
        await env.drain()
        await read_back(env, [full_addr, partial_addr])
        env.log.info("%s flips in held codes: responses %s", label, [str(item.expect) for item in items])
    await env.finish()
    env.check_memory([config.words // 2 + k for k in range(16)])


@cocotb.test()
async def test_held_partial_in_decode(dut):
    """A flip of the held code of a partial write in its decode cycle, the review case: strobe 0001
    and byte 0x5A with a data bit of the strobed byte flipped. One flip is corrected and the word
    holds 0x5A, counted in PARITY_ERRORS; two flips fail the write and leave the word as it was."""
    env = EdacEnv(dut, seed=702, watchdog=60_000)
    await env.start()
    await env.write(CTRL, CTRL_WB_EN)
    config = env.config
    handle = issue_flop(env, DECODE_CODE, CODE_BITS)
    for flips, addr in ((1, 40), (2, 42), (1, 45)):
        env.send(Request(True, addr, 0x1122_3300))
        await env.drain()
        wdata = 0x0BAD_F05A | flips << 20 | addr << 24
        code = env.model.encode(wdata)
        item = env.send(Request(True, addr, wdata, 0b0001))
        remember(env, item)
        state = {"done": False}
        mask = bit_mask(*range(1, 1 + flips))

        def watch(edge, item=item, code=code, mask=mask, state=state):
            if state["done"] or item.expect is None:
                return
            if read_flop(handle) == code:
                handle.value = code ^ mask
                tell_model(env, item, mask)
                state["done"] = True
                env.log.info("edge %d: held code of the partial write in decode flipped by %#x", edge, mask)

        env.watchers.append(watch)
        await env.drain()
        env.watchers.remove(watch)
        assert state["done"], f"the partial write to {addr:#06x} never showed its held code in decode"
        await read_back(env, [addr])
        want = 0x1122_33_5A if flips == 1 else 0x1122_3300
        assert env.model.word(addr).data == want, f"model holds {env.model.word(addr).data:#010x}"
    parity = await env.read(PARITY_ERRORS)
    assert parity == 3, f"PARITY_ERRORS {parity}, three held codes failed their check"
    await env.finish()
    env.check_memory([40, 42, 45])


@cocotb.test()
async def test_held_under_traffic(dut):
    """Random single flips of held codes of waiting writes, full and partial, with reads of the
    same words behind them."""
    env = EdacEnv(dut, seed=703, watchdog=120_000)
    await env.start()
    await env.write(CTRL, CTRL_WB_EN)
    rng = env.rng
    config = env.config
    touched = []
    for round_index in range(12):
        addr = rng.randrange(config.words - 8)
        strb = rng.choice([0xF, 0x1, 0x6, 0xC, 0x0])
        wdata = rng.getrandbits(32)
        write = Request(True, addr, wdata, strb)
        fillers = [(addr + 2 + k) % config.words for k in range(4)]
        items = await stall_then_hold(env, [write, Request(False, addr)], fillers)
        code = env.model.encode(wdata)
        bit = rng.randrange(CODE_BITS) if strb == 0xF else rng.choice(
            [bit for bit in range(DATA_BITS) if strobe_mask(strb) >> bit & 1] or [DATA_BITS])
        flip_entries(env, [(code, 1 << bit)])
        tell_model(env, items[0], 1 << bit)
        if strb == 0xF:
            data, _ = env.model.state(addr)
            items[1].expect.rdata = data
            items[1].expect.corrected = 1
            items[1].expect.events = [("corrected", addr)]
        env.backpressure(rsp_ready=1.0)
        await env.drain()
        touched.append(addr)
        env.log.info("round %d: %s with bit %d of its held code flipped", round_index, write, bit)
    await env.finish()
    env.check_memory(touched)
