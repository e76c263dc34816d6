"""Floating-point classification rule: exhaustive extended-alphabet ML per window RE and the biased vote."""

import itertools

import numpy as np

from dsd_cases import GROUP_RES, RES_PER_PRB, constellation


def alphabet(mods):
    """Unit-power points of every modulation in mods, with the modulation of each."""
    points = [constellation(m) for m in mods]
    return np.concatenate(points), np.concatenate([np.full(p.size, m) for m, p in zip(mods, points)])


def candidates(cand_set):
    return [m for m in range(4) if (cand_set >> m) & 1]


def decide(cand_set, votes, vbias):
    """The vote rule of the detection chapter: the highest-order candidate m with
    V(l) + VBIAS < V(m) for the lowest-order candidate l, or l."""
    mods = candidates(cand_set)
    lowest = mods[0]
    for m in reversed(mods[1:]):
        if votes[lowest] + vbias < votes[m]:
            return m
    return lowest


_tuples = {}


def extended_tuples(desired_mods, cand_sets):
    """Every symbol vector of the extended alphabet, and the modulation of each
    interferer in it."""
    key = (tuple(desired_mods), tuple(cand_sets))
    if key not in _tuples:
        sets = [constellation(m) for m in desired_mods]
        interferer = [alphabet(candidates(c)) for c in cand_sets]
        sets += [points for points, _ in interferer]
        grids = np.array(list(itertools.product(*[range(s.size) for s in sets])), dtype=np.int64)
        symbols = np.stack([sets[l][grids[:, l]] for l in range(len(sets))])
        ns = len(desired_mods)
        mods = np.stack([interferer[i][1][grids[:, ns + i]] for i in range(len(cand_sets))], axis=1)
        _tuples[key] = (np.concatenate([symbols.real, symbols.imag]), mods)
    return _tuples[key]


def ml_interferer_mods(h, y, desired_mods, cand_sets):
    """Modulation of every interferer at the exhaustive ML point of each RE.
    h is NR x NT for the REs of one channel group, y is REs x NR. The
    metric is |y - Hx|^2 over desired points of their own modulation and
    interferer points from the union of their candidates."""
    symbols, mods = extended_tuples(desired_mods, cand_sets)
    # real form, |y|^2 dropped: |Hx|^2 - 2 Re(y^H H x)
    h_real = np.block([[h.real, -h.imag], [h.imag, h.real]])
    received = h_real @ symbols
    y_real = np.concatenate([y.real, y.imag], axis=1)
    metric = np.sum(received * received, axis=0)[None, :] - 2.0 * (y_real @ received)
    return mods[np.argmin(metric, axis=1)]


def ml_direct(h, y, desired_mods, cand_sets):
    """The same search as ml_interferer_mods, written as |y - Hx|^2 in complex
    form over an itertools product, for spot checks."""
    sets = [constellation(m) for m in desired_mods]
    interferer = [alphabet(candidates(c)) for c in cand_sets]
    sets += [points for points, _ in interferer]
    best = None
    for choice in itertools.product(*[range(s.size) for s in sets]):
        x = np.array([sets[l][choice[l]] for l in range(len(sets))])
        metric = float(np.sum(np.abs(y - h @ x) ** 2))
        if best is None or metric < best[0]:
            best = (metric, choice)
    ns = len(desired_mods)
    return [int(interferer[i][1][best[1][ns + i]]) for i in range(len(cand_sets))]


def check_rule():
    """The examples of the detection chapter's vote rule."""
    assert decide(0b0111, [2, 9, 5, 0], 6) == 1
    assert decide(0b0011, [5, 11, 0, 0], 6) == 0
    assert decide(0b0011, [4, 11, 0, 0], 6) == 1
    assert decide(0b0011, [0, 0, 0, 0], 6) == 0


def classify(case, window_limit=None):
    """Votes and decisions of every classification group of a case: G PRBs of
    one symbol from the job's first PRB, and a window of its first N REs.
    Returns a list of dicts in group order."""
    groups = []
    ni = len(case.cand)
    for s in range(case.sym_count):
        for first_prb in range(0, case.prb_count, case.group_prbs):
            prbs = min(case.group_prbs, case.prb_count - first_prb)
            first = (s * case.prb_count + first_prb) * RES_PER_PRB
            size = min(case.vote_n, prbs * RES_PER_PRB)
            votes = np.zeros((ni, 4), dtype=np.int64)
            for start in range(first, first + size, GROUP_RES):
                stop = min(start + GROUP_RES, first + size)
                mods = ml_interferer_mods(case.h[start // GROUP_RES], case.y[start:stop],
                                          case.desired_mods, case.cand)
                for i in range(ni):
                    for m in mods[:, i]:
                        votes[i, m] += 1
            groups.append({
                "first": first,
                "voters": size,
                "votes": votes,
                "decision": [decide(case.cand[i], votes[i], case.vbias) for i in range(ni)],
                "sent": [int(case.group_mods[len(groups), i]) for i in range(ni)],
            })
            if window_limit is not None and len(groups) >= window_limit:
                return groups
    return groups
