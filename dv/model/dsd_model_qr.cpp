// Regularized sorted LDL decomposition of one channel group
#include <algorithm>

#include "dsd_model.h"

namespace dsd {
namespace {

int bitlen(int64_t x) {
  int n = 0;
  while (x > 0) {
    n++;
    x >>= 1;
  }
  return n;
}

int64_t shl(int64_t x, int s) { return x * (int64_t(1) << s); }

// Left shift for a positive amount, floor right shift for a negative one
int64_t shift_left(int64_t x, int s) { return s >= 0 ? shl(x, s) : x >> -s; }

int64_t rnd(int64_t x, int s) {
  // Every value here is below 2^62 in magnitude, so a longer shift rounds to 0
  if (s > 62) return 0;
  if (s > 0) return (x + (int64_t(1) << (s - 1))) >> s;
  if (s == 0) return x;
  return shl(x, -s);
}

struct Sat {
  bool hit = false;
  int64_t operator()(int64_t x, int width) {
    int64_t hi = (int64_t(1) << (width - 1)) - 1;
    int64_t lo = -(int64_t(1) << (width - 1));
    int64_t v = std::min(std::max(x, lo), hi);
    if (v != x) hit = true;
    return v;
  }
};

void norm(int64_t x, int64_t& m, int& e) {
  int len = bitlen(x);
  m = len <= 16 ? shl(x, 16 - len) : x >> (len - 16);
  e = len - 16;
}

int64_t recip(int64_t m) {
  int64_t rho = 0;
  for (int bit = 15; bit >= 0; bit--) {
    int64_t trial = rho | (int64_t(1) << bit);
    if (trial * trial * m <= (int64_t(1) << 46)) rho = trial;
  }
  return (rho * rho) >> 15;
}

Cplx cmul(const Cplx& a, const Cplx& b) {
  return Cplx{a.re * b.re - a.im * b.im, a.re * b.im + a.im * b.re};
}

Cplx conj(const Cplx& a) { return Cplx{a.re, -a.im}; }

constexpr int kExp[4] = {0, 1, 2, 3};
constexpr int64_t kAbar[4] = {46341, 41449, 40450, 40211};
constexpr int64_t kBeta[4] = {32768, 26214, 24966, 24672};

}  // namespace

QrOut qr(const Group& group, const JobCfg& cfg, int ill_cond) {
  QrOut out;
  out.slot = group.slot;
  out.last = group.last;
  out.nr8 = group.nr8;
  out.symbol = group.symbol;
  out.prb = group.prb;
  out.sub = group.sub;
  out.erase = group.erase;
  if (group.sigma2 == 0 || group.erase != 0) return out;

  const int n = std::min(std::max(cfg.nt, 1), kMaxLayers);
  const int nr = rx_count(group.nr8);
  const int64_t sigma2 = group.sigma2;
  const int ill = ill_cond & 0xFFFF;
  Sat sat;

  // Interferer layers fold with their finest candidate and always take the modified order
  const bool interference = cfg.ni > 0;
  const bool modified = cfg.order_modified || interference;
  int fold[kMaxLayers] = {};
  for (int l = 0; l < n; l++) {
    fold[l] = cfg.mod[l] & 3;
    int i = l - cfg.ns;
    if (interference && i >= 0 && i < std::min(cfg.ni, 2) && (cfg.cand[i] & 0xF) != 0) {
      for (int m = 3; m >= 0; m--) {
        if ((cfg.cand[i] >> m) & 1) {
          fold[l] = m;
          break;
        }
      }
    }
  }

  // Scaled channel
  int b = 15;
  for (int r = 0; r < nr; r++) {
    for (int l = 0; l < n; l++) {
      for (int64_t x : {group.h[r][l].re, group.h[r][l].im}) {
        int nb = x >= 0 ? 15 - bitlen(x) : 15 - bitlen(-x - 1);
        b = std::min(b, nb);
      }
    }
  }
  int e_mod[kMaxLayers] = {};
  int k0 = 3;
  for (int l = 0; l < n; l++) {
    e_mod[l] = kExp[fold[l]];
    k0 = std::min(k0, e_mod[l]);
  }
  const int c = b + k0;
  Cplx hs[kMaxRx][kMaxLayers];
  for (int r = 0; r < nr; r++) {
    for (int l = 0; l < n; l++) {
      int64_t abar = kAbar[fold[l]];
      int s = 16 + e_mod[l] - k0;
      hs[r][l].re = rnd(shl(group.h[r][l].re, b) * abar, s);
      hs[r][l].im = rnd(shl(group.h[r][l].im, b) * abar, s);
    }
  }

  // Regularized Gram matrix, upper triangle
  Cplx a[kMaxLayers][kMaxLayers];
  for (int l = 0; l < n; l++) {
    for (int m = l; m < n; m++) {
      Cplx sum;
      for (int r = 0; r < nr; r++) {
        Cplx p = cmul(conj(hs[r][l]), hs[r][m]);
        sum.re += p.re;
        sum.im += p.im;
      }
      a[l][m] = sum;
    }
  }
  int64_t v[kMaxLayers] = {};
  int64_t peak = 0;
  for (int l = 0; l < n; l++) {
    int64_t beta = kBeta[fold[l]];
    v[l] = shift_left(sigma2 * beta, 2 * c - 2 * e_mod[l] - 16);
    peak = std::max(peak, a[l][l].re + v[l]);
  }
  const int lg = bitlen(peak);
  const int z = 30 - lg;
  Cplx g[kMaxLayers][kMaxLayers];
  int64_t vhat[kMaxLayers] = {};
  for (int l = 0; l < n; l++) {
    g[l][l].re = shift_left(a[l][l].re + v[l], z);
    g[l][l].im = 0;
    for (int m = l + 1; m < n; m++) {
      g[l][m].re = shift_left(a[l][m].re, z);
      g[l][m].im = shift_left(a[l][m].im, z);
    }
    vhat[l] = shift_left(v[l], z);
  }
  auto g_at = [&](int row, int col) { return row <= col ? g[row][col] : conj(g[col][row]); };

  // Sorted decomposition
  bool in_set[kMaxLayers] = {};
  for (int l = 0; l < n; l++) in_set[l] = true;
  bool ill_hit = false;
  int64_t d[kMaxLayers] = {};
  int64_t delta[kMaxLayers] = {};
  int64_t q[kMaxLayers] = {};
  int e_lvl[kMaxLayers] = {};
  Cplx ubar[kMaxLayers][kMaxLayers];
  for (int k = 0; k < n; k++) {
    int p = -1;
    for (int l = 0; l < n; l++) {
      if (!in_set[l]) continue;
      if (modified && k < cfg.ns && l >= cfg.ns) continue;
      if (p < 0 || g[l][l].re < g[p][p].re) p = l;
    }
    // A modified order with NS outside 1 to NT leaves no candidate
    if (p < 0)
      for (int l = 0; l < n && p < 0; l++)
        if (in_set[l]) p = l;
    out.perm[k] = p;
    in_set[p] = false;

    // An interferer level that fails the test is dropped instead of erasing the group
    if (256 * g[p][p].re <= (256 + int64_t(ill)) * vhat[p]) {
      if (interference && k >= cfg.ns)
        out.drop[k] = true;
      else
        ill_hit = true;
    }

    d[k] = std::max<int64_t>(g[p][p].re, 1);
    delta[k] = g[p][p].re - vhat[p];
    int64_t mant = 0;
    norm(d[k], mant, e_lvl[k]);
    q[k] = recip(mant);

    for (int j = 0; j < n; j++) {
      if (!in_set[j]) continue;
      if (out.drop[k]) {
        ubar[k][j] = Cplx();
        continue;
      }
      Cplx gpj = g_at(p, j);
      ubar[k][j].re = sat(rnd(gpj.re * q[k], 15 + e_lvl[k]), 22);
      ubar[k][j].im = sat(rnd(gpj.im * q[k], 15 + e_lvl[k]), 22);
    }
    for (int i = 0; i < n; i++) {
      if (!in_set[i]) continue;
      for (int j = i; j < n; j++) {
        if (!in_set[j]) continue;
        Cplx t = cmul(conj(g_at(p, i)), ubar[k][j]);
        g[i][j].re = sat(g[i][j].re - rnd(t.re, 16), 32);
        if (i != j) g[i][j].im = sat(g[i][j].im - rnd(t.im, 16), 32);
      }
    }
  }

  // Triangle and weights
  for (int k = 0; k < n; k++) {
    for (int j = k + 1; j < n; j++) {
      Cplx& r = out.rbar[rbar_index(k, j)];
      r.re = sat(rnd(ubar[k][out.perm[j]].re, 6), 16);
      r.im = sat(rnd(ubar[k][out.perm[j]].im, 6), 16);
    }
  }
  int64_t m_sigma = 0;
  int e_sigma = 0;
  norm(sigma2, m_sigma, e_sigma);
  int64_t q_sigma = recip(m_sigma);
  for (int k = 0; k < n; k++)
    out.weight[k] = int(std::min<int64_t>(rnd(d[k] * q_sigma, 54 + 2 * c + e_sigma - lg), 65535));

  // Level factors
  for (int k = 0; k < n; k++) {
    if (delta[k] < 1) {
      out.factor[k] = 65535;
      continue;
    }
    int64_t m_delta = 0;
    int e_delta = 0;
    norm(delta[k], m_delta, e_delta);
    out.factor[k] = int(std::min<int64_t>(rnd(d[k] * recip(m_delta), 20 + e_delta), 65535));
  }

  // Filter; a dropped row raises no flag
  Cplx e_row[kMaxLayers][kMaxRx];
  Sat dropped_sat;
  for (int k = 0; k < n; k++) {
    Sat& row_sat = out.drop[k] ? dropped_sat : sat;
    for (int r = 0; r < nr; r++) {
      Cplx sum;
      for (int j = 0; j < k; j++) {
        Cplx p = cmul(conj(out.rbar[rbar_index(j, k)]), e_row[j][r]);
        sum.re += p.re;
        sum.im += p.im;
      }
      Cplx h = conj(hs[r][out.perm[k]]);
      e_row[k][r].re = row_sat(h.re - rnd(sum.re, 10), 18);
      e_row[k][r].im = row_sat(h.im - rnd(sum.im, 10), 18);
    }
    Cplx pk[kMaxRx];
    int64_t peak_p = 0;
    for (int r = 0; r < nr; r++) {
      pk[r].re = e_row[k][r].re * q[k];
      pk[r].im = e_row[k][r].im * q[k];
      peak_p = std::max({peak_p, pk[r].re < 0 ? -pk[r].re : pk[r].re, pk[r].im < 0 ? -pk[r].im : pk[r].im});
    }
    int base = lg + e_lvl[k] - c - 9;
    int s = std::min(std::max(base - (bitlen(peak_p) - 14), 0), 63);
    int t = base - s;
    out.filt_exp[k] = s;
    for (int r = 0; r < nr; r++) {
      // A long left shift saturates anyway, so it is cut short to stay in range
      int tt = std::max(t, -20);
      out.filt[k][r].re = row_sat(rnd(pk[r].re, tt), 16);
      out.filt[k][r].im = row_sat(rnd(pk[r].im, tt), 16);
    }
  }

  // Dropped levels leave the search
  for (int k = 0; k < n; k++) {
    if (!out.drop[k]) continue;
    out.weight[k] = 0;
    out.factor[k] = 0;
    out.filt_exp[k] = 0;
    for (int r = 0; r < nr; r++) out.filt[k][r] = Cplx();
    for (int j = 0; j < n; j++)
      if (j != k) out.rbar[rbar_index(std::min(j, k), std::max(j, k))] = Cplx();
  }

  if (ill_hit) out.erase |= 1 << kEraseIllCond;
  if (sat.hit) out.erase |= 1 << kEraseNumeric;
  if (out.erase != 0)
    for (int k = 0; k < kMaxLayers; k++) out.drop[k] = false;
  return out;
}

}  // namespace dsd
