#!/usr/bin/env python3
"""Floating-point stage-1 search on the BER test's REs, against exhaustive ML."""

import argparse
import sys

import numpy as np

import dsd_cases


def sorted_ldl(h, sigma2):
    """Level order and triangle of the regularized Gram matrix; level 0 is the
    leaf and takes the column with the smallest remaining diagonal first."""
    n = h.shape[1]
    g = np.conj(h.T) @ h + sigma2 * np.eye(n)
    gram = g.copy()
    remaining = list(range(n))
    perm = []
    d = np.zeros(n)
    u = np.zeros((n, n), dtype=complex)
    for k in range(n):
        p = min(remaining, key=lambda q: (g[q, q].real, q))
        remaining.remove(p)
        perm.append(p)
        d[k] = g[p, p].real
        for j in remaining:
            u[k, j] = g[p, j] / d[k]
        for i in remaining:
            for j in remaining:
                g[i, j] -= np.conj(g[p, i]) * g[p, j] / d[k]
    level = {perm[k]: k for k in range(n)}
    upper = np.eye(n, dtype=complex)
    for k in range(n):
        for j in range(n):
            if level[j] > k:
                upper[k, level[j]] = u[k, j]
    return gram, perm, d, upper


def stage1(points, centre, d, upper, t1, sigma2):
    """Depth-first search from the root (level n-1) on the ML metric: each level
    adds d_k |c_k - x|^2 + sigma2 (E_max - |x|^2), taken in increasing order.
    Returns the point index per level of the best leaf found within t1 visits,
    and the visits spent."""
    energy = sigma2 * (np.max(np.abs(points) ** 2) - np.abs(points) ** 2)
    n = d.size
    x = np.zeros(n, dtype=complex)
    index = np.zeros(n, dtype=int)
    metric = np.zeros(n + 1)
    order = [None] * n
    pointer = [0] * n

    def enter(k):
        c = centre[k] - sum(upper[k, j] * (x[j] - centre[j]) for j in range(k + 1, n))
        inc = d[k] * np.abs(points - c) ** 2 + energy
        order[k] = (np.argsort(inc, kind="stable"), inc)
        pointer[k] = 0

    k = n - 1
    enter(k)
    visits = 0
    radius = None
    best = None
    while visits < t1:
        children, dist = order[k]
        if pointer[k] >= children.size:
            if k == n - 1:
                break
            k += 1
            continue
        child = children[pointer[k]]
        pointer[k] += 1
        visits += 1
        m = metric[k + 1] + dist[child]
        if radius is not None and m >= radius:
            if k == n - 1:
                break
            k += 1
            continue
        if k == 0:
            radius = m
            index[0] = child
            best = index.copy()
            if n == 1:
                break
            k = 1
            continue
        x[k] = points[child]
        index[k] = child
        metric[k] = m
        k -= 1
        enter(k)
    return best, visits


def detect(case, t1):
    """Sign decisions of the specified first stage (regularized sorted LDL, the
    ML metric and a Schnorr-Euchner search stopped after t1 visits) in floating
    point, without the block's number formats or its bounded child sets. A huge
    t1 gives exhaustive ML, so the cost of the cap can be told apart."""
    points = dsd_cases.constellation(case.mod)
    labels = np.zeros((case.res, case.nt), dtype=np.int64)
    for g in range(case.h.shape[0]):
        h = case.h[g]
        sigma2 = float(case.sigma2[(g * dsd_cases.GROUP_RES) // dsd_cases.RES_PER_PRB])
        gram, perm, d, upper = sorted_ldl(h, sigma2)
        inverse = np.linalg.inv(gram)
        for e in range(g * dsd_cases.GROUP_RES, (g + 1) * dsd_cases.GROUP_RES):
            centre = (inverse @ (np.conj(h.T) @ case.y[e]))[perm]
            best, _ = stage1(points, centre, d, upper, t1, sigma2)
            for k in range(case.nt):
                labels[e, perm[k]] = best[k]
    return labels


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--groups", type=int, default=2000,
                        help="channel groups of the BER case to use, four REs each")
    parser.add_argument("--caps", default="20,30,40,100000")
    parser.add_argument("--nr", type=int, choices=[4, 8], default=4, help="receive antennas")
    parser.add_argument("--snr-file", default=None)
    args = parser.parse_args()

    snr_file = args.snr_file or dsd_cases.default_snr_file(args.nr)
    case = dsd_cases.Case(4, 1, 7, 240, dsd_cases.read_snr(snr_file), dsd_cases.BER_SEED,
                          nr=args.nr)
    case.h = case.h[:args.groups]
    case.y = case.y[:args.groups * dsd_cases.GROUP_RES]
    case.labels = case.labels[:args.groups * dsd_cases.GROUP_RES]
    ml_errors, bits = dsd_cases.bit_errors(case, dsd_cases.ml_detect(case))
    print(f"{case.res} REs of {case.nr}x4 16-QAM, exhaustive ML BER {ml_errors / bits:.5f}")
    for t1 in (int(c) for c in args.caps.split(",")):
        errors, _ = dsd_cases.bit_errors(case, detect(case, t1))
        print(f"T1={t1}: BER {errors / bits:.5f}, ratio to ML {errors / ml_errors:.3f}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
