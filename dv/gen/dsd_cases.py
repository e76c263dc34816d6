#!/usr/bin/env python3
"""Rayleigh MIMO stimulus for the Doune-SD BER, slot and classifier tests."""

import argparse
import itertools
import os
import sys

import numpy as np
from py3gpp import nrSymbolModulate

MOD_NAMES = ["QPSK", "16QAM", "64QAM", "256QAM"]
RES_PER_PRB = 12
GROUP_RES = 4
GROUPS_PER_PRB = 3
RX_PER_BEAT = 4
NR_CODE = {4: 0, 8: 1}
CHAN_HEADER_NR_BIT = 33


def bits_per_symbol(mod):
    return 2 * (mod + 1)


def constellation(mod):
    """Unit-power points of a modulation, indexed by the label b0 b1 ... as an integer
    with b0 in bit 0."""
    q = bits_per_symbol(mod)
    labels = np.arange(1 << q)
    bits = ((labels[:, None] >> np.arange(q)[None, :]) & 1).astype(np.int8)
    return nrSymbolModulate(bits.reshape(-1), MOD_NAMES[mod]).reshape(-1)


def rayleigh(rng, count, nt, corr, nr=4):
    """count channels of nr x nt, unit-power entries, exponential correlation
    corr at both ends (0 gives i.i.d.)."""
    g = (rng.standard_normal((count, nr, nt)) +
         1j * rng.standard_normal((count, nr, nt))) / np.sqrt(2.0)
    if corr == 0.0:
        return g
    def root(n):
        r = corr ** np.abs(np.subtract.outer(np.arange(n), np.arange(n)))
        w, v = np.linalg.eigh(r)
        return v @ np.diag(np.sqrt(np.maximum(w, 0.0))) @ v.conj().T
    return root(nr) @ g @ root(nt)


def quantise(values):
    """Round to the signed 16-bit grid, saturating."""
    re = np.clip(np.round(values.real), -32768, 32767).astype(np.int64)
    im = np.clip(np.round(values.imag), -32768, 32767).astype(np.int64)
    return re, im


class Case:
    """One job of stimulus: nt layers of one modulation over sym_count x prb_count PRBs,
    received on nr antennas."""

    def __init__(self, nt, mod, sym_count, prb_count, snr_db, seed, amp=2048.0, corr=0.0,
                 declared_snr_db=None, nr=4):
        self.nt = nt
        self.nr = nr
        self.mod = mod
        self.sym_count = sym_count
        self.prb_count = prb_count
        self.snr_db = snr_db
        self.amp = amp
        rng = np.random.default_rng(seed)
        prbs = sym_count * prb_count
        groups = prbs * GROUPS_PER_PRB
        res = groups * GROUP_RES
        points = constellation(mod)
        q = bits_per_symbol(mod)

        # channel per group of four subcarriers, quantised
        h = rayleigh(rng, groups, nt, corr, nr) * amp
        self.h_re, self.h_im = quantise(h)
        self.h = self.h_re + 1j * self.h_im

        # labels, symbols and noise; SNR is per receive antenna
        self.labels = rng.integers(0, 1 << q, size=(res, nt))
        x = points[self.labels]
        noise_var = nt * amp * amp / (10.0 ** (snr_db / 10.0))
        declared = noise_var if declared_snr_db is None else nt * amp * amp / (
            10.0 ** (declared_snr_db / 10.0))
        self.sigma2 = np.full(prbs, max(1, int(round(declared))), dtype=np.int64)
        n = (rng.standard_normal((res, nr)) +
             1j * rng.standard_normal((res, nr))) * np.sqrt(noise_var / 2.0)
        h_of_re = np.repeat(self.h, GROUP_RES, axis=0)
        y = np.einsum("erl,el->er", h_of_re, x) + n
        self.y_re, self.y_im = quantise(y)
        self.y = self.y_re + 1j * self.y_im

    @property
    def res(self):
        return self.labels.shape[0]

    def label_words(self, labels):
        words = np.zeros(labels.shape[0], dtype=np.int64)
        for l in range(self.nt):
            words |= labels[:, l].astype(np.int64) << (8 * l)
        return words

    def descriptor(self, seq, t1, b, llr_scale, lmax):
        words = [0] * 16
        words[0] = seq & 0xFFFF
        words[1] = self.nt | (self.nt << 4) | (NR_CODE[self.nr] << 10)
        for l in range(4):
            words[1] |= self.mod << (16 + 2 * l)
        words[2] = (self.sym_count << 4) | (self.prb_count << 17)
        words[3] = t1 | (llr_scale << 24)
        for i, count in enumerate(b):
            words[3] |= count << (8 + 4 * i)
        words[4] = lmax
        return words

    def write(self, folder, seq, t1, b, llr_scale, lmax, ml_labels=None):
        """Hex files for $readmemh, one stream beat per line: desc.hex (16 words),
        chan.hex (header and matrix beats), rx.hex (NR/4 beats per RE), bits.hex
        and ml.hex (one RE per line, layer l in bits 8l and up)."""
        os.makedirs(folder, exist_ok=True)
        with open(os.path.join(folder, "desc.hex"), "w") as f:
            for w in self.descriptor(seq, t1, b, llr_scale, lmax):
                f.write(f"{w:08x}\n")
        write_streams(folder, self, seq)
        with open(os.path.join(folder, "bits.hex"), "w") as f:
            for w in self.label_words(self.labels):
                f.write(f"{int(w):08x}\n")
        if ml_labels is not None:
            with open(os.path.join(folder, "ml.hex"), "w") as f:
                for w in self.label_words(ml_labels):
                    f.write(f"{int(w):08x}\n")


def word32(re, im):
    return ((int(im) & 0xFFFF) << 16) | (int(re) & 0xFFFF)


def write_streams(folder, case, seq):
    """chan.hex and rx.hex of a case with h_re, h_im, y_re, y_im, sigma2 and nr.
    The NR bit goes on every header and on no sample beat, since the sample
    start bit and its TUSER are the testbench's to set."""
    nr_bit = NR_CODE[case.nr] << CHAN_HEADER_NR_BIT
    with open(os.path.join(folder, "chan.hex"), "w") as f:
        for p in range(case.sym_count * case.prb_count):
            header = int(case.sigma2[p]) | ((seq & 0xFFFF) << 48) | nr_bit
            f.write(f"{header:032x}\n")
            for g in range(p * GROUPS_PER_PRB, (p + 1) * GROUPS_PER_PRB):
                for r in range(case.nr):
                    beat = 0
                    for l in range(case.nt):
                        beat |= word32(case.h_re[g, r, l], case.h_im[g, r, l]) << (32 * l)
                    f.write(f"{beat:032x}\n")
    with open(os.path.join(folder, "rx.hex"), "w") as f:
        for e in range(case.res):
            for first in range(0, case.nr, RX_PER_BEAT):
                beat = 0
                for r in range(RX_PER_BEAT):
                    beat |= word32(case.y_re[e, first + r], case.y_im[e, first + r]) << (32 * r)
                f.write(f"{beat:032x}\n")


def candidate_set(nt, mod):
    """Every NT-tuple of constellation points, with the label of each layer."""
    points = constellation(mod)
    count = points.size
    index = np.array(list(itertools.product(range(count), repeat=nt)), dtype=np.int64)
    return points[index].T, index


def ml_detect(case, batch_groups=32):
    """Exhaustive floating-point ML over the quantised H and y. Returns per RE and
    layer the label that minimises |y - Hx|^2, which is also the sign decision of
    the max-log LLRs. The metric is expanded as x^H G x - 2 Re(z^H x) with
    G = H^H H and z = H^H y, so the quadratic part is built once per group from
    per-layer tables and every candidate tuple is still scored."""
    points = constellation(case.mod)
    count = points.size
    nt = case.nt
    labels = np.zeros((case.res, nt), dtype=np.int64)
    groups = case.h.shape[0]
    for start in range(0, groups, batch_groups):
        stop = min(start + batch_groups, groups)
        n = stop - start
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
        y = case.y[start * GROUP_RES:stop * GROUP_RES].reshape(n, GROUP_RES, case.nr)
        z = np.einsum("grl,ger->gel", np.conj(h), y)
        metric = np.broadcast_to(quad[:, None], (n, GROUP_RES) + (count,) * nt).copy()
        for l in range(nt):
            shape = [n, GROUP_RES] + [1] * nt
            shape[2 + l] = count
            metric -= 2.0 * np.real(np.conj(z[:, :, l, None]) * points[None, None, :]).reshape(shape)
        best = np.argmin(metric.reshape(n * GROUP_RES, -1), axis=1)
        labels[start * GROUP_RES:stop * GROUP_RES] = np.stack(
            np.unravel_index(best, (count,) * nt), axis=1)
    return labels


def ml_detect_direct(case, res):
    """Plain |y - Hx|^2 over every candidate for a few REs, to cross-check ml_detect."""
    symbols, index = candidate_set(case.nt, case.mod)
    out = []
    for e in res:
        hs = case.h[e // GROUP_RES] @ symbols
        dist = np.sum(np.abs(case.y[e][:, None] - hs) ** 2, axis=0)
        out.append(index[np.argmin(dist)])
    return np.array(out)


def maxlog_llr(case, noise_var, res=None):
    """Max-log LLRs of chosen REs (all by default), positive favouring bit 0, in the
    order layer 0 b0 first. Slow: meant for spot checks, not for the BER run."""
    symbols, index = candidate_set(case.nt, case.mod)
    q = bits_per_symbol(case.mod)
    res = range(case.res) if res is None else res
    out = []
    for e in res:
        hs = case.h[e // GROUP_RES] @ symbols
        dist = np.sum(np.abs(case.y[e][:, None] - hs) ** 2, axis=0) / noise_var
        llr = []
        for l in range(case.nt):
            for bit in range(q):
                ones = ((index[:, l] >> bit) & 1).astype(bool)
                llr.append(np.min(dist[ones]) - np.min(dist[~ones]))
        out.append(llr)
    return np.array(out)


def bit_errors(case, labels):
    diff = np.bitwise_xor(labels, case.labels)
    total = 0
    for bit in range(bits_per_symbol(case.mod)):
        total += int(np.sum((diff >> bit) & 1))
    return total, case.res * case.nt * bits_per_symbol(case.mod)


def read_snr(path):
    with open(path) as f:
        for line in f:
            if line.startswith("snr_db"):
                return float(line.split("=")[1])
    raise SystemExit(f"no snr_db line in {path}")


# Fixed settings of the target tests
BER_SEED = 20261220
SLOT_SEED = 20261221
SEQ = 0x0101
T1 = 20
B = [4, 4, 4, 4]
# a second operating point of the BER test at the same cap of 60
T1_LONG = 40
B_LONG = [2, 2, 2, 2]
LLR_SCALE = 16
LMAX = 20 * 64
# large enough that no counter path is ever abandoned, so every RE spends its cap
LMAX_NO_PRUNE = 1000 * 64


def default_snr_file(nr):
    name = "ber_snr.txt" if nr == 4 else f"ber_snr_nr{nr}.txt"
    return os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases", name)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("kind", choices=["ber", "ber_t40", "slot", "slot_cap", "classifier",
                                         "intf_symbol", "ber_nr8", "slot_nr8", "classifier_nr8"])
    parser.add_argument("--out", required=True, help="case folder to write")
    parser.add_argument("--snr-file", default=None,
                        help="operating point (default: ber_snr.txt, or ber_snr_nr8.txt at NR = 8)")
    # Stage 1 can end early at low SNR. The run that should spend every RE's
    # cap therefore uses correlated antennas and headers that claim a sigma^2
    # far below the real noise. With the ML metric the model's ber_case gives
    # a mean of 59.99 visits of 60 there, with 1,274 of 39,312 REs erased.
    parser.add_argument("--cap-snr", type=float, default=10.0,
                        help="real SNR of the slot run in which every RE reaches its cap")
    parser.add_argument("--cap-declared-snr", type=float, default=25.0,
                        help="SNR that the headers' sigma^2 claims in that run")
    parser.add_argument("--cap-corr", type=float, default=0.9,
                        help="antenna correlation of the slot run at the cap")
    parser.add_argument("--symbols", type=int, default=12,
                        help="OFDM symbols of a slot case (12 for the target)")
    args = parser.parse_args()

    kind = args.kind
    nr = 8 if kind.endswith("_nr8") else 4
    kind = kind[:-len("_nr8")] if nr == 8 else kind

    if kind in ("classifier", "intf_symbol"):
        import intf_cases
        if kind == "classifier":
            intf_cases.classifier_case(args.out, nr=nr)
        else:
            intf_cases.symbol_case(args.out)
        return 0

    snr = read_snr(args.snr_file or default_snr_file(nr))
    if kind in ("ber", "ber_t40"):
        # 7 symbols of 240 PRBs: 20,160 REs of NR x 4 16-QAM, the same REs for both budgets
        t1, b = (T1, B) if kind == "ber" else (T1_LONG, B_LONG)
        case = Case(4, 1, 7, 240, snr, BER_SEED, nr=nr)
        ml = ml_detect(case)
        spots = [0, 1, 777, case.res - 1]
        if not np.array_equal(ml[spots], ml_detect_direct(case, spots)):
            raise SystemExit("exhaustive ML differs between its two forms")
        errors, bits = bit_errors(case, ml)
        case.write(args.out, SEQ, t1, b, LLR_SCALE, LMAX, ml_labels=ml)
        print(f"{args.kind} case: snr_db={snr:.3f} res={case.res} ml_ber={errors / bits:.6f} "
              f"t1={t1} b={b}")
    else:
        # a full slot: 12 data symbols of 273 PRBs, four 64-QAM layers
        at_cap = kind == "slot_cap"
        case_snr = args.cap_snr if at_cap else snr
        case = Case(4, 2, args.symbols, 273, case_snr, SLOT_SEED,
                    corr=args.cap_corr if at_cap else 0.0,
                    declared_snr_db=args.cap_declared_snr if at_cap else None, nr=nr)
        case.write(args.out, SEQ, T1, B, LLR_SCALE, LMAX_NO_PRUNE if at_cap else LMAX)
        print(f"slot case: snr_db={case_snr:.3f} res={case.res}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
