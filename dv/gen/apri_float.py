#!/usr/bin/env python3
"""A-priori LLRs for iterative jobs, floating-point max-log MAP, and extrinsic information."""

import argparse
import os
import re
import subprocess
import sys

import numpy as np

import dsd_cases

# Fit of the J-function, I(sigma) of a consistent Gaussian LLR (Brannstrom, Rasmussen
# and Grant, "Convergence analysis and optimal scheduling for multiple concatenated
# codes", IEEE Trans. Inf. Theory, 2005)
J_H1 = 0.3073
J_H2 = 0.8935
J_H3 = 1.1064

APRI_SEED = 20261222
APRI_SCALE = 16
INFO_POINTS = (0.2, 0.5, 0.8)

# Settings of the model's a-priori rules (apri_case --rules), the default last
RULES = (("none", "neither rule"),
         ("start_t1", "start path within S1"),
         ("start", "start path beside S1"),
         ("same", "same-bit reference"),
         ("both_t1", "both, start path within S1"),
         ("both", "both, start path beside S1"))


def j_function(sigma):
    return (1.0 - 2.0 ** (-J_H1 * np.asarray(sigma, dtype=float) ** (2.0 * J_H2))) ** J_H3


def j_inverse(info):
    info = np.clip(np.asarray(info, dtype=float), 1e-12, 1.0 - 1e-12)
    return (-np.log2(1.0 - info ** (1.0 / J_H3)) / J_H1) ** (1.0 / (2.0 * J_H2))


def draw_priors(rng, bits, info):
    """L_A = mu x + n with x = +1 for bit 0, n ~ N(0, sigma^2) and sigma^2 = 2 mu,
    sigma chosen so that the a-priori mutual information is info."""
    sigma = float(j_inverse(info))
    x = 1.0 - 2.0 * bits
    return 0.5 * sigma * sigma * x + sigma * rng.standard_normal(bits.shape)


def to_bytes(llr, apri_scale):
    """Signed bytes whose value times APRI_SCALE (unsigned Q2.6) is the LLR."""
    return np.clip(np.round(llr * 64.0 / apri_scale), -127, 127).astype(np.int64)


def from_bytes(values, apri_scale):
    """L_A in LLR units as the block takes a byte, -128 read as -127."""
    return np.maximum(values, -127) * apri_scale / 64.0


def mutual_information(llr, bits):
    """Time-average estimate 1 - E[log2(1 + exp(-x L))], valid for consistent LLRs."""
    x = 1.0 - 2.0 * bits
    return 1.0 - float(np.mean(np.logaddexp(0.0, -x * llr))) / np.log(2.0)


def empirical_information(values, bits):
    """Mutual information between a bit and a discrete value (an output byte), from
    their joint histogram, which needs no consistency of the values."""
    keys, index = np.unique(np.asarray(values).reshape(-1), return_inverse=True)
    joint = np.zeros((keys.size, 2))
    np.add.at(joint, (index, np.asarray(bits).reshape(-1).astype(np.int64)), 1.0)
    joint /= joint.sum()
    outer = joint.sum(axis=1, keepdims=True) @ joint.sum(axis=0, keepdims=True)
    nonzero = joint > 0
    return float(np.sum(joint[nonzero] * np.log2(joint[nonzero] / outer[nonzero])))


def bit_matrix(case):
    """Sent bits per RE in LLR-stream order: layer 0 b0 first."""
    q = dsd_cases.bits_per_symbol(case.mod)
    return ((case.labels[:, :, None] >> np.arange(q)[None, None, :]) & 1).reshape(case.res, -1)


def maxlog_map(case, prior, lmax, batch_groups=16):
    """Exhaustive max-log MAP over every candidate tuple with the metric
    |y - Hx|^2 / sigma^2 + A(x), where A sums |L_A| over the bits that disagree
    with their prior. prior is per RE in LLR-stream order and LLR units, positive
    favouring bit 0. Returns L_D and L_E = L_D - L_A clipped to +-lmax."""
    points = dsd_cases.constellation(case.mod)
    count = points.size
    nt = case.nt
    q = dsd_cases.bits_per_symbol(case.mod)
    label_bits = ((np.arange(count)[:, None] >> np.arange(q)[None, :]) & 1).astype(float)
    llr_d = np.zeros((case.res, nt * q))
    groups = case.h.shape[0]
    for start in range(0, groups, batch_groups):
        stop = min(start + batch_groups, groups)
        n = stop - start
        res = slice(start * dsd_cases.GROUP_RES, stop * dsd_cases.GROUP_RES)
        h = case.h[start:stop]
        gram = np.conj(np.transpose(h, (0, 2, 1))) @ h
        quad = np.zeros((n,) + (count,) * nt)
        for l in range(nt):
            shape = [n] + [1] * nt
            shape[1 + l] = count
            quad += (gram[:, l, l].real[:, None] * np.abs(points) ** 2).reshape(shape)
            for m in range(l + 1, nt):
                table = 2.0 * np.real(np.conj(points)[None, :, None] * gram[:, l, m, None, None] *
                                      points[None, None, :])
                shape = [n] + [1] * nt
                shape[1 + l] = count
                shape[1 + m] = count
                quad += table.reshape(shape)
        y = case.y[res].reshape(n, dsd_cases.GROUP_RES, case.nr)
        z = np.einsum("grl,ger->gel", np.conj(h), y)
        sigma2 = case.sigma2[np.arange(start * dsd_cases.GROUP_RES, stop * dsd_cases.GROUP_RES) //
                             dsd_cases.RES_PER_PRB].reshape(n, dsd_cases.GROUP_RES).astype(float)
        metric = np.broadcast_to(quad[:, None], (n, dsd_cases.GROUP_RES) + (count,) * nt).copy()
        pri = prior[res].reshape(n, dsd_cases.GROUP_RES, nt, q)
        for l in range(nt):
            shape = [n, dsd_cases.GROUP_RES] + [1] * nt
            shape[2 + l] = count
            metric -= 2.0 * np.real(np.conj(z[:, :, l, None]) * points[None, None, :]).reshape(shape)
        metric /= sigma2.reshape((n, dsd_cases.GROUP_RES) + (1,) * nt)
        for l in range(nt):
            # a bit 1 under a positive prior, or a bit 0 under a negative one, costs |L_A|
            p = pri[:, :, l, :]
            penalty = (label_bits[None, None] * np.maximum(p, 0.0)[:, :, None, :] +
                       (1.0 - label_bits[None, None]) * np.maximum(-p, 0.0)[:, :, None, :]).sum(axis=3)
            shape = [n, dsd_cases.GROUP_RES] + [1] * nt
            shape[2 + l] = count
            metric += penalty.reshape(shape)
        flat = metric.reshape(n * dsd_cases.GROUP_RES, *(count,) * nt)
        for l in range(nt):
            axes = tuple(1 + j for j in range(nt) if j != l)
            per_label = flat.min(axis=axes)
            for b in range(q):
                ones = label_bits[:, b].astype(bool)
                llr_d[res, l * q + b] = per_label[:, ones].min(axis=1) - per_label[:, ~ones].min(axis=1)
    llr_e = np.clip(llr_d - prior, -lmax, lmax)
    return llr_d, llr_e


def maxlog_map_direct(case, prior, res):
    """The same values for a few REs, candidate by candidate, to cross-check maxlog_map."""
    symbols, index = dsd_cases.candidate_set(case.nt, case.mod)
    q = dsd_cases.bits_per_symbol(case.mod)
    out = []
    for e in res:
        hs = case.h[e // dsd_cases.GROUP_RES] @ symbols
        sigma2 = float(case.sigma2[e // dsd_cases.RES_PER_PRB])
        metric = np.sum(np.abs(case.y[e][:, None] - hs) ** 2, axis=0) / sigma2
        cand_bits = ((index[:, :, None] >> np.arange(q)[None, None, :]) & 1).reshape(index.shape[0], -1)
        p = prior[e]
        metric = metric + np.sum(np.where(cand_bits == 1, np.maximum(p, 0.0), np.maximum(-p, 0.0)), axis=1)
        out.append([metric[cand_bits[:, i] == 1].min() - metric[cand_bits[:, i] == 0].min()
                    for i in range(cand_bits.shape[1])])
    return np.array(out)


def write_apri_case(case, folder, apri_bytes, apri_scale, t1, b):
    """The BER test's case folder with APRI set, the a-priori bytes in apri.hex (one RE
    per line, byte 0 lowest) and the same bytes as a-priori stream beats in apri_beats.hex."""
    case.write(folder, dsd_cases.SEQ, t1, b, dsd_cases.LLR_SCALE, dsd_cases.LMAX)
    words = case.descriptor(dsd_cases.SEQ, t1, b, dsd_cases.LLR_SCALE, dsd_cases.LMAX)
    words[0] |= 1 << 16
    words[5] |= (apri_scale & 0xFF) << 16
    with open(os.path.join(folder, "desc.hex"), "w") as f:
        for w in words:
            f.write(f"{w:08x}\n")
    with open(os.path.join(folder, "apri.hex"), "w") as f:
        for row in apri_bytes:
            line = 0
            for i, b in enumerate(row):
                line |= (int(b) & 0xFF) << (8 * i)
            f.write(f"{line:0{2 * len(row)}x}\n")
    write_apri_beats(folder, apri_beats(apri_bytes, dsd_cases.SEQ))


def apri_beats(apri_bytes, seq):
    """The a-priori packet of one job, packed as its LLR packet is: the REs' bytes in
    stream order, sixteen to a beat from byte 0. Returns (tdata, tkeep, tuser, tlast)
    per beat, with the start bit and SEQ in tuser on the first beat only."""
    flat = [int(b) & 0xFF for row in apri_bytes for b in row]
    beats = []
    for base in range(0, len(flat), 16):
        chunk = flat[base:base + 16]
        data = 0
        for i, b in enumerate(chunk):
            data |= b << (8 * i)
        keep = (1 << len(chunk)) - 1
        user = (1 | ((seq & 0xFFFF) << 1)) if base == 0 else 0
        beats.append((data, keep, user, base + 16 >= len(flat)))
    return beats


def write_apri_beats(folder, beats):
    """apri_beats.hex: one beat per line, {tuser[16:0], tlast, tkeep[15:0], tdata[127:0]}."""
    with open(os.path.join(folder, "apri_beats.hex"), "w") as f:
        for data, keep, user, last in beats:
            word = (user << 145) | (int(last) << 144) | (keep << 128) | data
            f.write(f"{word:041x}\n")


def read_model(path, case):
    """Output bytes and a-posteriori bits (the signs of L_D) per RE from the model's apri_case."""
    llr = []
    labels = []
    with open(path) as f:
        for line in f:
            data, words = line.split()
            row = bytes.fromhex(data)[::-1]
            llr.append(np.frombuffer(row, dtype=np.int8).astype(np.int64))
            labels.append(int(words, 16))
    if len(llr) != case.res:
        raise SystemExit(f"{path}: {len(llr)} REs, expected {case.res}")
    words = np.array(labels, dtype=np.int64)
    per_layer = np.stack([(words >> (8 * l)) & 0xFF for l in range(case.nt)], axis=1)
    return np.array(llr), per_layer


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--model", required=True, help="the model's apri_case program")
    parser.add_argument("--out", required=True, help="folder for the case folders")
    parser.add_argument("--groups", type=int, default=0,
                        help="channel groups of the BER case to use (0 for all 5,040)")
    parser.add_argument("--apri-scale", type=int, default=APRI_SCALE)
    parser.add_argument("--t1", type=int, default=dsd_cases.T1, help="stage-1 cap of the descriptor")
    parser.add_argument("--b", default=",".join(str(b) for b in dsd_cases.B),
                        help="counter-hypothesis counts b_1 to b_4")
    parser.add_argument("--rules", default=",".join(r for r, _ in RULES),
                        help="settings of the model's a-priori rules to run, from " +
                        ", ".join(r for r, _ in RULES))
    parser.add_argument("--snr-file", default=os.path.join(
        os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases", "ber_snr.txt"))
    args = parser.parse_args()

    case = dsd_cases.Case(4, 1, 7, 240, dsd_cases.read_snr(args.snr_file), dsd_cases.BER_SEED)
    if args.groups:
        case.h = case.h[:args.groups]
        case.y = case.y[:args.groups * dsd_cases.GROUP_RES]
        case.labels = case.labels[:args.groups * dsd_cases.GROUP_RES]
        case.prb_count = args.groups // dsd_cases.GROUPS_PER_PRB
        case.sym_count = 1
        if args.groups % dsd_cases.GROUPS_PER_PRB or case.prb_count > 273:
            raise SystemExit("--groups must be a multiple of 3 up to 819")
    budget = [int(b) for b in args.b.split(",")]
    if len(budget) != 4:
        raise SystemExit("--b takes four counts")
    names = dict(RULES)
    rules = args.rules.split(",")
    if any(r not in names for r in rules):
        raise SystemExit(f"--rules takes {', '.join(names)}")
    bits = bit_matrix(case)
    lmax = dsd_cases.LMAX / 64.0
    scale = dsd_cases.LLR_SCALE / 16.0
    print(f"{case.res} REs of 4x4 16-QAM at {case.snr_db:.2f} dB, T1 = {args.t1}, b = {budget}, "
          f"Lmax = {lmax:g}, APRI_SCALE = {args.apri_scale}")
    # the J-function inverse and the vectorised search against the direct one
    for info in INFO_POINTS:
        if abs(float(j_function(j_inverse(info))) - info) > 1e-9:
            raise SystemExit(f"J-function inverse fails at {info}")
    check_rng = np.random.default_rng(APRI_SEED - 1)
    few = case.res if case.res < 16 else 16
    sub = dsd_cases.Case(4, 1, 1, 1, case.snr_db, dsd_cases.BER_SEED)
    sub.h = case.h[:few // dsd_cases.GROUP_RES]
    sub.y = case.y[:few]
    sub.labels = case.labels[:few]
    sub.sigma2 = case.sigma2
    trial = 4.0 * check_rng.standard_normal((few, bits.shape[1]))
    trial[::3] = 0.0
    fast, _ = maxlog_map(sub, trial, lmax)
    slow = maxlog_map_direct(sub, trial, range(few))
    if not np.allclose(fast, slow, atol=1e-6 * (1.0 + np.abs(slow))):
        raise SystemExit("vectorised max-log MAP differs from the direct search")

    print("I_E is the time-average estimate, (h) the joint-histogram estimate over the byte values, "
          "and the a-posteriori BER counts the signs of L_D")
    q = dsd_cases.bits_per_symbol(case.mod)
    for n, info in enumerate(INFO_POINTS):
        rng = np.random.default_rng(APRI_SEED + n)
        apri_bytes = to_bytes(draw_priors(rng, bits, info), args.apri_scale)
        prior = from_bytes(apri_bytes, args.apri_scale)
        folder = os.path.join(args.out, f"apri_{int(round(info * 100)):02d}")
        write_apri_case(case, folder, apri_bytes, args.apri_scale, args.t1, budget)

        llr_d, llr_e = maxlog_map(case, prior, lmax)
        float_post = (llr_d < 0).astype(np.int64)
        # the floating-point L_E rounded as the block's bytes are, magnitude at least 1 with L_D's sign
        float_bytes = np.minimum(np.floor(np.abs(llr_e) * scale + 0.5), 127.0) * np.sign(llr_e)
        float_bytes = np.where(float_bytes == 0, np.where(llr_d < 0, -1.0, 1.0), float_bytes) / scale
        print(f"\nI_A {info:.1f}: {mutual_information(prior, bits):.4f} of the bytes, "
              f"sign BER of L_A {np.mean((prior < 0) != bits.astype(bool)):.5f}")
        print(f"  {'':34} {'I_E':>6} {'(h)':>8} {'post BER':>9} {'S1 caps':>8} {'S2 caps':>8} {'visits':>7}")
        print(f"  {'exhaustive max-log MAP, float':34} {mutual_information(llr_e, bits):6.4f} "
              f"{empirical_information(float_bytes, bits):8.4f} {np.mean(float_post != bits):9.5f}")
        print(f"  {'the same, L_E rounded to bytes':34} {mutual_information(float_bytes, bits):6.4f}")
        for rule in rules:
            out_hex = os.path.join(folder, f"model_{rule}.hex")
            run = subprocess.run([args.model, folder, os.path.join(folder, "apri.hex"), out_hex, "--rules", rule],
                                 check=True, capture_output=True, text=True)
            counts = [float(x) for x in re.findall(
                r"mean visits ([0-9.]+), ([0-9]+) stage-1 cap hits, ([0-9]+) stage-2 cap hits", run.stdout)[0]]
            model_bytes, model_post = read_model(out_hex, case)
            post = ((model_post[:, :, None] >> np.arange(q)[None, None, :]) & 1).reshape(case.res, -1)
            print(f"  {'model, ' + names[rule]:34} {mutual_information(model_bytes / scale, bits):6.4f} "
                  f"{empirical_information(model_bytes, bits):8.4f} {np.mean(post != bits):9.5f} "
                  f"{int(counts[1]):8d} {int(counts[2]):8d} {counts[0]:7.2f}", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
