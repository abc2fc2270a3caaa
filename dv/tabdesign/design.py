"""Phase tables of a profile from IB design and discrete density evolution."""

from dataclasses import dataclass, field as dataclass_field

import numpy as np

from klmodel.image import FLOODING, LAYERED

from . import channel as channel_module
from . import density, gf, ib
from .channel import CHANNEL_INDICES, KNOWN_ZERO_INDEX

DESIGN_ORDER = ("ch2msg", "cn_mul", "cn_conv", "cn_inv", "vn_a", "vn_b", "vn_dec")

# variable-to-check message of a shortened symbol
KNOWN_ZERO_MESSAGE = 0

# tables grouped by the alphabet they write
V2C = ("ch2msg", "vn_a", "vn_b")
PRODUCT = ("cn_mul", "cn_conv")
C2V = ("cn_inv",)
DECISION = ("vn_dec",)


@dataclass
class Trace:
    """Density evolution outcome per iteration with the final tables."""

    decision_error: list = dataclass_field(default_factory=list)
    information: list = dataclass_field(default_factory=list)


def _normalize(rows):
    total = rows.sum(axis=-1, keepdims=True)
    out = np.full(rows.shape, 1.0 / rows.shape[-1])
    np.divide(rows, total, out=out, where=total > 0)
    return out


class Designer:
    def __init__(
        self, profile, msg_w, ebn0_db, horizon=20, seed=1, passes=6, restarts=10, phase_mixture=True, inner_weight=1.0, spread=(0.0,),
        gf_m_max=None, name_symbols=False, erased=(), erasure_weight=1.0, erased_share=1.0, schedule=FLOODING,
    ):
        self.profile = profile
        self.schedule = schedule
        self.name_symbols = name_symbols
        self.erased = tuple(erased)
        self.erasure_weight = erasure_weight
        self.erased_share = erased_share
        self.gf_m_max = gf_m_max or (4 if profile.m <= 4 else 6)
        self.rows = density.label_rows(self.gf_m_max)
        self.ebn0_db = ebn0_db
        self.spread = tuple(spread)
        self.phase_mixture = phase_mixture
        self.inner_weight = inner_weight
        self.messages = 1 << msg_w
        self.field = gf.field(profile.m)
        self.graph = density.Graph(profile)
        self.horizon = horizon
        self.seed = seed
        self.passes = passes
        self.restarts = restarts
        rate = profile.k / profile.n
        self.sigma = channel_module.noise_sigma(ebn0_db, rate)
        self.frontend = channel_module.design_frontend(profile.m, self.sigma)
        self.channel = self._columns(self.frontend.channel_joint)

    def _columns(self, joint, erased=()):
        """Channel joint of every column, the erasure where the profile or the rate matching punctures it."""
        erasure = self.frontend.erasure_joint()
        punctured = [self.profile.puncture_mask >> column & 1 or column in erased for column in range(self.profile.nb)]
        return [erasure if gone else joint for gone in punctured]

    def _channels(self, joint):
        """Channels a phase is designed on: the profile's own, and with the erased columns punctured too."""
        channels = [(self._columns(joint), 1.0)]
        if self.erased:
            channels.append((self._columns(joint, self.erased), self.erased_share))
        return channels

    # meanings of alphabet symbols, used for table inputs that density evolution never reaches
    def _alphabet_meanings(self, mixtures):
        q, m_count = self.field.q, self.messages
        joint = mixtures.joint

        def from_labelled(name):
            total = np.zeros((q, m_count))
            blocks = joint[name].reshape(q, self.rows, m_count)
            for label in range(1, q):
                total += blocks[:, label - 1][self.field.mul[label]] if name == "cn_inv" else blocks[:, label - 1][self.field.mul[self.field.inv[label]]]
            return _normalize(total.T)

        v2c = from_labelled("cn_mul")
        v2c[KNOWN_ZERO_MESSAGE] = 0.0
        v2c[KNOWN_ZERO_MESSAGE, 0] = 1.0
        product = from_labelled("cn_inv")
        dec = joint["vn_dec"].reshape(q, m_count, m_count)
        c2v = _normalize(dec.sum(axis=1).T)
        return {"v2c": v2c, "product": product, "c2v": c2v, "channel": self.frontend.centroids}

    def _input_meaning(self, name, meanings):
        field = self.field
        q, m_count = field.q, self.messages
        if name == "ch2msg":
            return meanings["channel"]
        if name in ("cn_mul", "cn_inv"):
            rows = np.zeros((self.rows, m_count, q))
            for label in range(1, q):
                if name == "cn_mul":
                    rows[label - 1] = meanings["v2c"][:, field.mul[field.inv[label]]]
                else:
                    rows[label - 1] = meanings["product"][:, field.mul[label]]
            rows[q - 1 :] = 1.0 / q
            return rows.reshape(-1, q)
        if name == "cn_conv":
            first = meanings["product"]
            second = meanings["product"][:, field.xor]
            joint = np.einsum("ai,bxi->abx", first, second)
            return _normalize(joint.reshape(-1, q))
        first = meanings["channel"] if name == "vn_a" else meanings["v2c"]
        joint = first[:, None, :] * meanings["c2v"][None, :, :]
        return _normalize(joint.reshape(-1, q))

    def _shape(self, name):
        m_count = self.messages
        return {
            "cn_mul": (self.rows, m_count),
            "cn_conv": (m_count, m_count),
            "cn_inv": (self.rows, m_count),
            "ch2msg": (CHANNEL_INDICES,),
            "vn_a": (CHANNEL_INDICES, m_count),
            "vn_b": (m_count, m_count),
            "vn_dec": (m_count, m_count),
        }[name]

    def _design_group(self, names, mixtures, tables, fresh=False, use=None, named=False):
        """One IB clustering over the inputs of every table that writes one alphabet.

        The tables share the cluster centroids, so their outputs mean the same
        thing to the table that reads them. Tables not in use keep out of the
        clustering and only map their inputs onto the shared centroids.
        """
        use = names if use is None else use
        meanings = self._alphabet_meanings(mixtures)
        if names == ("vn_dec",):
            joint = mixtures.joint["vn_dec"]
            meaning = self._input_meaning("vn_dec", meanings)
            mass = joint.sum(axis=0)
            tables["vn_dec"] = np.where(mass > 0, np.argmax(joint, axis=0), np.argmax(meaning, axis=1)).reshape(self._shape("vn_dec"))
            self._pin_known_zero(tables)
            return

        joints = [mixtures.joint[name] for name in use]
        sizes = [j.shape[1] for j in joints]
        init = None
        if not fresh:
            init = np.concatenate([np.asarray(tables[name]).reshape(-1) for name in use])
        fixed = None
        if names == V2C:
            fixed = np.zeros((1, self.field.q))
            fixed[0, 0] = 1.0
        result = ib.cluster(
            np.concatenate(joints, axis=1),
            self.messages,
            seed=self.seed,
            restarts=self.restarts if fresh else 0,
            init=init,
            fixed=fixed,
        )
        if named:
            result = ib.name_every_symbol(np.concatenate(joints, axis=1), result.assignment, self.messages)
        offset = 0
        for name in names:
            meaning = self._input_meaning(name, meanings)
            if name in use:
                size = sizes[use.index(name)]
                table = result.assignment[offset : offset + size].copy()
                offset += size
            else:
                table = np.full(meaning.shape[0], -1)
            dead = table < 0
            if dead.any():
                table[dead] = ib.nearest(meaning[dead], result.centroids)
            table = table.reshape(self._shape(name))
            if name in ("cn_mul", "cn_inv"):
                table[self.field.q - 1 :] = 0
            tables[name] = table.astype(np.int64)
        self._pin_known_zero(tables)

    def _pin_known_zero(self, tables):
        """Keep shortened symbols at a certain 0 through every variable-node table.

        The decoder runs shortened symbols through the tables like any other,
        so a decision other than 0 would leave a nonzero syndrome. Message
        KNOWN_ZERO_MESSAGE is reserved for them.
        """
        tables["ch2msg"][KNOWN_ZERO_INDEX] = KNOWN_ZERO_MESSAGE
        tables["vn_a"][KNOWN_ZERO_INDEX, :] = KNOWN_ZERO_MESSAGE
        tables["vn_b"][KNOWN_ZERO_MESSAGE, :] = KNOWN_ZERO_MESSAGE
        tables["vn_dec"][KNOWN_ZERO_MESSAGE, :] = 0

    def _placeholder(self):
        return {name: np.zeros(self._shape(name), dtype=np.int64) for name in DESIGN_ORDER}

    def run(self, tables_by_iteration, start_state, iterations, collect=None):
        """Density evolution over some iterations from a Step.state, or from the channel where start_state is None."""
        mixtures = None
        if collect:
            mixtures = density.Mixtures(self.field.q, self.messages, self.inner_weight, self.rows)
            erasure = self.frontend.erasure_joint()
            mixtures.column_weight = {column: self.erasure_weight for column in range(self.profile.nb)
                                      if np.array_equal(self.channel[column], erasure)}
        state = start_state
        steps = []
        for k in iterations:
            tables = tables_by_iteration(k)
            if self.schedule == LAYERED:
                stored = state if state is not None else [None] * len(self.graph.labels)
                step = density.layered_iterate(self.field, self.graph, tables, stored, self.channel, self.messages, mixtures)
            else:
                if state is None:
                    state = density.channel_messages(self.graph, tables, self.channel, self.messages, mixtures)
                step = density.iterate(self.field, self.graph, tables, state, self.channel, self.messages, mixtures)
            steps.append(step)
            state = step.state
        return steps, mixtures

    def _collect(self, tables, start_state, iterations):
        return self.run(lambda k: tables, start_state, iterations, collect=True)[1]

    def design_first(self, state=None, previous=None):
        """Tables for one iteration alone, designed greedily in dataflow order."""
        tables = self._placeholder()
        if previous is not None:
            tables["ch2msg"] = previous["ch2msg"].copy()
        first = [1]
        if state is None:
            self._design_group(V2C, self._collect(tables, state, first), tables, fresh=True, use=("ch2msg",))
        self._design_group(PRODUCT, self._collect(tables, state, first), tables, fresh=True, use=("cn_mul",))
        for _ in range(4):
            self._design_group(PRODUCT, self._collect(tables, state, first), tables)
        self._design_group(C2V, self._collect(tables, state, first), tables, fresh=True)
        vn_use = ("vn_a", "vn_b") if state is not None else V2C
        self._design_group(V2C, self._collect(tables, state, first), tables, fresh=state is not None, use=vn_use)
        for _ in range(2):
            self._design_group(V2C, self._collect(tables, state, first), tables, use=vn_use)
        self._design_group(DECISION, self._collect(tables, state, first), tables)
        return tables

    def _first_tables(self):
        """Start tables of the first phase.

        A layered design starts from the tables of one flooding iteration.
        Greedy design in layered order would cluster the later layers' inputs
        through placeholder variable-node tables that map every input to the
        known-zero letter.
        """
        schedule = self.schedule
        self.schedule = FLOODING
        try:
            return self.design_first()
        finally:
            self.schedule = schedule

    def refine_phase(self, tables, points, iterations):
        """Gauss-Seidel passes over the alphabets of one phase on its mixture of iterations and Eb/N0 points."""
        best = (self._phase_score(tables, points, iterations), {k: v.copy() for k, v in tables.items()})
        designed_on = iterations if self.phase_mixture else iterations[:1]
        for _ in range(self.passes):
            for group in (PRODUCT, C2V, V2C, DECISION):
                self._design_group(group, self._collect_points(tables, points, designed_on), tables)
            score = self._phase_score(tables, points, iterations)
            if score < best[0]:
                best = (score, {k: v.copy() for k, v in tables.items()})
        return best[1]

    def name_every_symbol(self, tables, points, iterations):
        """Give every symbol a check-to-variable letter of its own, then redesign the variable nodes.

        A punctured symbol sees nothing but these letters, so two symbols that
        share one cannot be told apart there at any Eb/N0.
        """
        self._design_group(C2V, self._collect_points(tables, points, iterations), tables, named=True)
        for group in (V2C, DECISION):
            self._design_group(group, self._collect_points(tables, points, iterations), tables)
        return tables

    def _collect_points(self, tables, points, iterations):
        total = None
        for channel, state, weight in points:
            self.channel = channel
            mixtures = self._collect(tables, state, iterations)
            if total is None:
                total = mixtures
                for joint in total.joint.values():
                    joint *= weight
            else:
                for name, joint in mixtures.joint.items():
                    total.joint[name] += weight * joint
        return total

    def _phase_score(self, tables, points, iterations):
        scores = []
        weights = []
        for channel, state, weight in points:
            self.channel = channel
            steps, _ = self.run(lambda k: tables, state, iterations)
            scores.append(np.mean([s.decision_error for s in steps]) + steps[-1].decision_error)
            weights.append(weight)
        return float(np.average(scores, weights=weights))

    def _joint_at(self, ebn0_db):
        return self.frontend.joint_at(channel_module.noise_sigma(ebn0_db, self.profile.k / self.profile.n))

    def _use_channel(self, ebn0_db):
        self.channel = self._columns(self._joint_at(ebn0_db))

    def design(self, phase_start, phase_ebn0=None):
        """Tables of every phase, each designed at its own Eb/N0 (the design point where None)."""
        phases = len(phase_start)
        phase_ebn0 = phase_ebn0 or (None,) * phases
        spans = []
        for p in range(phases):
            first = phase_start[p]
            last = phase_start[p + 1] - 1 if p < phases - 1 else self.horizon
            spans.append(list(range(first, max(last, first) + 1)) if (p == phases - 1 or phase_start[p + 1] > first) else [])

        saved = self.channel
        phase_tables = []
        latest = None
        try:
            for p, iterations in enumerate(spans):
                if not iterations:
                    phase_tables.append(None)
                    continue
                # messages entering the phase at each of its Eb/N0 points, from the phases before
                designed = [(phase_start[i], t) for i, t in enumerate(phase_tables) if t is not None]

                def tables_of(k):
                    return [t for start, t in designed if start <= k][-1]

                points = []
                for offset in self.spread:
                    if phase_ebn0[p] is None and offset == 0.0:
                        joint = self.frontend.channel_joint
                    else:
                        joint = self._joint_at((self.ebn0_db if phase_ebn0[p] is None else phase_ebn0[p]) + offset)
                    for channel, weight in self._channels(joint):
                        self.channel = channel
                        state = None
                        if latest is not None:
                            steps, _ = self.run(tables_of, None, range(1, iterations[0]))
                            state = steps[-1].state
                        points.append((channel, state, weight))

                if latest is None:
                    self.channel = points[0][0]
                    tables = self._first_tables()
                else:
                    tables = {k: v.copy() for k, v in latest.items()}
                tables = self.refine_phase(tables, points, iterations)
                if self.name_symbols and p == phases - 1:
                    tables = self.name_every_symbol(tables, points, iterations)
                phase_tables.append(tables)
                latest = tables
        finally:
            self.channel = saved

        # A phase that starts with the next one is never used, but its image must still be valid.
        designed = [t for t in phase_tables if t is not None]
        phase_tables = [t if t is not None else {k: v.copy() for k, v in designed[0].items()} for t in phase_tables]
        return phase_tables

    def evaluate(self, phase_tables, phase_start, iterations=None, ebn0_db=None):
        iterations = iterations or self.horizon
        if ebn0_db is not None:
            saved = self.channel
            self._use_channel(ebn0_db)
            try:
                return self.evaluate(phase_tables, phase_start, iterations)
            finally:
                self.channel = saved

        def tables_of(k):
            phase = max(p for p in range(len(phase_start)) if phase_start[p] <= k)
            return phase_tables[phase]

        steps, _ = self.run(tables_of, None, range(1, iterations + 1))
        trace = Trace()
        for step in steps:
            trace.decision_error.append(step.decision_error)
            trace.information.append(step.information)
        return trace
