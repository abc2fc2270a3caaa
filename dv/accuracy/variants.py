"""Table design variants scored by density evolution and the model: python3 -m accuracy.variants (from dv/)."""

import argparse
import sys
import time

import numpy as np

from klmodel import image

from tabdesign import channel, codes, density, gf, ib
from tabdesign.design import PRODUCT, Designer
from tabdesign.scan import frame_error_rate

from .budget import channel_joints, tables_dict


class SplitChainDesigner(Designer):
    """Product alphabet split in two: CN_MUL writes the low half and CN_CONV the high half."""

    def _design_group(self, names, mixtures, tables, fresh=False, use=None):
        if names != PRODUCT:
            return super()._design_group(names, mixtures, tables, fresh, use)
        use = names if use is None else use
        meanings = self._alphabet_meanings(mixtures)
        half = self.messages // 2
        centroids = np.full((self.messages, self.field.q), 1.0 / self.field.q)
        results = {}
        for name, offset in (("cn_mul", 0), ("cn_conv", half)):
            if name in use:
                # carry letter numbers over, or the other table's inputs lose their meaning
                init = np.asarray(tables[name]).reshape(-1) - offset
                init = np.where((init >= 0) & (init < half), init, -1)
                fresh_start = fresh or (init < 0).all()
                results[name] = ib.cluster(
                    mixtures.joint[name], half, seed=self.seed, restarts=3 if fresh_start else 0, init=None if fresh_start else init
                )
                centroids[offset : offset + half] = results[name].centroids
        for name, offset in (("cn_mul", 0), ("cn_conv", half)):
            meaning = self._input_meaning(name, meanings)
            part = centroids[offset : offset + half] if name in results else centroids
            table = results[name].assignment + offset if name in results else np.full(meaning.shape[0], -1)
            dead = table < 0
            if dead.any():
                table[dead] = ib.nearest(meaning[dead], part) + (offset if name in results else 0)
            table = table.reshape(self._shape(name))
            if name == "cn_mul":
                table[self.field.q - 1 :] = 0
            tables[name] = table.astype(np.int64)


DESIGNERS = {"base": Designer, "split-chain": SplitChainDesigner}


class PhaseList:
    """A profile whose phase starts may be more than the image's four, for experiments."""

    def __init__(self, profile, phase_start):
        self._profile = profile
        self._start = phase_start

    def __getattr__(self, name):
        return getattr(self._profile, name)

    def phase_of(self, iteration):
        return max(p for p, start in enumerate(self._start) if start <= iteration)


def decision_errors(profile, phases, fe_tables, ebn0_db, iterations=20):
    """Symbol decision error of density evolution after every iteration."""
    sigma = channel.noise_sigma(ebn0_db, profile.k / profile.n)
    channel_list, _ = channel_joints(profile, fe_tables, sigma)
    field = gf.field(profile.m)
    graph = density.Graph(profile)
    messages = np.asarray(phases[0].cn_conv).shape[0]
    state = None
    errors = []
    for k in range(1, iterations + 1):
        tables = tables_dict(phases[profile.phase_of(k)])
        if state is None:
            state = density.channel_messages(graph, tables, channel_list, messages)
        step = density.iterate(field, graph, tables, state, channel_list, messages)
        state = step.v2c
        errors.append(step.decision_error)
    return errors


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("variant", choices=sorted(DESIGNERS))
    parser.add_argument("profile")
    parser.add_argument("msg_w", type=int)
    parser.add_argument("ebn0", type=float, help="design Eb/N0 (dB)")
    parser.add_argument("--starts", default="1,4,8,12", help="phase starts, any number")
    parser.add_argument("--phase-ebn0", help="design Eb/N0 per phase, - for the design point")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--de", type=float, nargs="*", default=[], help="Eb/N0 values for density evolution")
    parser.add_argument("--at", type=float, nargs="*", default=[], help="Eb/N0 values for the model's FER")
    parser.add_argument("--frames", type=int, default=2000)
    args = parser.parse_args(argv)

    began = time.time()
    starts = tuple(int(v) for v in args.starts.split(","))
    phase_ebn0 = None if args.phase_ebn0 is None else tuple(None if v == "-" else float(v) for v in args.phase_ebn0.split(","))
    profile, _ = codes.PROFILES[args.profile]()
    profile.phase_start = starts[:4]
    designer = DESIGNERS[args.variant](profile, args.msg_w, args.ebn0, seed=args.seed)
    phases = [image.PhaseTables(**t) for t in designer.design(starts, phase_ebn0)]
    fe_tables = image.FrontendTables(**designer.frontend.tables)
    run_profile = profile if len(starts) == 4 else PhaseList(profile, starts)
    label = f"{args.variant} {args.profile} MSG_W={args.msg_w} design {args.ebn0} dB starts {args.starts} phase Eb/N0 {args.phase_ebn0}"
    print(f"{label}: designed in {time.time() - began:.0f} s", flush=True)
    for ebn0 in args.de:
        errors = decision_errors(run_profile, phases, fe_tables, ebn0)
        trace = " ".join(f"{e:.1e}" for e in errors[::4])
        print(f"{label}: density evolution at {ebn0} dB, symbol error at 1, 5, ... 17: {trace}, at 20: {errors[-1]:.2e}", flush=True)
    for index, ebn0 in enumerate(args.at):
        rate = frame_error_rate(run_profile, phases, fe_tables, ebn0, args.frames, seed=100 + index)
        print(f"{label}: model FER at {ebn0} dB {rate:.4f} ({args.frames} frames)", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
