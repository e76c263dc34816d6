"""Interference-mode stimulus for the classifier and symbol targets."""

import os

import numpy as np

import classify_float
from dsd_cases import (GROUP_RES, GROUPS_PER_PRB, NR_CODE, RES_PER_PRB, bits_per_symbol,
                       constellation, quantise, rayleigh, write_streams)

# The setting of the thesis, section 4.2: NS = NI = 2 at equal power, 16-QAM
# desired, each interferer QPSK or 16-QAM with equal probability, 16 to 19 dB
CLASSIFIER_SEED = 20261222
SYMBOL_SEED = 20261223
SEQ = 0x0202
T1 = 20
B = [4, 4, 4, 4]
LLR_SCALE = 16
LMAX = 20 * 64
VOTE_N = 16
VBIAS = 6
GROUP_PRBS = 2
QPSK_16QAM = 0b0011


class IntfCase:
    """One interference job: desired layers of known modulation and interferers
    whose modulation is drawn per classification group from their candidate
    sets. snr_db gives one SNR per symbol, per receive antenna over all layers."""

    def __init__(self, desired_mods, cand, sym_count, prb_count, snr_db, seed, group_prbs,
                 vote_n, vbias, amp=2048.0, nr=4):
        self.nr = nr
        self.desired_mods = list(desired_mods)
        self.cand = list(cand)
        self.ns = len(desired_mods)
        self.ni = len(cand)
        self.nt = self.ns + self.ni
        self.sym_count = sym_count
        self.prb_count = prb_count
        self.group_prbs = group_prbs
        self.vote_n = vote_n
        self.vbias = vbias
        rng = np.random.default_rng(seed)
        prbs = sym_count * prb_count
        groups = prbs * GROUPS_PER_PRB
        res = groups * GROUP_RES

        # interferer modulation of every classification group
        group_of_prb = []
        count = 0
        for _ in range(sym_count):
            for p in range(prb_count):
                if p % group_prbs == 0:
                    count += 1
                group_of_prb.append(count - 1)
        self.group_mods = np.array(
            [[rng.choice(classify_float.candidates(c)) for c in self.cand] for _ in range(count)])
        re_group = np.repeat(np.array(group_of_prb), RES_PER_PRB)
        self.layer_mods = np.zeros((res, self.nt), dtype=np.int64)
        for l in range(self.ns):
            self.layer_mods[:, l] = self.desired_mods[l]
        for i in range(self.ni):
            self.layer_mods[:, self.ns + i] = self.group_mods[re_group, i]

        # channel per group of four subcarriers, quantised
        h = rayleigh(rng, groups, self.nt, 0.0, nr) * amp
        self.h_re, self.h_im = quantise(h)
        self.h = self.h_re + 1j * self.h_im

        # labels and symbols of each layer in its own modulation
        self.labels = np.zeros((res, self.nt), dtype=np.int64)
        x = np.zeros((res, self.nt), dtype=complex)
        for m in range(4):
            points = constellation(m)
            for l in range(self.nt):
                rows = self.layer_mods[:, l] == m
                self.labels[rows, l] = rng.integers(0, 1 << bits_per_symbol(m), size=rows.sum())
                x[rows, l] = points[self.labels[rows, l]]

        # noise per symbol
        snr = np.broadcast_to(np.asarray(snr_db, dtype=float), (sym_count,))
        noise_var = self.nt * amp * amp / (10.0 ** (snr / 10.0))
        self.sigma2 = np.repeat(np.maximum(1, np.round(noise_var)).astype(np.int64), prb_count)
        re_noise = np.repeat(noise_var, prb_count * RES_PER_PRB)
        n = (rng.standard_normal((res, nr)) + 1j * rng.standard_normal(
            (res, nr))) * np.sqrt(re_noise / 2.0)[:, None]
        h_of_re = np.repeat(self.h, GROUP_RES, axis=0)
        y = np.einsum("erl,el->er", h_of_re, x) + n
        self.y_re, self.y_im = quantise(y)
        self.y = self.y_re + 1j * self.y_im

    @property
    def res(self):
        return self.labels.shape[0]

    def descriptor(self, seq, t1, b, llr_scale, lmax):
        words = [0] * 16
        words[0] = seq & 0xFFFF
        words[1] = self.nt | (self.ns << 4) | (self.ni << 8) | (NR_CODE[self.nr] << 10)
        for l in range(self.ns):
            words[1] |= self.desired_mods[l] << (16 + 2 * l)
        for i in range(self.ni):
            words[1] |= self.cand[i] << (24 + 4 * i)
        words[2] = (self.sym_count << 4) | (self.prb_count << 17)
        words[3] = t1 | (llr_scale << 24)
        for i, count in enumerate(b):
            words[3] |= count << (8 + 4 * i)
        words[4] = lmax | (self.vote_n << 16) | (self.vbias << 24)
        words[5] = self.group_prbs
        return words

    def write(self, folder, seq, t1, b, llr_scale, lmax, groups=None):
        """desc.hex, chan.hex, rx.hex and bits.hex as dsd_cases.Case writes them,
        and cls.hex with one line per classification group when groups is given:
        floating-point decisions in [1:0] and [3:2], the modulations sent in [5:4]
        and [7:6], the voters in [15:8] and V_i(m) in bits 16 + 6(4i + m) up."""
        os.makedirs(folder, exist_ok=True)
        with open(os.path.join(folder, "desc.hex"), "w") as f:
            for w in self.descriptor(seq, t1, b, llr_scale, lmax):
                f.write(f"{w:08x}\n")
        write_streams(folder, self, seq)
        with open(os.path.join(folder, "bits.hex"), "w") as f:
            for e in range(self.res):
                word = 0
                for l in range(self.nt):
                    word |= int(self.labels[e, l]) << (8 * l)
                f.write(f"{word:08x}\n")
        if groups is not None:
            with open(os.path.join(folder, "cls.hex"), "w") as f:
                for g in groups:
                    line = g["voters"] << 8
                    for i in range(self.ni):
                        line |= g["decision"][i] << (2 * i)
                        line |= g["sent"][i] << (4 + 2 * i)
                        for m in range(4):
                            line |= int(g["votes"][i][m]) << (16 + 6 * (4 * i + m))
                    f.write(f"{line:016x}\n")


def classifier_case(out, symbols=8, prbs=273, nr=4):
    """The classifier target: SNR from 16 to 19 dB across the symbols."""
    snr = np.linspace(16.0, 19.0, symbols)
    case = IntfCase([1, 1], [QPSK_16QAM, QPSK_16QAM], symbols, prbs, snr, CLASSIFIER_SEED,
                    GROUP_PRBS, VOTE_N, VBIAS, nr=nr)
    classify_float.check_rule()

    # a few REs through the plain search as well
    for e in (0, 1, 777, case.res - 1):
        fast = classify_float.ml_interferer_mods(case.h[e // GROUP_RES], case.y[e:e + 1],
                                                 case.desired_mods, case.cand)[0].tolist()
        slow = classify_float.ml_direct(case.h[e // GROUP_RES], case.y[e], case.desired_mods,
                                        case.cand)
        if fast != slow:
            raise SystemExit(f"RE {e}: extended ML gives {fast} and {slow} in its two forms")
    groups = classify_float.classify(case)
    case.write(out, SEQ, T1, B, LLR_SCALE, LMAX, groups)
    right = sum(g["decision"][i] == g["sent"][i] for g in groups for i in range(case.ni))
    print(f"classifier case: NR = {nr}, {len(groups)} groups, {case.res} REs, snr_db {snr[0]:.1f} to "
          f"{snr[-1]:.1f}, floating-point decisions equal to the modulation sent "
          f"{right} of {len(groups) * case.ni}")


def symbol_case(out):
    """One 273-PRB symbol in interference mode at 18 dB."""
    case = IntfCase([1, 1], [QPSK_16QAM, QPSK_16QAM], 1, 273, 18.0, SYMBOL_SEED, GROUP_PRBS,
                    VOTE_N, VBIAS)
    case.write(out, SEQ, T1, B, LLR_SCALE, LMAX)
    print(f"intf_symbol case: {case.res} REs")
