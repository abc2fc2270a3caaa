"""Register port: reset values, access types, protection and resets."""

import cocotb
from cocotb.triggers import RisingEdge

import kltb
from kltb import check
from klmodel import formats

GLOBAL_RESET = {
    kltb.ID: kltb.ID_VALUE,
    kltb.CTRL: 0,
    kltb.STATUS: kltb.STATUS_IDLE | kltb.STATUS_QUIET,
    kltb.IRQ_STATUS: 0,
    kltb.IRQ_ENABLE: 0,
    kltb.PROFILE_STATUS: 0,
    kltb.CN_ACTIVE: 0,
    kltb.VN_ACTIVE: 0,
    kltb.SYN_ACTIVE: 0,
    kltb.TABLE_LOADS: 0,
    kltb.COUNTER_CLEAR: 0,
}
RING_OFFSETS = range(0, 0x30, 4)
UNMAPPED = [0x034, 0x040, 0x0FC, 0x130, 0x13C, 0x200, 0x404, 0xFFC]

# defined bits of the read-write registers
RING_RW = {
    kltb.DESC_BASE: 0xFFFFFFF0,
    kltb.DESC_SIZE: 0xFFFF,
    kltb.DESC_PROD: 0xFFFF,
    kltb.DESC_CONS: 0xFFFF,
    kltb.CPL_BASE: 0xFFFFFFF0,
    kltb.CPL_SIZE: 0xFFFF,
    kltb.CPL_PROD: 0xFFFF,
    kltb.CPL_CONS: 0xFFFF,
}
RING_RO = [kltb.RING_STATUS, kltb.DROP_COUNT, kltb.DROP_COOKIE]


def build_value(env):
    return env.edges | env.lanes << 16 | env.msg_w << 24 | 1 << 28


async def check_reset_values(env, where):
    """Every register at its reset value; all mismatches are listed at once."""
    wanted = dict(GLOBAL_RESET)
    wanted[kltb.BUILD] = build_value(env)
    wanted[kltb.BUILD_GF] = env.gf_m_max
    for ring in range(4):
        for offset in RING_OFFSETS:
            wanted[kltb.ring_register(ring, offset)] = 0
    wrong = []
    for address, value in sorted(wanted.items()):
        try:
            seen = await env.read(address)
        except kltb.TestFailure as failure:
            env.unknown_reads.clear()
            wrong.append(str(failure))
            continue
        if seen != value:
            wrong.append(f"0x{address:03x} reads 0x{seen:08x}, reset 0x{value:08x}")
    if str(env.dut.irq.value) != "0":
        wrong.append(f"irq is {env.dut.irq.value}")
    check(not wrong, f"{where}: " + "; ".join(wrong))


@cocotb.test()
async def reset_values(dut):
    env = await kltb.start(dut, "reset_values", delays=0.3)

    async def body():
        await check_reset_values(env, "after reset")
        for address in UNMAPPED:
            await env.write(address, 0xFFFFFFFF)
            seen = await env.read(address)
            check(seen == 0, f"unmapped 0x{address:03x} reads 0x{seen:08x}")
        await check_reset_values(env, "after writes to unmapped addresses")

    await env.run(body(), 20000)


@cocotb.test()
async def access_types(dut):
    env = await kltb.start(dut, "access_types", delays=0.3)
    rng = env.rng

    async def body():
        # read-only registers ignore writes
        for address in (kltb.ID, kltb.BUILD, kltb.PROFILE_STATUS, kltb.CN_ACTIVE,
                        kltb.VN_ACTIVE, kltb.SYN_ACTIVE, kltb.TABLE_LOADS):
            before = await env.read(address)
            await env.write(address, before ^ 0xFFFFFFFF)
            after = await env.read(address)
            check(after == before, f"RO 0x{address:03x} changed to 0x{after:08x}")
        await env.write(kltb.COUNTER_CLEAR, 1)
        check(await env.read(kltb.COUNTER_CLEAR) == 0, "COUNTER_CLEAR is write-only and reads 0")

        # read-write registers
        value = int(rng.integers(1 << 32))
        await env.write(kltb.IRQ_ENABLE, value)
        seen = await env.read(kltb.IRQ_ENABLE)
        check(seen & 0x1FF == value & 0x1FF, f"IRQ_ENABLE 0x{seen:x} after writing 0x{value:x}")
        await env.write(kltb.IRQ_ENABLE, 0)
        await env.write(kltb.CTRL, 1)
        check(await env.read(kltb.CTRL) & 1 == 1, "CTRL.HALT set")
        await env.cycles(20)
        irq_status = await env.read(kltb.IRQ_STATUS)
        check(irq_status == 0x100, f"IRQ_STATUS 0x{irq_status:x} with HALT set on an idle block, "
                                   f"expected the idle bit 0x100")
        await env.write(kltb.CTRL, 0)
        check(await env.read(kltb.CTRL) & 1 == 0, "CTRL.HALT clear")
        await env.write(kltb.IRQ_STATUS, 0x100)
        check(await env.read(kltb.IRQ_STATUS) == 0, "idle bit not cleared by W1C")
        for ring in range(4):
            for offset, mask in RING_RW.items():
                value = int(rng.integers(1 << 32))
                await env.write(kltb.ring_register(ring, offset), value)
                seen = await env.read(kltb.ring_register(ring, offset))
                check(seen & mask == value & mask,
                      f"ring {ring} 0x{offset:02x} reads 0x{seen:08x} after 0x{value:08x}")
            for offset in RING_RO:
                await env.write(kltb.ring_register(ring, offset), 0xFFFFFFFF)
                seen = await env.read(kltb.ring_register(ring, offset))
                check(seen == 0, f"ring {ring} RO 0x{offset:02x} reads 0x{seen:08x}")

        # partial strobes
        await env.write(kltb.IRQ_ENABLE, 0x0FF)
        await env.write_bytes(kltb.IRQ_ENABLE + 1, b"\x01")
        seen = await env.read(kltb.IRQ_ENABLE)
        check(seen & 0x1FF == 0x1FF, f"byte 1 write of IRQ_ENABLE gives 0x{seen:x}, expected 0x1ff")
        await env.write_bytes(kltb.IRQ_ENABLE, b"\x00")
        seen = await env.read(kltb.IRQ_ENABLE)
        check(seen & 0x1FF == 0x100, f"byte 0 write of IRQ_ENABLE gives 0x{seen:x}, expected 0x100")
        base = kltb.ring_register(2, kltb.DESC_BASE)
        await env.write(base, 0x12345670)
        await env.write_bytes(base + 2, b"\xAB")
        seen = await env.read(base)
        check(seen & 0xFFFFFFF0 == 0x12AB5670, f"byte 2 write of DESC_BASE gives 0x{seen:08x}")
        await env.write(kltb.IRQ_ENABLE, 0)

        # W1C on IRQ_STATUS, with a ring halted by a bad SIZE
        for ring in range(4):
            await env.write(kltb.ring_register(ring, kltb.RING_CTRL), 0)
        ring = int(rng.integers(4))
        bad_size = [0, 1, 4097, 0xFFFF][int(rng.integers(4))]
        await env.write(kltb.ring_register(ring, kltb.DESC_SIZE), bad_size)
        await env.write(kltb.ring_register(ring, kltb.CPL_SIZE), 16)
        await env.write(kltb.ring_register(ring, kltb.RING_CTRL), kltb.RING_ENABLE)
        await env.cycles(20)
        status = await env.read(kltb.ring_register(ring, kltb.RING_STATUS))
        check(status & 1 and status >> 8 & 0xFF == formats.DESC_INVALID,
              f"ring {ring} with DESC_SIZE {bad_size}: RING_STATUS 0x{status:08x}, expected HALTED "
              f"with cause DESC_INVALID")
        control = await env.read(kltb.ring_register(ring, kltb.RING_CTRL))
        check(control & 1 == 0, "ENABLE cleared by the halt")
        irq_status = await env.read(kltb.IRQ_STATUS)
        check(irq_status == 1 << (4 + ring), f"IRQ_STATUS 0x{irq_status:x}, expected ring error bit")
        check(int(dut.irq.value) == 0, "irq high with IRQ_ENABLE 0")
        await env.write(kltb.IRQ_ENABLE, 1 << (4 + ring))
        await env.cycles(2)
        check(int(dut.irq.value) == 1, "irq low with an enabled status bit")
        await env.write(kltb.IRQ_STATUS, 0)
        check(await env.read(kltb.IRQ_STATUS) == irq_status, "writing 0 to a W1C bit cleared it")
        await env.write(kltb.IRQ_STATUS, ~(1 << (4 + ring)) & 0x1FF)
        check(await env.read(kltb.IRQ_STATUS) == irq_status, "writing 1 to other bits cleared it")
        await env.write(kltb.IRQ_STATUS, 1 << (4 + ring))
        check(await env.read(kltb.IRQ_STATUS) == 0, "W1C did not clear the bit")
        await env.cycles(2)
        check(int(dut.irq.value) == 0, "irq high after the status bit was cleared")

        # a good SIZE and ENABLE clear the halt
        await env.write(kltb.ring_register(ring, kltb.DESC_SIZE), 8)
        await env.write(kltb.ring_register(ring, kltb.RING_CTRL), kltb.RING_ENABLE)
        await env.cycles(20)
        status = await env.read(kltb.ring_register(ring, kltb.RING_STATUS))
        check(status & 0xFFFF == 0, f"RING_STATUS 0x{status:08x} after enabling with a good SIZE")

        # ABORT is write-one-to-set and clears itself and ENABLE on an empty ring
        await env.write(kltb.ring_register(ring, kltb.RING_CTRL), kltb.RING_ENABLE | kltb.RING_ABORT)
        await env.cycles(50)
        control = await env.read(kltb.ring_register(ring, kltb.RING_CTRL))
        check(control & 3 == 0, f"RING_CTRL 0x{control:x} after an abort of an empty ring")
        await env.write(kltb.IRQ_ENABLE, 0)

    await env.run(body(), 60000)


@cocotb.test()
async def protected_ring_registers(dut):
    env = await kltb.start(dut, "protected_ring_registers", delays=0.2)

    async def body():
        ring = env.ring(1, size=8, cpl_size=8)
        await ring.program()
        protected = {
            kltb.DESC_BASE: ring.desc_base,
            kltb.DESC_SIZE: ring.size,
            kltb.DESC_CONS: 0,
            kltb.CPL_BASE: ring.cpl_base,
            kltb.CPL_SIZE: ring.cpl_size,
            kltb.CPL_PROD: 0,
        }

        async def expect_protected(where):
            for offset, value in protected.items():
                await env.write(ring.reg(offset), value ^ 0x5550)
                seen = await env.read(ring.reg(offset))
                check(seen & 0xFFFFFFF0 == value & 0xFFFFFFF0 and seen & 0xF == value & 0xF,
                      f"{where}: protected ring register 0x{offset:02x} changed to 0x{seen:08x}")

        await expect_protected("ring enabled and empty")

        # DESC_PROD and CPL_CONS stay writable
        await env.write(ring.reg(kltb.CPL_CONS), 0)
        check(await env.read(ring.reg(kltb.CPL_CONS)) == 0, "CPL_CONS writable while enabled")

        # long decode in flight, ring disabled
        profile, _, _, data = kltb.image_for(env, designed=False)
        await kltb.load_profile(env, ring, 0, data)
        samples = kltb.random_samples(env.rng, profile.n, profile.m)
        job = await kltb.post_decode(env, ring, 0, profile, samples, max_iter=8)
        for _ in range(2000):
            consumed = await env.read(ring.reg(kltb.DESC_CONS))
            if consumed == ring.prod:
                break
            await env.cycles(10)
        check(consumed == ring.prod, "decode never accepted")
        await env.write(ring.reg(kltb.RING_CTRL), 0)
        status = await env.read(ring.reg(kltb.RING_STATUS))
        protected[kltb.DESC_CONS] = ring.prod
        check(status >> 16 & 0xFF, "the decode finished before the protection could be checked")
        await expect_protected("ring disabled with a job in flight")
        status = await env.read(ring.reg(kltb.RING_STATUS))
        check(status >> 16 & 0xFF, "the decode finished while the protection was checked")
        await env.write(ring.reg(kltb.RING_CTRL), kltb.RING_ENABLE)
        await ring.collect()
        check(job.record.status in (formats.OK, formats.NOT_CONVERGED), "decode status")

        # writable again once disabled and idle
        await env.write(ring.reg(kltb.RING_CTRL), 0)
        await env.write(ring.reg(kltb.DESC_CONS), 3)
        check(await env.read(ring.reg(kltb.DESC_CONS)) == 3, "DESC_CONS not writable when disabled")
        await env.write(ring.reg(kltb.DESC_CONS), ring.prod)
        await env.write(ring.reg(kltb.RING_CTRL), kltb.RING_ENABLE)
        await env.finish()

    await env.run(body(), 200000)


def present(dut, write, address):
    if write:
        dut.s_axil_awaddr.value = address
        dut.s_axil_awprot.value = 0
        dut.s_axil_awvalid.value = 1
        dut.s_axil_wdata.value = 0x1A5
        dut.s_axil_wstrb.value = 0xF
        dut.s_axil_wvalid.value = 1
        dut.s_axil_bready.value = 1
    else:
        dut.s_axil_araddr.value = address
        dut.s_axil_arprot.value = 0
        dut.s_axil_arvalid.value = 1
        dut.s_axil_rready.value = 1


async def first_cycle(env, write, address=kltb.ID, value=kltb.ID_VALUE, low_edges=6, held=False):
    """Present an access in the first cycle with rst_n high and see it taken at the second edge.

    With held the access is presented from the cycle after the first edge
    with rst_n low, so it waits through the whole reset. A write always
    writes 0x1A5 to IRQ_ENABLE, and a read of address must return value.
    """
    dut = env.dut
    if write:
        address = kltb.IRQ_ENABLE
    await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    for edge in range(low_edges):
        await RisingEdge(dut.clk)
        if held and edge == 0:
            present(dut, write, address)
    dut.rst_n.value = 1
    if not held:
        present(dut, write, address)
    env.block.reset()

    # edges counted from the first one with rst_n high
    accepted = {}
    for cycle in range(1, 40):
        await RisingEdge(dut.clk)
        if write:
            if int(dut.s_axil_awvalid.value) and int(dut.s_axil_awready.value):
                accepted["aw"] = cycle
                dut.s_axil_awvalid.value = 0
            if int(dut.s_axil_wvalid.value) and int(dut.s_axil_wready.value):
                accepted["w"] = cycle
                dut.s_axil_wvalid.value = 0
            if int(dut.s_axil_bvalid.value):
                check(int(dut.s_axil_bresp.value) == 0, "write in the first cycle not OKAY")
                dut.s_axil_bready.value = 0
                break
        else:
            if int(dut.s_axil_arvalid.value) and int(dut.s_axil_arready.value):
                accepted["ar"] = cycle
                dut.s_axil_arvalid.value = 0
            if int(dut.s_axil_rvalid.value) and "ar" in accepted:
                check(int(dut.s_axil_rresp.value) == 0, "read in the first cycle not OKAY")
                data = int(dut.s_axil_rdata.value)
                check(data == value,
                      f"read of 0x{address:03x} in the first cycle gave 0x{data:08x}, "
                      f"reset value 0x{value:08x}")
                dut.s_axil_rready.value = 0
                break
    else:
        raise kltb.TestFailure(f"access in the first cycle after reset never completed ({accepted})")
    kind = "write" if write else "read"
    env.log.info("first-cycle %s accepted at %s after %d low edges%s", kind, accepted, low_edges,
                 ", held through the reset" if held else "")
    env.check_reset_seen(f"first-cycle {kind}", low_edges)
    wanted = ("aw", "w") if write else ("ar",)
    check(all(accepted.get(name) == 2 for name in wanted),
          f"{kind} presented {'through the reset' if held else 'in the first cycle'} taken at "
          f"edges {accepted}, counted from the first edge with rst_n high")

    await RisingEdge(dut.clk)
    if write:
        seen = await env.read(kltb.IRQ_ENABLE)
        check(seen & 0x1FF == 0x1A5, f"write in the first cycle: IRQ_ENABLE reads 0x{seen:x}")


@cocotb.test()
async def first_cycle_access(dut):
    env = await kltb.start(dut, "first_cycle_access", watch_resets=True)

    async def body():
        await first_cycle(env, write=False)
        await first_cycle(env, write=True)
        await first_cycle(env, write=False)

        # rst_n low at one edge only, then an access waiting through the reset
        await first_cycle(env, write=True, low_edges=1)
        await first_cycle(env, write=False, address=kltb.IRQ_ENABLE, value=0, held=True)
        await first_cycle(env, write=True, held=True)
        await first_cycle(env, write=False, address=kltb.IRQ_ENABLE, value=0, low_edges=1)

    await env.run(body(), 5000)


@cocotb.test()
async def reset_mid_traffic(dut):
    env = await kltb.start(dut, "reset_mid_traffic", delays=0.25, watch_resets=True)

    async def body():
        ring = env.ring(0)
        await ring.program()
        profile, _, _, data = kltb.image_for(env, designed=False)
        await kltb.load_profile(env, ring, 2, data)
        for _ in range(3):
            samples = kltb.random_samples(env.rng, profile.n, profile.m)
            await kltb.post_decode(env, ring, 2, profile, samples, max_iter=6)
        await env.cycles(int(env.rng.integers(3000, 6000)))

        # block and memory reset together in the middle of the jobs
        await env.reset(cycles=7, memory_too=True)
        await check_reset_values(env, "reset in mid-traffic")
        env.check_reset_seen("reset in mid-traffic", 7)
        env.delays(0.25)

        ring = env.ring(0)
        await ring.program()
        profile, _, _, data = kltb.image_for(env, designed=False)
        await kltb.load_profile(env, ring, 2, data)
        samples = kltb.random_samples(env.rng, profile.n, profile.m)
        await kltb.post_decode(env, ring, 2, profile, samples, max_iter=4)
        await env.finish()

    await env.run(body(), 400000)
