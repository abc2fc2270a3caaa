"""Check both sequential IB searches against brute force: python3 -m tabdesign.check_ib (from dv/)."""

import sys

import numpy as np

from . import ib


def information_of(joint, assignment, clusters):
    return ib.mutual_information(np.stack([np.bincount(assignment, weights=row, minlength=clusters) for row in joint]))


def best_move(joint, assignment, clusters, targets_of):
    """Largest gain in I(X; T) of moving one input, over the targets that targets_of(y) allows."""
    base = information_of(joint, assignment, clusters)
    count = np.bincount(assignment, minlength=clusters)
    best = 0.0
    for y in range(joint.shape[1]):
        if count[assignment[y]] == 1:
            continue
        for t in targets_of(y):
            if t == assignment[y]:
                continue
            moved = assignment.copy()
            moved[y] = t
            best = max(best, information_of(joint, moved, clusters) - base)
    return best


def main():
    rng = np.random.default_rng(3)
    failed = False
    for clusters, inputs in ((16, 300), (80, 600)):
        for trial in range(2):
            post = rng.dirichlet(np.full(4, 0.4), size=inputs).T
            weight = rng.exponential(size=inputs)
            joint = post * weight / weight.sum()
            lloyd = ib.cluster(joint, clusters, seed=trial, restarts=1, sequential_passes=0)
            result = ib.cluster(joint, clusters, seed=trial, restarts=1, sequential_passes=100)

            # the block search only promises no gain toward the nearest clusters
            if clusters <= ib.BY_INPUT_CLUSTERS:
                targets_of = lambda y: range(clusters)
            else:
                centroids = result.centroids
                score = post.T @ ib.log_safe(centroids).T
                nearest = np.argsort(-score, axis=1)[:, : ib.CANDIDATES]
                targets_of = lambda y: nearest[y]
            gain = best_move(joint, result.assignment, clusters, targets_of)
            ok = result.information >= lloyd.information - 1e-12 and gain <= 1e-12
            failed |= not ok
            print(
                f"{clusters} clusters, trial {trial}: KL-means {lloyd.information:.6f} bit, "
                f"sequential IB {result.information:.6f} bit, best single move left {gain:.1e} bit, "
                f"{'pass' if ok else 'FAIL'}",
                flush=True,
            )
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
