"""Deterministic information bottleneck: KL-means clustering of p(x, y)."""

import numpy as np

TINY = 1e-300

# sequential IB passes after every Lloyd run, 0 for KL-means alone
SEQUENTIAL_PASSES = 20


def mutual_information(joint):
    joint = np.asarray(joint, dtype=float)
    total = joint.sum()
    if total <= 0:
        return 0.0
    joint = joint / total
    px = joint.sum(axis=1, keepdims=True)
    py = joint.sum(axis=0, keepdims=True)
    mask = joint > 0
    ratio = joint[mask] / (px @ py)[mask]
    return float((joint[mask] * np.log2(ratio)).sum())


def log_safe(values):
    return np.log(np.maximum(values, TINY))


# rows per product in nearest(), so that the scores stay in cache
NEAREST_ROWS = 4096


def nearest(posteriors, centroids):
    """Index of the centroid with the least KL divergence from each posterior (rows)."""
    logs = log_safe(centroids).T
    out = np.empty(posteriors.shape[0], dtype=np.int64)
    for begin in range(0, posteriors.shape[0], NEAREST_ROWS):
        out[begin : begin + NEAREST_ROWS] = np.argmax(posteriors[begin : begin + NEAREST_ROWS] @ logs, axis=1)
    return out


class Clustering:
    """Result of one IB run: a map of every input to a cluster and the cluster statistics."""

    def __init__(self, assignment, joint_xt, centroids):
        self.assignment = assignment
        self.joint_xt = joint_xt
        self.centroids = centroids
        self.information = mutual_information(joint_xt)


def _statistics(post, weight, assignment, clusters, fixed):
    q = post.shape[0]
    joint_xt = np.zeros((q, clusters))
    for x in range(q):
        joint_xt[x] = np.bincount(assignment, weights=post[x] * weight, minlength=clusters)
    mass = joint_xt.sum(axis=0)
    centroids = np.full((clusters, q), 1.0 / q)
    used = mass > 0
    centroids[used] = (joint_xt[:, used] / mass[used]).T
    if fixed is not None:
        centroids[: len(fixed)] = fixed
    return joint_xt, centroids, mass


def _lloyd(post, weight, assignment, clusters, fixed, max_iterations):
    entropy_term = (post * log_safe(post)).sum(axis=0)
    rows = np.ascontiguousarray(post.T)
    for _ in range(max_iterations):
        joint_xt, centroids, mass = _statistics(post, weight, assignment, clusters, fixed)

        # reseed empty free clusters at the worst-served inputs
        first_free = 0 if fixed is None else len(fixed)
        empty = [t for t in range(first_free, clusters) if mass[t] == 0]
        if empty:
            own = (post * log_safe(centroids[assignment]).T).sum(axis=0)
            loss = weight * (entropy_term - own)
            for t, item in zip(empty, np.argsort(-loss)[: len(empty)]):
                centroids[t] = post[:, item]
                assignment[item] = t

        updated = nearest(rows, centroids)
        if np.array_equal(updated, assignment):
            break
        assignment = updated
    joint_xt, centroids, _ = _statistics(post, weight, assignment, clusters, fixed)
    return assignment, joint_xt, centroids


def _xlogx(values):
    return values * log_safe(values)


# Only the clusters nearest to an input in KL divergence are tried as its
# target. A far cluster loses about the input's mass times that divergence.
CANDIDATES = 4

# Inputs are taken in blocks of this many. The target clusters of a block are
# found once, at its start.
BLOCK = 256


def _nearest_clusters(post, centroids, count):
    score = post.T @ log_safe(centroids).T
    if count >= score.shape[1]:
        return np.broadcast_to(np.arange(score.shape[1]), score.shape)
    rows = np.arange(score.shape[0])
    nearest_list = []
    for _ in range(count):
        best = np.argmax(score, axis=1)
        nearest_list.append(best)
        score[rows, best] = -np.inf
    return np.stack(nearest_list, axis=1)


def _move_gains(joint, items, item_mass, own, targets):
    """Change of sum_t score(t) when each input leaves its own cluster for each of its targets."""
    mass = joint.sum(axis=1)
    score = _xlogx(joint).sum(axis=1) - _xlogx(mass)
    plus = joint[targets] + items[:, None, :]
    gain = _xlogx(plus).sum(axis=2) - _xlogx(mass[targets] + item_mass[:, None]) - score[targets]
    minus = np.maximum(joint[own] - items, 0.0)
    gain += (_xlogx(minus).sum(axis=1) - _xlogx(np.maximum(mass[own] - item_mass, 0.0)) - score[own])[:, None]
    gain[targets == own[:, None]] = 0.0
    return gain


def _cluster_score(rows):
    """sum_x J(x, t) log p(x | t) per cluster t, the part of I(X; T) that moves."""
    total = rows.sum(axis=-1, keepdims=True)
    return (rows * (log_safe(rows) - log_safe(total))).sum(axis=-1)


def _sequential_by_input(post, weight, assignment, clusters, fixed, rng, max_passes):
    """Sequential IB one input at a time over every free cluster."""
    n = post.shape[1]
    first_free = 0 if fixed is None else len(fixed)
    items = (post * weight).T
    joint = np.zeros((clusters, post.shape[0]))
    np.add.at(joint, assignment, items)
    count = np.bincount(assignment, minlength=clusters)
    free = joint[first_free:]
    for _ in range(max_passes):
        moved = 0
        for y in rng.permutation(n):
            t = assignment[y]
            if t < first_free or count[t] == 1:
                continue
            item = items[y]
            joint[t] = np.maximum(joint[t] - item, 0.0)
            gain = _cluster_score(free + item) - _cluster_score(free)
            best = first_free + int(np.argmax(gain))
            joint[best] += item
            if best != t:
                assignment[y] = best
                count[t] -= 1
                count[best] += 1
                moved += 1
        if moved == 0:
            break
    return assignment


# Up to this many clusters sequential IB takes one input at a time over every
# cluster. It is fast enough there, and it writes the committed images.
BY_INPUT_CLUSTERS = 64


def _sequential(post, weight, assignment, clusters, fixed, rng, max_passes):
    """Sequential IB: move single inputs to the cluster that gains the most information.

    Starts from a Lloyd result and only ever raises I(X; T). Inputs in fixed
    clusters stay there and no input joins one, because a fixed centroid is
    not the mean of its members.

    Above BY_INPUT_CLUSTERS, only the CANDIDATES clusters nearest to an
    input are tried. The gains of the inputs left in a block are computed
    together, and the first input that gains moves. The gains of the rest are
    then computed again, so the moves are those of the input-by-input
    algorithm over the same targets.
    """
    if clusters <= BY_INPUT_CLUSTERS:
        return _sequential_by_input(post, weight, assignment, clusters, fixed, rng, max_passes)
    q, n = post.shape
    first_free = 0 if fixed is None else len(fixed)
    free = np.arange(first_free, clusters)
    items = (post * weight).T
    joint = np.zeros((clusters, q))
    np.add.at(joint, assignment, items)
    count = np.bincount(assignment, minlength=clusters)
    threshold = 1e-12 * weight
    for _ in range(max_passes):
        moved = 0
        order = rng.permutation(n)
        for begin in range(0, n, BLOCK):
            ys = order[begin : begin + BLOCK]
            ys = ys[assignment[ys] >= first_free]
            if ys.size == 0:
                continue
            centroids = joint[free] / np.maximum(joint[free].sum(axis=1, keepdims=True), TINY)
            targets = free[_nearest_clusters(post[:, ys], centroids, CANDIDATES)]
            while ys.size:
                own = assignment[ys]
                gain = _move_gains(joint, items[ys], weight[ys], own, targets)
                best = np.argmax(gain, axis=1)
                wants = (gain[np.arange(ys.size), best] > threshold[ys]) & (count[own] > 1)
                hits = np.flatnonzero(wants)
                if hits.size == 0:
                    break
                index = hits[0]
                y, t, target = ys[index], own[index], targets[index, best[index]]
                joint[t] = np.maximum(joint[t] - items[y], 0.0)
                joint[target] += items[y]
                assignment[y] = target
                count[t] -= 1
                count[target] += 1
                moved += 1
                ys, targets = ys[index + 1 :], targets[index + 1 :]
        if moved == 0:
            break
    return assignment


def _seed(post, weight, clusters, fixed, rng):
    n = post.shape[1]
    entropy_term = (post * log_safe(post)).sum(axis=0)
    centers = [] if fixed is None else [np.asarray(c, dtype=float) for c in fixed]
    if not centers:
        centers.append(post[:, rng.choice(n, p=weight / weight.sum())])
    best_score = (post.T @ log_safe(np.array(centers)).T).max(axis=1)
    while len(centers) < clusters:
        distance = np.maximum(entropy_term - best_score, 0.0) * weight
        if distance.sum() <= 0:
            centers.append(post[:, rng.integers(n)])
        else:
            centers.append(post[:, rng.choice(n, p=distance / distance.sum())])
        best_score = np.maximum(best_score, post.T @ log_safe(centers[-1]))
    return np.argmax(post.T @ log_safe(np.array(centers)).T, axis=1)


def cluster(joint, clusters, seed=0, restarts=3, init=None, fixed=None, max_iterations=100, sequential_passes=SEQUENTIAL_PASSES):
    """Cluster the columns y of p(x, y) into a given number of outputs.

    Inputs with zero mass get assignment -1. The first len(fixed) clusters keep
    the given centroids. An initial assignment, where given, is refined first
    so that cluster numbers carry over from an earlier design.
    """
    joint = np.asarray(joint, dtype=float)
    total = joint.sum()
    joint = joint / total
    weight_all = joint.sum(axis=0)
    live = weight_all > 0
    post = joint[:, live] / weight_all[live]
    weight = weight_all[live]
    if fixed is not None:
        fixed = np.asarray(fixed, dtype=float)
    rng = np.random.default_rng(seed)

    starts = []
    if init is not None:
        start = np.asarray(init)[live].copy()
        bad = (start < 0) | (start >= clusters)
        if bad.all():
            start = _seed(post, weight, clusters, fixed, rng)
        elif bad.any():
            good = ~bad
            _, centroids, mass = _statistics(post[:, good], weight[good], start[good], clusters, fixed)
            centroids = centroids[mass > 0] if fixed is None else centroids
            targets = np.flatnonzero(mass > 0) if fixed is None else np.arange(clusters)
            start[bad] = targets[nearest(post[:, bad].T, centroids)]
        starts.append(start)
    while len(starts) < restarts + (init is not None):
        starts.append(_seed(post, weight, clusters, fixed, rng))

    best = None
    for start in starts:
        assignment, joint_xt, centroids = _lloyd(
            post, weight, start.copy(), clusters, fixed, max_iterations
        )
        if sequential_passes:
            assignment = _sequential(post, weight, assignment, clusters, fixed, rng, sequential_passes)
            joint_xt, centroids, _ = _statistics(post, weight, assignment, clusters, fixed)
        result = Clustering(assignment, joint_xt, centroids)
        if best is None or result.information > best.information + 1e-12:
            best = result

    full = np.full(joint.shape[1], -1, dtype=np.int64)
    full[live] = best.assignment
    best.assignment = full
    best.joint_xt = best.joint_xt * total
    return best


def name_every_symbol(joint, assignment, clusters):
    """Refit a clustering so that every symbol x is the decision of some cluster.

    A symbol without a cluster of its own takes the members of the cluster
    that holds most of its mass and decide it. The cluster given up for it is
    the one of two with the same decision whose merge loses the least
    information. Inputs with zero mass keep assignment -1.
    """
    joint = np.asarray(joint, dtype=float)
    assignment = np.asarray(assignment).copy()
    q = joint.shape[0]
    live = assignment >= 0
    decides = np.argmax(joint, axis=0)
    for _ in range(q):
        joint_xt = np.zeros((clusters, q))
        np.add.at(joint_xt, assignment[live], joint[:, live].T)
        mass = joint_xt.sum(axis=1)
        decision = np.where(mass > 0, np.argmax(joint_xt, axis=1), -1)
        missing = sorted(set(range(q)) - set(decision.tolist()))
        if not missing:
            break
        symbol = missing[0]

        # cluster to give up: an empty one, or the cheapest merge of two with one decision
        empty = np.flatnonzero(mass == 0)
        if empty.size:
            freed = int(empty[0])
        else:
            score = _cluster_score(joint_xt)
            best = None
            for value in np.unique(decision):
                members = np.flatnonzero(decision == value)
                for i, a in enumerate(members):
                    for b in members[i + 1 :]:
                        loss = score[a] + score[b] - _cluster_score(joint_xt[a] + joint_xt[b])
                        if best is None or loss < best[0]:
                            best = (loss, a, b)
            if best is None:
                break
            _, keep, freed = best
            assignment[assignment == freed] = keep

        # host: the cluster with most of the symbol's decided mass
        own = live & (decides == symbol)
        if not own.any():
            break
        host_mass = np.bincount(assignment[own], weights=joint[symbol, own], minlength=clusters)
        host = int(np.argmax(host_mass))
        assignment[own & (assignment == host)] = freed
    joint_xt, centroids, _ = _statistics(joint[:, live] / np.maximum(joint[:, live].sum(axis=0), TINY),
                                         joint[:, live].sum(axis=0), assignment[live], clusters, None)
    result = Clustering(assignment, joint_xt, centroids)
    return result
