"""Resets of one edge, timed to meet the handshakes and pipeline stages the bound checkers watch."""

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

import kltb
import kltraffic
from kltb import check

LAYERED = 1
DELAYS = 0.2
ROUNDS = 60
WAIT_CYCLES = 20000

FLOODING = "two flooding decodes"
LAYERED_DEFAULT = "two layered decodes of the default code"
HELD_RESULT = "a decode whose result write is held, then another"
IMAGE = "a profile load"
TRAFFIC = (FLOODING, LAYERED_DEFAULT, HELD_RESULT, IMAGE)

# encodings read from the design
ITER_SETTLE = 2
ITER_RUN = 4
STEP_LAYER = 3
FRONTEND_SAMPLE = 3
OUTPUT_SETUP = 1


def bit(handle, index):
    return int(handle.value) >> index & 1


def flag(handle):
    return int(handle.value) == 1


class Stages:
    """The stages a reset must meet.

    Each has the traffic that reaches it, a sign in the cycle before the reset
    edge that it will be there, and a test of whether it is there at the
    edge. A stage marked early also counts when it is there one edge before.
    """

    def __init__(self, dut):
        frontend = dut.u_frontend
        output = dut.u_output
        iteration = dut.u_iter_ctl.u_kl_iter_ctl_chk
        variable = dut.u_vnp.u_kl_vnp_chk
        check_node = dut.u_cnp.u_kl_cnp_chk
        memory = dut.u_msgmem_perm.u_kl_msgmem_perm_chk

        def read_request(client):
            return lambda: bit(dut.rreq_valid, client) == 1

        def write_request(client):
            return lambda: bit(dut.wreq_valid, client) == 1

        def waiting(valid, ready, index=None):
            if index is None:
                return lambda: flag(valid) and not flag(ready)
            return lambda: bit(valid, index) == 1 and bit(ready, index) == 0

        def harq_write_due():
            return (int(frontend.state_reg.value) == FRONTEND_SAMPLE and flag(frontend.fill_done)
                    and not flag(frontend.stop) and flag(frontend.harq_out_reg))

        def result_write_due():
            return (int(output.state_reg.value) == OUTPUT_SETUP
                    and int(output.setup_step_reg.value) == 2)

        def bank_in_pass():
            return (int(iteration.state_reg.value) == ITER_RUN
                    and int(iteration.tbl_sel_bank.value) != 0)

        def variable_output(edge):
            return lambda: flag(variable.vn_out_valid) and int(variable.vn_out_edge.value) == edge

        def syndrome_edge(edge):
            return lambda: (flag(check_node.cn_in_valid) and flag(check_node.cn_in_syn_en)
                            and int(check_node.cn_in_edge.value) == edge)

        def layered_edge():
            return flag(variable.vn_in_valid) and flag(variable.vn_in_layered)

        def layered_output():
            return flag(check_node.cn_out_valid) and flag(check_node.cn_out_layered)

        def layered_step_reading_b():
            return (flag(memory.step_take) and int(memory.s_step_kind.value) == STEP_LAYER
                    and flag(memory.s_step_read_b))

        def layer_settling():
            return (int(iteration.state_reg.value) == ITER_SETTLE
                    and int(iteration.kind_reg.value) == STEP_LAYER)

        def layer_selected():
            return flag(iteration.selecting) and int(iteration.kind_reg.value) == STEP_LAYER

        decodes = (FLOODING, LAYERED_DEFAULT)
        # (traffic, sign, there, early)
        self.table = {
            # The DMA's request ready is low at every edge at which the logic
            # is in reset, so a request raised there is left waiting.
            "image read request": (
                (IMAGE,), waiting(dut.rreq_valid, dut.rreq_ready, 1), read_request(1), False),
            "sample read request": (
                decodes, lambda: flag(frontend.u_smp_fetch.ask), read_request(2), False),
            "HARQ read request": (
                decodes, lambda: flag(frontend.u_hrd_fetch.ask), read_request(3), False),
            "HARQ write request": (decodes, harq_write_due, write_request(1), False),
            "result write request": (decodes, result_write_due, write_request(3), False),

            # jobs between the units
            "frontend job waiting": (
                decodes, waiting(dut.fe_job_valid, dut.fe_job_ready),
                waiting(dut.fe_job_valid, dut.fe_job_ready), False),
            "decoded job waiting": (
                (HELD_RESULT,), waiting(dut.out_job_valid, dut.out_job_ready),
                waiting(dut.out_job_valid, dut.out_job_ready), False),

            # Decoder pipelines. Every column of the small code has degree 2, so
            # a variable-node output 1 is followed by output 0 of the next
            # node, and a row group's edges arrive from edge d - 1 down to 0.
            "bank selected in a pass": (decodes, bank_in_pass, bank_in_pass, False),
            "variable-node output 0": (
                (FLOODING,), variable_output(1), variable_output(0), False),
            "last edge of a row group with its syndrome": (
                decodes, syndrome_edge(1), syndrome_edge(0), False),
            "VN_DEC lookup": (
                (LAYERED_DEFAULT,), lambda: flag(check_node.cn_vdec_en),
                lambda: flag(check_node.cn_vdec_en), False),
            "layered edge at the variable-node lanes": (
                (LAYERED_DEFAULT,), layered_edge, layered_edge, False),
            "layered check-node output": (
                (LAYERED_DEFAULT,), layered_output, layered_output, False),
            "layered step reading its b edge": (
                (LAYERED_DEFAULT,), layered_step_reading_b, layered_step_reading_b, True),
            "layer selected": ((LAYERED_DEFAULT,), layer_settling, layer_selected, False),
        }

    def left_for(self, traffic, met):
        return [name for name, (kinds, _, _, _) in self.table.items()
                if traffic in kinds and name not in met]

    def there(self, early):
        return {name for name, (_, _, there, counts_early) in self.table.items()
                if there() and (counts_early or not early)}


async def one_edge_reset(env, stages, aim, delay):
    """Reset at one edge once the aimed stage is due; returns the stages met.

    The sign is watched from delay cycles on. A value seen at ReadOnly after
    edge t is sampled at t + 1. rst_n is then sampled low at t + 1, so the
    logic is in reset at t + 2, and the stages are read at ReadOnly after
    t + 1.
    """
    dut = env.dut
    sign = stages.table[aim][1]
    await env.cycles(delay)
    for _ in range(WAIT_CYCLES):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if sign():
            break
    met = stages.there(early=True)
    await FallingEdge(dut.clk)
    env.no_delays()
    dut.rst_n.value = 0
    for part in env._memory_parts():
        part.assert_reset(True)
    env.b_pool.clear()
    await RisingEdge(dut.clk)
    await ReadOnly()
    met |= stages.there(early=False)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    for part in env._memory_parts():
        part.assert_reset(False)
    env.block.reset()
    for ring in env.rings.values():
        ring.forget()
    await env.cycles(4)
    return met


async def start_traffic(env, traffic, number):
    """Post the traffic on a fresh ring; returns the gates to open after the reset."""
    env.delays(DELAYS)
    ring = env.ring(number % 4, size=8, cpl_size=8)
    await ring.program()
    if traffic == IMAGE:
        _, _, _, data = kltraffic.small_profile(env)
        await kltb.load_profile(env, ring, 2, data)
        return []

    if traffic == LAYERED_DEFAULT:
        profile, _, _, data = kltb.image_for(env, schedule=LAYERED)
    else:
        code = kltraffic.small_code(env, phase_start=(1, 2, 3, 4))
        profile, _, _, data = kltb.image_for(env, profile=code, designed=False)
    await kltb.load_profile(env, ring, 1, data)
    await ring.collect()
    # The second decode has no HARQ buffer, so that a held result write
    # stops only the output.
    harq = env.alloc(profile.n, "HARQ")
    first = await kltb.post_decode(env, ring, 1, profile, kltraffic.samples(env, profile),
                                   max_iter=2 if traffic == HELD_RESULT else 8, harq_in=True,
                                   harq_out=True, harq=harq, doorbell=False)
    gates = []
    if traffic == HELD_RESULT:
        gates.append(kltraffic.hold_writes(env, first.descriptor.dst, 16))
    await kltb.post_decode(env, ring, 1, profile, kltraffic.samples(env, profile), max_iter=2,
                           doorbell=False)
    await ring.doorbell()
    return gates


@cocotb.test()
async def stages_at_one_edge(dut):
    """Every stage is met at an edge at which the logic is in reset, with the checkers silent.

    rst_n is sampled low at a single edge each time. After the last reset a
    load, a decode and an encode must match the model.
    """
    env = await kltb.start(dut, "reset_edges", watch_resets=True)
    stages = Stages(dut)

    async def body():
        met = set()
        tries = {name: 0 for name in stages.table}
        for number in range(ROUNDS):
            turn = number % len(TRAFFIC)
            traffic = next((t for t in TRAFFIC[turn:] + TRAFFIC[:turn] if stages.left_for(t, met)),
                           None)
            if traffic is None:
                break
            aim = min(stages.left_for(traffic, met), key=lambda name: tries[name])
            tries[aim] += 1
            gates = await start_traffic(env, traffic, number)
            # a stage missed once is tried from a later point of the traffic
            delay = 0 if tries[aim] == 1 else int(env.rng.integers(0, 1500))
            seen = await one_edge_reset(env, stages, aim, delay)
            env.check_reset_seen(f"round {number}", 1)
            for gate in gates:
                gate.release()
            met |= seen
            env.log.info("round %d, %s, aimed at %s: met %s", number, traffic, aim,
                         ", ".join(sorted(seen)) or "nothing")
        left = [name for name in stages.table if name not in met]
        check(not left, f"never met at a reset edge in {ROUNDS} rounds: {', '.join(left)}")

        # the block works after the last reset
        env.delays(DELAYS)
        ring = env.ring(0, size=8, cpl_size=8)
        await ring.program()
        profile, _, _, data = kltraffic.small_profile(env)
        await kltb.load_profile(env, ring, 0, data)
        await ring.collect()
        await kltb.post_decode(env, ring, 0, profile, kltraffic.samples(env, profile), max_iter=3,
                               harq_out=True, label="decode after the resets")
        await kltb.post_encode(env, ring, 0, profile, kltraffic.information(env, profile),
                               label="encode after the resets")
        await env.finish()

    await env.run(body(), 1000000)
