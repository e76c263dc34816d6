// Self-test at eight receive antennas: QR unit, rotation, records and the job level
#include <algorithm>
#include <cmath>
#include <complex>
#include <cstring>
#include <deque>
#include <vector>

#include "../dsd_model.h"
#include "test_check.h"

using namespace dsd;

namespace {

using Complex = std::complex<double>;

// QR unit and rotation

Group random_group(std::mt19937& rng, int nr, double amp) {
  std::normal_distribution<double> gauss(0.0, 1.0);
  Group g;
  g.nr8 = nr == 8;
  for (int r = 0; r < nr; r++)
    for (int l = 0; l < kMaxLayers; l++) {
      g.h[r][l].re = int64_t(std::max(-32768.0, std::min(32767.0, std::round(amp * gauss(rng)))));
      g.h[r][l].im = int64_t(std::max(-32768.0, std::min(32767.0, std::round(amp * gauss(rng)))));
    }
  return g;
}

JobCfg random_cfg(std::mt19937& rng) {
  JobCfg cfg;
  cfg.nt = 1 + int(rng() % 4);
  cfg.ns = 1 + int(rng() % unsigned(cfg.nt));
  cfg.order_modified = (rng() & 1) != 0;
  for (int l = 0; l < kMaxLayers; l++) cfg.mod[l] = int(rng() % 4);
  return cfg;
}

bool same_cplx(const Cplx& a, const Cplx& b) { return a.re == b.re && a.im == b.im; }

// Everything but nr8, with filter column r of a against column map[r] of b
bool same_qr(const QrOut& a, const QrOut& b, const int* map) {
  bool same = a.erase == b.erase;
  for (int k = 0; k < kMaxLayers; k++) {
    same &= a.perm[k] == b.perm[k] && a.filt_exp[k] == b.filt_exp[k] && a.weight[k] == b.weight[k] &&
            a.factor[k] == b.factor[k] && a.drop[k] == b.drop[k];
    for (int r = 0; r < kMaxRx; r++) {
      if (map[r] < 0)
        same &= a.filt[k][r].re == 0 && a.filt[k][r].im == 0;
      else
        same &= same_cplx(a.filt[k][r], b.filt[k][map[r]]);
    }
  }
  for (int i = 0; i < kNumRbar; i++) same &= same_cplx(a.rbar[i], b.rbar[i]);
  return same;
}

// An NR = 8 group with four antennas zero is the NR = 4 group of the other four,
// whichever rows they take, and rows 4 to 7 of an NR = 4 group are ignored
void test_embedding(std::mt19937& rng) {
  int compared = 0;
  for (int n = 0; n < 3000; n++) {
    JobCfg cfg = random_cfg(rng);
    double amp = std::pow(2.0, 4 + int(rng() % 11));
    Group four = random_group(rng, 4, amp);
    four.sigma2 = uint32_t(std::max(1.0, amp * amp * std::pow(10.0, -double(rng() % 40) / 10)));
    Group garbage = four;
    for (int r = 4; r < kMaxRx; r++)
      for (int l = 0; l < kMaxLayers; l++) garbage.h[r][l] = Cplx{int64_t(rng() % 65536) - 32768, 12345};
    int rows[kMaxRx] = {0, 1, 2, 3, 4, 5, 6, 7};
    std::shuffle(rows, rows + kMaxRx, rng);
    Group eight;
    eight.nr8 = true;
    eight.sigma2 = four.sigma2;
    int map[kMaxRx];
    for (int r = 0; r < kMaxRx; r++) map[r] = -1;
    for (int r = 0; r < 4; r++) {
      for (int l = 0; l < kMaxLayers; l++) eight.h[rows[r]][l] = four.h[r][l];
      map[rows[r]] = r;
    }
    int ill = int(rng() % 64);
    QrOut o4 = qr(four, cfg, ill);
    QrOut og = qr(garbage, cfg, ill);
    QrOut o8 = qr(eight, cfg, ill);
    const int identity[kMaxRx] = {0, 1, 2, 3, -1, -1, -1, -1};
    std::string id = "embedding case " + std::to_string(n);
    check(same_qr(og, o4, identity), id + ": rows 4 to 7 change an NR = 4 group");
    check(same_qr(o8, o4, map), id + ": NR = 8 group with four zero rows differs from NR = 4");
    check(o8.nr8 && !o4.nr8, id + ": nr8 not copied");

    Rx y4;
    Rx y8;
    y8.nr8 = true;
    for (int r = 0; r < 4; r++) {
      y4.y[r] = Cplx{int64_t(rng() % 65536) - 32768, int64_t(rng() % 65536) - 32768};
      y8.y[rows[r]] = y4.y[r];
    }
    Rx y4_garbage = y4;
    for (int r = 4; r < kMaxRx; r++) y4_garbage.y[r] = Cplx{-32768, 32767};
    // The other four antennas of the NR = 8 RE meet zero filter columns
    for (int r = 4; r < kMaxRx; r++) y8.y[rows[r]] = Cplx{int64_t(rng() % 65536) - 32768, -5};
    Cplx a[kMaxLayers];
    Cplx b[kMaxLayers];
    Cplx c[kMaxLayers];
    bool sat_a = false;
    bool sat_b = false;
    bool sat_c = false;
    rotate(o4, y4, cfg.nt, a, sat_a);
    rotate(o4, y4_garbage, cfg.nt, b, sat_b);
    rotate(o8, y8, cfg.nt, c, sat_c);
    bool same = sat_a == sat_b && sat_a == sat_c;
    for (int k = 0; k < kMaxLayers; k++) same &= same_cplx(a[k], b[k]) && same_cplx(a[k], c[k]);
    check(same, id + ": rotation differs between the NR = 4 RE and its NR = 8 embedding");
    compared++;
  }
  std::printf("NR = 8 embedding: %d groups equal to their NR = 4 form\n", compared);
}

// Exact sums over the rows do not depend on their order, so permuting the
// eight rows permutes the filter columns and nothing else
void test_row_order(std::mt19937& rng) {
  for (int n = 0; n < 2000; n++) {
    JobCfg cfg = random_cfg(rng);
    double amp = std::pow(2.0, 4 + int(rng() % 11));
    Group g = random_group(rng, 8, amp);
    g.sigma2 = uint32_t(std::max(1.0, amp * amp * std::pow(10.0, -double(rng() % 40) / 10)));
    int rows[kMaxRx] = {0, 1, 2, 3, 4, 5, 6, 7};
    std::shuffle(rows, rows + kMaxRx, rng);
    Group p = g;
    for (int r = 0; r < kMaxRx; r++)
      for (int l = 0; l < kMaxLayers; l++) p.h[rows[r]][l] = g.h[r][l];
    QrOut og = qr(g, cfg, 16);
    QrOut op = qr(p, cfg, 16);
    int map[kMaxRx];
    for (int r = 0; r < kMaxRx; r++) map[rows[r]] = r;
    std::string id = "row order case " + std::to_string(n);
    check(same_qr(op, og, map), id + ": permuted rows change more than the filter columns");
    Rx y;
    y.nr8 = true;
    Rx yp;
    yp.nr8 = true;
    for (int r = 0; r < kMaxRx; r++) {
      y.y[r] = Cplx{int64_t(amp * 2 * ((rng() % 2001) / 1000.0 - 1)), int64_t(amp * 2 * ((rng() % 2001) / 1000.0 - 1))};
      yp.y[rows[r]] = y.y[r];
    }
    Cplx a[kMaxLayers];
    Cplx b[kMaxLayers];
    bool sat_a = false;
    bool sat_b = false;
    rotate(og, y, cfg.nt, a, sat_a);
    rotate(op, yp, cfg.nt, b, sat_b);
    bool same = sat_a == sat_b;
    for (int k = 0; k < kMaxLayers; k++) same &= same_cplx(a[k], b[k]);
    check(same, id + ": rotation depends on the antenna order");
  }
}

// Floating-point LDL of [H; σI] over nr rows, pivoting on the smallest
// candidate or in the order given
struct FloatLdl {
  int perm[kMaxLayers] = {};
  double d[kMaxLayers] = {};
  Complex u[kMaxLayers][kMaxLayers];
  Complex hs[kMaxRx][kMaxLayers];
  double margin = 1e9;
  double reach[kMaxLayers] = {};
  bool legal = true;
  double excess[kMaxLayers] = {};
  double pair_reach[kMaxLayers] = {};
};

FloatLdl float_ldl(const Group& g, const JobCfg& cfg, int nr, const int* order = nullptr) {
  static const double alpha[4] = {1 / std::sqrt(2.0), 1 / std::sqrt(10.0), 1 / std::sqrt(42.0),
                                  1 / std::sqrt(170.0)};
  FloatLdl f;
  const int n = cfg.nt;
  for (int r = 0; r < nr; r++)
    for (int l = 0; l < n; l++) f.hs[r][l] = Complex(double(g.h[r][l].re), double(g.h[r][l].im)) * alpha[cfg.mod[l]];
  Complex gram[kMaxLayers][kMaxLayers];
  for (int l = 0; l < n; l++)
    for (int m = 0; m < n; m++) {
      Complex sum = 0;
      for (int r = 0; r < nr; r++) sum += std::conj(f.hs[r][l]) * f.hs[r][m];
      if (l == m) sum += double(g.sigma2) * alpha[cfg.mod[l]] * alpha[cfg.mod[l]];
      gram[l][m] = sum;
    }

  // S / d of a column still in play after k levels
  auto reach_of = [&](int k, int l) {
    Complex x[kMaxLayers];
    double sum = 0;
    for (int j = k - 1; j >= 0; j--) {
      x[j] = f.u[j][l];
      for (int i = j + 1; i < k; i++) x[j] -= f.u[j][f.perm[i]] * x[i];
      sum += f.d[j] * std::norm(x[j]);
    }
    return sum / gram[l][l].real();
  };

  bool in_set[kMaxLayers] = {};
  for (int l = 0; l < n; l++) in_set[l] = true;
  for (int k = 0; k < n; k++) {
    int p = -1;
    for (int l = 0; l < n; l++) {
      if (!in_set[l] || (cfg.order_modified && k < cfg.ns && l >= cfg.ns)) continue;
      if (p >= 0) f.margin = std::min(f.margin, std::fabs(gram[l][l].real() - gram[p][p].real()) / gram[p][p].real());
      if (p < 0 || gram[l][l].real() < gram[p][p].real()) p = l;
    }
    if (order) {
      int given = order[k];
      bool allowed = given >= 0 && given < n && in_set[given] && !(cfg.order_modified && k < cfg.ns && given >= cfg.ns);
      f.legal &= allowed;
      if (allowed) {
        f.excess[k] = (gram[given][given].real() - gram[p][p].real()) / gram[p][p].real();
        f.pair_reach[k] = reach_of(k, given) + reach_of(k, p);
        p = given;
      }
    }
    f.perm[k] = p;
    in_set[p] = false;
    f.d[k] = gram[p][p].real();
    for (int j = 0; j < n; j++)
      if (in_set[j]) f.u[k][j] = gram[p][j] / f.d[k];
    for (int i = 0; i < n; i++)
      for (int j = 0; j < n; j++)
        if (in_set[i] && in_set[j]) gram[i][j] -= std::conj(gram[p][i]) * f.u[k][j];
  }
  for (int k = 1; k < n; k++) {
    Complex x[kMaxLayers];
    double sum = 0;
    for (int j = k - 1; j >= 0; j--) {
      x[j] = f.u[j][f.perm[k]];
      for (int i = j + 1; i < k; i++) x[j] -= f.u[j][f.perm[i]] * x[i];
      sum += f.d[j] * std::norm(x[j]);
    }
    f.reach[k] = sum / f.d[k];
  }
  return f;
}

// The step-9 reciprocal's relative error bound of the QR chapter ("Precision")
constexpr double kRecipError = 3.0 / 32768;

// Weights, factors, R̄ and Q1ᴴy of NR = 8 groups against floating point, within
// the QR chapter's precision and the bounds that the NR = 4 comparison uses
void test_qr_float_nr8(std::mt19937& rng) {
  std::normal_distribution<double> gauss(0.0, 1.0);
  int compared = 0;
  int order_swaps = 0;
  double worst_w = 0;
  double worst_y = 0;
  double worst_w_over = 0;
  for (int n = 0; n < 4000; n++) {
    JobCfg cfg = random_cfg(rng);
    double amp = std::pow(2.0, 6 + int(rng() % 9));
    Group g = random_group(rng, 8, amp);
    double snr_db = 10 + double(rng() % 31);
    g.sigma2 = uint32_t(std::max(1.0, 2 * amp * amp * std::pow(10.0, -snr_db / 10)));
    QrOut o = qr(g, cfg, 16);
    FloatLdl f = float_ldl(g, cfg, 8);
    std::string id = "NR = 8 QR case " + std::to_string(n);
    double d_max = 0;
    double d_min = 1e300;
    for (int k = 0; k < cfg.nt; k++) {
      d_max = std::max(d_max, f.d[k]);
      d_min = std::min(d_min, f.d[k]);
    }
    if (o.erase != 0 || f.margin < 1e-3 || d_min < d_max / 16) continue;
    compared++;
    bool same_perm = true;
    for (int k = 0; k < cfg.nt; k++) same_perm &= o.perm[k] == f.perm[k];
    if (!same_perm) {
      FloatLdl given = float_ldl(g, cfg, 8, o.perm);
      bool explained = given.legal;
      for (int k = 0; k < cfg.nt; k++) {
        double spread = kRecipError * given.pair_reach[k];
        explained &= given.excess[k] <= 2 * 2e-2 + spread * (1 + spread);
      }
      check(explained, id + ": level order differs from floating point by more than the pivots' error bound");
      if (!explained) continue;
      order_swaps++;
      f = given;
    }
    for (int k = 0; k < cfg.nt; k++) {
      double w = f.d[k] / double(g.sigma2) * 128;
      if (w < 65000) {
        double spread = kRecipError * f.reach[k];
        double bound = 1 + (2e-2 + spread * (1 + spread)) * w;
        worst_w = std::max(worst_w, std::fabs(o.weight[k] - w) / std::max(w, 1.0));
        worst_w_over = std::max(worst_w_over, std::fabs(o.weight[k] - w) / bound);
        check(std::fabs(o.weight[k] - w) <= bound,
              id + ": weight " + std::to_string(o.weight[k]) + " against " + std::to_string(w));
      }
      static const double den[4] = {2, 10, 42, 170};
      double noise = double(g.sigma2) / den[cfg.mod[f.perm[k]] & 3];
      double factor = 2048.0 * f.d[k] / (f.d[k] - noise);
      if (factor < 30 * 2048)
        check(std::fabs(o.factor[k] - factor) <= 1 + 2e-2 * factor,
              id + ": factor " + std::to_string(o.factor[k]) + " against " + std::to_string(factor));
      for (int j = k + 1; j < cfg.nt; j++) {
        Complex u = f.u[k][f.perm[j]] * 1024.0;
        const Cplx& r = o.rbar[rbar_index(k, j)];
        if (std::abs(u) > 30000) continue;
        check(std::abs(Complex(double(r.re), double(r.im)) - u) <= 3 + 2e-2 * std::abs(u),
              id + ": rbar off the floating-point value");
      }
    }
    for (int k = 0; k < kMaxLayers; k++)
      for (int r = 0; r < kMaxRx; r++)
        if (k >= cfg.nt) check(o.filt[k][r].re == 0 && o.filt[k][r].im == 0, id + ": filter of an unused level");

    // Q1ᴴy/r_kk of a random received vector: forward substitution in floating point
    Rx rx;
    rx.nr8 = true;
    Complex y[kMaxRx];
    for (int r = 0; r < kMaxRx; r++) {
      rx.y[r].re = std::max<int64_t>(-32768, std::min<int64_t>(32767, int64_t(std::round(amp * 2 * gauss(rng)))));
      rx.y[r].im = std::max<int64_t>(-32768, std::min<int64_t>(32767, int64_t(std::round(amp * 2 * gauss(rng)))));
      y[r] = Complex(double(rx.y[r].re), double(rx.y[r].im));
    }
    Cplx ybar[kMaxLayers];
    bool saturated = false;
    rotate(o, rx, cfg.nt, ybar, saturated);
    Complex z[kMaxLayers];
    for (int k = 0; k < cfg.nt; k++) {
      Complex b = 0;
      for (int r = 0; r < kMaxRx; r++) b += std::conj(f.hs[r][f.perm[k]]) * y[r];
      for (int j = 0; j < k; j++) b -= std::conj(f.u[j][f.perm[k]]) * z[j];
      z[k] = b;
      Complex expect = b / f.d[k] * 1024.0;
      if (std::abs(expect.real()) > 30000 || std::abs(expect.imag()) > 30000) continue;
      double err = std::abs(Complex(double(ybar[k].re), double(ybar[k].im)) - expect);
      worst_y = std::max(worst_y, err / (1 + std::abs(expect)));
      double h_norm = 0;
      double y_norm = 0;
      for (int r = 0; r < kMaxRx; r++) {
        h_norm += std::norm(f.hs[r][f.perm[k]]);
        y_norm += std::norm(y[r]);
      }
      double scale = 1024.0 * std::sqrt(h_norm * y_norm) / f.d[k];
      check(err <= 4 + 2e-2 * std::abs(expect) + 1e-2 * scale,
            id + ": ybar " + std::to_string(ybar[k].re) + "," + std::to_string(ybar[k].im) + " against " +
                std::to_string(expect.real()) + "," + std::to_string(expect.imag()));
    }
  }
  check(compared > 1500, "too few NR = 8 QR cases compared");
  std::printf("NR = 8 QR against floating point: %d groups, worst weight error %.2e (%.2f of the bound), "
              "ybar %.2e, %d groups in another order\n",
              compared, worst_w, worst_w_over, worst_y, order_swaps);
}

// Full-scale and tiny channels over eight rows stay in range and flag what saturates
void test_qr_extremes_nr8(std::mt19937& rng) {
  const int64_t levels[] = {-32768, 32767, 0, 1, -1};
  const uint32_t noises[] = {1u, 2u, 1000u, 0x7FFFFFFFu, 0xFFFFFFFFu};
  for (int n = 0; n < 3000; n++) {
    JobCfg cfg = random_cfg(rng);
    Group g;
    g.nr8 = true;
    int style = int(rng() % 3);
    for (int r = 0; r < kMaxRx; r++)
      for (int l = 0; l < kMaxLayers; l++) {
        if (style == 0) {
          g.h[r][l] = Cplx{levels[rng() % 5], levels[rng() % 5]};
        } else if (style == 1) {
          g.h[r][l] = Cplx{int64_t(rng() % 65536) - 32768, int64_t(rng() % 65536) - 32768};
        } else {
          g.h[r][l] = Cplx{int64_t(rng() % 5) - 2, int64_t(rng() % 5) - 2};
        }
      }
    g.sigma2 = noises[rng() % 5];
    QrOut o = qr(g, cfg, int(rng() % 65536));
    bool sane = true;
    for (int k = 0; k < kMaxLayers; k++) {
      sane &= o.weight[k] >= 0 && o.weight[k] <= 65535 && o.filt_exp[k] >= 0 && o.filt_exp[k] <= 63;
      sane &= o.factor[k] >= 0 && o.factor[k] <= 65535;
      if (k < cfg.nt && o.erase == 0) sane &= o.factor[k] >= 2048;
      for (int r = 0; r < kMaxRx; r++)
        sane &= o.filt[k][r].re >= -32768 && o.filt[k][r].re <= 32767 && o.filt[k][r].im >= -32768 &&
                o.filt[k][r].im <= 32767;
    }
    int used = 0;
    for (int k = 0; k < cfg.nt; k++) used |= 1 << o.perm[k];
    sane &= used == (1 << cfg.nt) - 1;
    check(sane, "NR = 8 QR extreme case " + std::to_string(n) + " out of range");

    // Full-scale samples on every antenna: the sum of eight products stays exact
    Rx rx;
    rx.nr8 = true;
    for (int r = 0; r < kMaxRx; r++) rx.y[r] = Cplx{levels[rng() % 2], levels[rng() % 2]};
    Cplx y[kMaxLayers];
    bool saturated = false;
    rotate(o, rx, cfg.nt, y, saturated);
    for (int k = 0; k < cfg.nt; k++) {
      int64_t acc_re = 0;
      int64_t acc_im = 0;
      for (int r = 0; r < kMaxRx; r++) {
        acc_re += o.filt[k][r].re * rx.y[r].re - o.filt[k][r].im * rx.y[r].im;
        acc_im += o.filt[k][r].re * rx.y[r].im + o.filt[k][r].im * rx.y[r].re;
      }
      // 36 bits with the sign, as the design chapter gives for the sum
      check(acc_re >= -(int64_t(1) << 35) && acc_re < (int64_t(1) << 35) && acc_im >= -(int64_t(1) << 35) &&
                acc_im < (int64_t(1) << 35),
            "rotation sum beyond 36 bits");
      int s = o.filt_exp[k];
      int64_t half = s > 0 ? int64_t(1) << (s - 1) : 0;
      int64_t re = (acc_re + half) >> s;
      int64_t im = (acc_im + half) >> s;
      bool clipped = re < -32768 || re > 32767 || im < -32768 || im > 32767;
      int64_t clip_re = std::max<int64_t>(-32768, std::min<int64_t>(32767, re));
      int64_t clip_im = std::max<int64_t>(-32768, std::min<int64_t>(32767, im));
      check(y[k].re == clip_re && y[k].im == clip_im, "NR = 8 rotation against the design chapter's formula");
      if (clipped) check(saturated, "NR = 8 rotation saturation not flagged");
    }
  }
}

void test_records_nr8(std::mt19937& rng) {
  check(group_bits() == 1080 && rx_bits() == 258 && qr_out_bits() == 1404 && job_cfg_bits() == 157,
        "widths of the NR = 8 records");
  auto put = [](std::vector<uint32_t>& w, int lsb, int width, uint32_t value) {
    for (int i = 0; i < width; i++)
      if ((value >> i) & 1) w[size_t((lsb + i) >> 5)] |= 1u << ((lsb + i) & 31);
  };

  // group_t: slot, last and nr8 on top, h[7][3] below sigma2, h[r][l] at 32 (4r + l)
  std::vector<uint32_t> g(size_t((group_bits() + 31) / 32), 0);
  put(g, group_bits() - 3, 1, 1);
  put(g, 32 * (4 * 6 + 1), 16, 0x1234);
  put(g, 32 * (4 * 7 + 3) + 16, 16, 0x8001);
  put(g, 32 * 32, 32, 0xCAFEF00D);
  Group group = unpack_group(g.data());
  check(group.nr8 && !group.last && group.slot == 0, "nr8 below last in group_t");
  check(group.h[6][1].re == 0x1234 && group.h[7][3].im == -32767 && group.h[6][0].re == 0, "h rows 4 to 7 in group_t");
  check(group.sigma2 == 0xCAFEF00Du, "sigma2 above h in group_t");

  // rx_t: slot then nr8 on top, y[r] at 32 r
  std::vector<uint32_t> x(size_t((rx_bits() + 31) / 32), 0);
  put(x, rx_bits() - 2, 1, 1);
  put(x, 32 * 5, 16, 0x0102);
  put(x, 32 * 7 + 16, 16, 0x7FFF);
  Rx rx = unpack_rx(x.data());
  check(rx.nr8 && rx.slot == 0 && rx.y[5].re == 0x0102 && rx.y[7].im == 0x7FFF && rx.y[4].re == 0,
        "nr8 and antennas 4 to 7 in rx_t");

  // qr_out_t: nr8 below last, filt[k][r] at 32 (8k + r) above drop, factor, weight, rbar and filt_exp
  const int filt_lsb = 4 + 64 + 64 + 192 + 24;
  std::vector<uint32_t> q(size_t((qr_out_bits() + 31) / 32), 0);
  put(q, qr_out_bits() - 3, 1, 1);
  put(q, filt_lsb + 32 * (8 * 2 + 6), 16, 0x0ABC);
  put(q, filt_lsb + 32 * (8 * 3 + 7) + 16, 16, 0xFFFF);
  QrOut o = unpack_qr_out(q.data());
  check(o.nr8 && !o.last, "nr8 below last in qr_out_t");
  check(o.filt[2][6].re == 0x0ABC && o.filt[3][7].im == -1 && o.filt[2][5].re == 0 && o.filt_exp[0] == 0,
        "filter columns 4 to 7 in qr_out_t");

  // job_cfg_t: nr8 below order_modified
  JobCfg cfg;
  cfg.nr8 = true;
  std::vector<uint32_t> c(size_t((job_cfg_bits() + 31) / 32), 0);
  pack_job_cfg(cfg, c.data());
  std::vector<uint32_t> expect(c.size(), 0);
  put(expect, job_cfg_bits() - 1 - 16 - 3 - 3 - 2 - 1 - 1, 1, 1);
  check(c == expect, "nr8 below order_modified in job_cfg_t");

  // Round trips of the widened records
  for (int n = 0; n < 100; n++) {
    for (int which = 0; which < 2; which++) {
      const int bits = which == 0 ? group_bits() : rx_bits();
      std::vector<uint32_t> in(size_t((bits + 31) / 32));
      for (auto& w : in) w = rng();
      in.back() &= ~0u >> (in.size() * 32 - size_t(bits));
      std::vector<uint32_t> out(in.size(), 0);
      if (which == 0)
        pack_group(unpack_group(in.data()), out.data());
      else
        pack_rx(unpack_rx(in.data()), out.data());
      check(out == in, which == 0 ? "group_t round trip" : "rx_t round trip");
    }
  }
}

// Job level

struct Desc {
  int seq = 1;
  int nt = 2;
  int ns = 2;
  int mod[4] = {1, 1, 1, 1};
  int sym_first = 3;
  int sym_count = 1;
  int prb_first = 20;
  int prb_count = 2;
  int t1 = 60;
  int b[4] = {4, 4, 4, 4};
  int llr_scale = 16;
  int lmax = 640;
  int nr_code = 1;
  int apri = 0;
  int apri_scale = 64;

  void words(uint32_t w[16]) const {
    for (int i = 0; i < 16; i++) w[i] = 0;
    w[0] = uint32_t(seq & 0xFFFF) | uint32_t(apri & 1) << 16;
    w[1] = uint32_t(nt & 7) | uint32_t(ns & 7) << 4 | uint32_t(nr_code & 3) << 10;
    for (int l = 0; l < 4; l++) w[1] |= uint32_t(mod[l] & 3) << (16 + 2 * l);
    w[2] = uint32_t(sym_first & 15) | uint32_t(sym_count & 15) << 4 | uint32_t(prb_first & 511) << 8 |
           uint32_t(prb_count & 511) << 17;
    w[3] = uint32_t(t1 & 255) | uint32_t(llr_scale & 255) << 24;
    for (int i = 0; i < 4; i++) w[3] |= uint32_t(b[i] & 15) << (8 + 4 * i);
    w[4] = uint32_t(lmax & 0xFFFF);
    w[5] = uint32_t(apri_scale & 255) << 16;
  }
  bool nr8() const { return nr_code != 0; }
  int units() const { return sym_count * prb_count; }
  int res() const { return units() * 12; }
  int llrs_per_re() const {
    int n = 0;
    for (int l = 0; l < nt; l++) n += mod_bits(mod[l]);
    return n;
  }
};

// One job's packets as a sender at NR = nr sends them, with the antennas of
// the channel and the samples placed through a map (antenna r of the drawn
// channel goes to row place[r]; unplaced rows are zero)
struct Stimulus {
  std::vector<StreamBeat> chan;
  std::vector<StreamBeat> rx;
  std::vector<std::vector<int>> labels;
};

constexpr double kAlpha[4] = {0.70710678118654752, 0.31622776601683794, 0.15430334996209191, 0.076696498884737041};

uint32_t pack_iq(double re, double im) {
  auto clip = [](double v) { return int(std::max(-32768.0, std::min(32767.0, std::round(v)))); };
  return uint32_t(clip(re) & 0xFFFF) | uint32_t(clip(im) & 0xFFFF) << 16;
}

Stimulus make_job(const Desc& d, std::mt19937& rng, int nr, const std::vector<int>& place, double amp,
                  uint32_t sigma2) {
  Stimulus s;
  std::normal_distribution<double> gauss(0.0, 1.0);
  const int drawn = int(place.size());
  for (int unit = 0; unit < d.units(); unit++) {
    StreamBeat header;
    header.data[0] = sigma2;
    header.data[1] = uint32_t(d.seq & 0xFFFF) << 16 | (nr == 8 ? 1u << (kChanHeaderNrBit - 32) : 0u);
    header.user = 2 | (unit == 0 ? 1 : 0);
    s.chan.push_back(header);
    for (int g = 0; g < 3; g++) {
      std::vector<std::vector<Complex>> h(size_t(nr), std::vector<Complex>(4));
      for (int r = 0; r < drawn; r++)
        for (int l = 0; l < 4; l++)
          h[size_t(place[size_t(r)])][size_t(l)] =
              Complex(std::round(amp * gauss(rng)), std::round(amp * gauss(rng)));
      for (int r = 0; r < nr; r++) {
        StreamBeat beat;
        for (int l = 0; l < 4; l++) beat.data[l] = pack_iq(h[size_t(r)][size_t(l)].real(), h[size_t(r)][size_t(l)].imag());
        s.chan.push_back(beat);
      }
      for (int i = 0; i < 4; i++) {
        std::vector<int> labels;
        Complex x[4];
        for (int l = 0; l < d.nt; l++) {
          int label = int(rng() % (1u << mod_bits(d.mod[l])));
          labels.push_back(label);
          int ir = 0;
          int ii = 0;
          indices_of_label(d.mod[l], label, ir, ii);
          int side = mod_side(d.mod[l]);
          x[l] = Complex(2 * ir - side + 1, 2 * ii - side + 1) * kAlpha[d.mod[l]];
        }
        s.labels.push_back(labels);
        for (int beat_index = 0; beat_index < nr / kRxPerBeat; beat_index++) {
          StreamBeat beat;
          for (int q = 0; q < kRxPerBeat; q++) {
            int r = beat_index * kRxPerBeat + q;
            Complex y = 0;
            for (int l = 0; l < d.nt; l++) y += h[size_t(r)][size_t(l)] * x[l];
            beat.data[q] = pack_iq(y.real(), y.imag());
          }
          if (s.rx.empty())
            beat.user = 1u | uint32_t(d.seq & 0xFFFF) << 1 | (nr == 8 ? 1u << kRxTuserNrBit : 0u);
          s.rx.push_back(beat);
        }
      }
    }
  }
  s.chan.back().last = true;
  s.rx.back().last = true;
  return s;
}

std::vector<int> rows_of(int count) {
  std::vector<int> v;
  for (int r = 0; r < count; r++) v.push_back(r);
  return v;
}

Stimulus make_job(const Desc& d, std::mt19937& rng, double amp = 1000, uint32_t sigma2 = 50) {
  int nr = d.nr8() ? 8 : 4;
  return make_job(d, rng, nr, rows_of(nr), amp, sigma2);
}

void feed(JobModel& m, const Desc& d) {
  uint32_t w[16];
  d.words(w);
  m.push_desc(w);
}

void feed(JobModel& m, const Stimulus& s) {
  for (const StreamBeat& b : s.chan) m.push_chan(b.data, b.last, b.user);
  for (const StreamBeat& b : s.rx) m.push_rx(b.data, b.last, b.user);
}

// Erasure flag and hard decisions per RE from an LLR packet
struct Unpacked {
  std::vector<bool> erased;
  std::vector<int> llr;
};

Unpacked unpack(const JobResult& r, const Desc& d) {
  Unpacked u;
  for (const OutBeat& b : r.beats)
    for (int i = 0; i < 16; i++)
      if ((b.keep >> i) & 1) {
        u.llr.push_back(int(int8_t((b.data[i / 4] >> (8 * (i % 4))) & 0xFF)));
        u.erased.push_back(((b.user >> i) & 1) != 0);
      }
  std::vector<bool> per_re;
  for (size_t n = 0; n < u.erased.size(); n += size_t(d.llrs_per_re())) per_re.push_back(u.erased[n]);
  u.erased = per_re;
  return u;
}

bool same_packet(const JobResult& a, const JobResult& b) {
  if (a.beats.size() != b.beats.size() || a.code != b.code || a.output_res != b.output_res ||
      a.erased_res != b.erased_res || a.has_packet != b.has_packet)
    return false;
  for (size_t n = 0; n < a.beats.size(); n++) {
    const OutBeat& x = a.beats[n];
    const OutBeat& y = b.beats[n];
    if (std::memcmp(x.data, y.data, sizeof x.data) != 0 || x.keep != y.keep || x.user != y.user || x.last != y.last)
      return false;
  }
  return true;
}

// The job alone in a fresh model
JobResult run_alone(const Desc& d, const Stimulus& s) {
  JobModel m;
  feed(m, d);
  feed(m, s);
  m.run();
  return m.result(0);
}

uint64_t health_word(const JobResult& r, int word, bool high = false) {
  uint64_t low[kHealthWords];
  uint64_t up[kHealthWords];
  health_of_job(r, -1, low, up);
  return high ? up[word] : low[word];
}

int wrong_bits(const JobResult& r, const Desc& d, const Stimulus& s) {
  Unpacked u = unpack(r, d);
  int wrong = 0;
  size_t n = 0;
  for (int re = 0; re < d.res(); re++) {
    for (int l = 0; l < d.nt; l++)
      for (int q = 0; q < mod_bits(d.mod[l]); q++, n++) {
        if (u.erased[size_t(re)] || n >= u.llr.size()) continue;
        bool stage1_cut = r.health[size_t(re)].low[kHealthS1CapHits] != 0;
        if (!stage1_cut && ((u.llr[n] < 0) != (((s.labels[size_t(re)][size_t(l)] >> q) & 1) != 0))) wrong++;
      }
  }
  return wrong;
}

void test_descriptor_nr() {
  for (int code = 0; code < 4; code++) {
    Desc d;
    d.nr_code = code;
    uint32_t w[16];
    d.words(w);
    JobCfg cfg = decode_descriptor(w);
    check(cfg.reject == (code >= 2), "NR code " + std::to_string(code) + ": field check");
    check(cfg.nr8 == (code != 0), "NR code " + std::to_string(code) + ": nr8 of the job table");
  }
}

// Clean NR = 8 jobs, their hard decisions, and an NR = 8 job whose four zero
// antennas leave the NR = 4 job of the other four, whichever beat they take
void test_clean_nr8(std::mt19937& rng) {
  int wrong = 0;
  for (int n = 0; n < 30; n++) {
    Desc d;
    d.seq = int(rng() & 0xFFFF);
    d.nt = 1 + int(rng() % 4);
    d.ns = d.nt;
    for (int l = 0; l < 4; l++) d.mod[l] = int(rng() % 4);
    d.sym_count = 1 + int(rng() % 2);
    d.prb_count = 1 + int(rng() % 3);
    Stimulus s = make_job(d, rng, 2000.0 / d.nt, 50);
    JobResult r = run_alone(d, s);
    std::string id = "NR = 8 clean job " + std::to_string(n);
    check(r.done && r.code == kOk && r.output_res == uint32_t(d.res()), id + ": not OK");
    check(r.erased_res * 4 <= r.output_res, id + ": more than a quarter erased without noise");
    wrong += wrong_bits(r, d, s);
  }
  check(wrong == 0, std::to_string(wrong) + " hard decisions wrong in clean NR = 8 jobs");

  for (int n = 0; n < 30; n++) {
    Desc d;
    d.seq = int(rng() & 0xFFFF);
    d.nt = 1 + int(rng() % 4);
    d.ns = d.nt;
    for (int l = 0; l < 4; l++) d.mod[l] = int(rng() % 4);
    d.prb_count = 1 + int(rng() % 2);
    std::vector<int> place = rows_of(4);
    std::vector<int> all = rows_of(8);
    std::shuffle(all.begin(), all.end(), rng);
    std::copy(all.begin(), all.begin() + 4, place.begin());
    std::mt19937 same(rng());
    std::mt19937 again = same;
    Desc d4 = d;
    d4.nr_code = 0;
    Stimulus s4 = make_job(d4, same, 4, rows_of(4), 1500.0 / d.nt, 40);
    Stimulus s8 = make_job(d, again, 8, place, 1500.0 / d.nt, 40);
    JobResult r4 = run_alone(d4, s4);
    JobResult r8 = run_alone(d, s8);
    check(r4.code == kOk && same_packet(r8, r4),
          "NR = 8 job with antennas at rows " + std::to_string(place[0]) + std::to_string(place[1]) +
              std::to_string(place[2]) + std::to_string(place[3]) + " differs from its NR = 4 job");
  }
}

// Jobs of both NR in one ring, each as it runs alone
void test_mixed_ring(std::mt19937& rng) {
  JobModel m;
  std::vector<Desc> ds;
  std::vector<Stimulus> ss;
  for (int j = 0; j < 6; j++) {
    Desc d;
    d.seq = 100 + j;
    d.nr_code = (j % 3 == 1) ? 0 : 1;
    d.prb_count = 1 + j % 2;
    ds.push_back(d);
    ss.push_back(make_job(d, rng));
    feed(m, d);
  }
  for (const Stimulus& s : ss) feed(m, s);
  check(m.run() == 6, "mixed ring: not every job completed");
  for (int j = 0; j < 6; j++)
    check(same_packet(m.result(j), run_alone(ds[size_t(j)], ss[size_t(j)])) && m.result(j).code == kOk,
          "mixed ring: job " + std::to_string(j) + " differs from the job alone");
}

// A ready-high port that sends queued beats one a cycle per stream
struct Ports {
  struct Queued {
    StreamBeat beat;
    int gap = 0;
  };
  std::deque<Queued> queue[3];
  std::vector<std::pair<int, uint64_t>> expired;
  uint64_t cycle = 0;

  void send(int stream, const std::vector<StreamBeat>& beats, int gap_before = 0) {
    for (size_t n = 0; n < beats.size(); n++) queue[stream].push_back(Queued{beats[n], n == 0 ? gap_before : 0});
  }
  void step(JobModel& m) {
    for (int s = 0; s < 3; s++) {
      if (queue[s].empty()) continue;
      Queued& head = queue[s].front();
      if (head.gap > 0) {
        head.gap--;
        continue;
      }
      if (s == kStreamChan) m.push_chan(head.beat.data, head.beat.last, head.beat.user);
      if (s == kStreamRx) m.push_rx(head.beat.data, head.beat.last, head.beat.user);
      if (s == kStreamApri) m.push_apri(head.beat.data, head.beat.last, head.beat.user);
      queue[s].pop_front();
    }
    int job = m.cycle(true, true, true);
    if (job >= 0) expired.push_back({job, cycle});
    cycle++;
  }
  void run(JobModel& m, int cycles) {
    for (int n = 0; n < cycles; n++) step(m);
  }
  void drain(JobModel& m, int extra) {
    while (!queue[0].empty() || !queue[1].empty() || !queue[2].empty()) step(m);
    run(m, extra);
  }
};

std::vector<StreamBeat> part(const std::vector<StreamBeat>& v, size_t from, size_t to) {
  return std::vector<StreamBeat>(v.begin() + long(from), v.begin() + long(std::min(to, v.size())));
}

// R8-1: a start beat with the other NR on either stream or both, in both directions
void test_nr_mismatch(std::mt19937& rng) {
  for (int desc_code : {0, 1}) {
    for (int wrong : {1, 2, 3}) {  // bit 0 the channel, bit 1 the samples
      const std::string id = std::string("NR mismatch, descriptor NR = ") + (desc_code ? "8" : "4") + ", wrong on " +
                             (wrong == 1 ? "channel" : wrong == 2 ? "samples" : "both");
      Desc d;
      d.seq = 9;
      d.nr_code = desc_code;
      Desc sent = d;
      sent.nr_code = 1 - desc_code;
      Desc next = d;
      next.seq = 10;
      Stimulus right = make_job(d, rng);
      Stimulus other = make_job(sent, rng);
      Stimulus s2 = make_job(next, rng);
      Stimulus s;
      s.chan = (wrong & 1) ? other.chan : right.chan;
      s.rx = (wrong & 2) ? other.rx : right.rx;
      JobModel m;
      feed(m, d);
      feed(m, next);
      feed(m, s);
      feed(m, s2);
      check(m.run() == 2, id + ": jobs not completed");
      const JobResult& r = m.result(0);
      check(r.code == kNrMismatch && r.code_mask == 1 << kNrMismatch, id + ": code " + std::to_string(r.code));
      check(r.status[0] == (7u | 1u << 8 | 9u << 16), id + ": status word 0");
      check(r.output_res == uint32_t(d.res()) && r.erased_res == uint32_t(d.res()), id + ": not every RE erased");
      Unpacked u = unpack(r, d);
      bool zero = u.llr.size() == size_t(d.res() * d.llrs_per_re());
      for (int v : u.llr) zero &= v == 0;
      check(zero, id + ": an LLR of the job is not 0");
      check(health_word(r, kHealthNrMismatchJobs) == 1 && health_word(r, kHealthNrMismatchJobs, true) == 1,
            id + ": NR_MISMATCH_JOBS");
      uint64_t by_code = 0;
      for (int c = 0; c <= kAborted; c++) by_code += health_word(r, kHealthJobsByCode + c, true);
      check(by_code == 0 && health_word(r, kHealthVotes, true) == 0, id + ": code 7 counted in another word");
      check(health_word(r, kHealthErasedRes) == uint64_t(d.res()), id + ": ERASED_RES");
      // Without cycles the mismatched packet's rest is dropped behind the job, and a
      // sample packet of the job that starts after it is stale for the next job
      check(m.result(1).code == kOk && same_packet(m.result(1), run_alone(next, s2)),
            id + ": next job differs from the job alone");
    }
  }

  // The chapter's example cycle by cycle: job 9 at NR = 4 of one symbol and two
  // PRBs, both packets sent at NR = 8 with the channel first. The allowances grow
  // by 25 and 24, job 10 drops the sample packet as stale, and it runs normally.
  {
    Desc d;
    d.seq = 9;
    d.nr_code = 0;
    Desc sent = d;
    sent.nr_code = 1;
    Desc next = d;
    next.seq = 10;
    Stimulus other = make_job(sent, rng);
    Stimulus s2 = make_job(next, rng);
    check(other.chan.size() == 50 && other.rx.size() == 48, "chapter example: packet lengths at NR = 8");
    JobModel m;
    m.config(0x10, 1000);
    feed(m, d);
    feed(m, next);
    Ports ports;
    ports.send(kStreamChan, other.chan);
    ports.send(kStreamRx, other.rx, 5);
    ports.run(m, 1);
    check(m.running() == 1 && m.result(0).code == kNrMismatch, "chapter example: job 9 did not end at the start beat");
    check(m.drain(kStreamChan) == 49 && m.drain(kStreamRx) == 48,
          "chapter example: allowances " + std::to_string(m.drain(kStreamChan)) + " and " +
              std::to_string(m.drain(kStreamRx)) + ", the chapter gives 49 and 48");
    ports.drain(m, 5);
    ports.send(kStreamChan, s2.chan);
    ports.send(kStreamRx, s2.rx);
    ports.drain(m, 5);
    check(ports.expired.empty(), "chapter example: a time-out");
    check(m.run() == 2 && m.result(1).code == kOk && same_packet(m.result(1), run_alone(next, s2)),
          "chapter example: job 10 differs from the job alone");
    check(health_word(m.result(1), kHealthStalePackets) == 1, "chapter example: job 10 drops one stale packet");
    check(m.result(0).erased_res == 24 && health_word(m.result(0), kHealthNrMismatchJobs) == 1,
          "chapter example: job 9 erased and counted");
  }

  // A mismatched sample start beat while the channel packet is still arriving
  // ends the job in its cycle, and the rest of the channel packet is drained
  {
    Desc d;
    d.seq = 30;
    Desc sent = d;
    sent.nr_code = 0;
    Desc next = d;
    next.seq = 31;
    Stimulus right = make_job(d, rng);
    Stimulus other = make_job(sent, rng);
    Stimulus s2 = make_job(next, rng);
    JobModel m;
    m.config(0x10, 400);
    feed(m, d);
    feed(m, next);
    Ports ports;
    ports.send(kStreamChan, part(right.chan, 0, 20));
    ports.send(kStreamRx, other.rx, 10);
    ports.run(m, 11);
    check(m.running() == 1 && m.result(0).code == kNrMismatch, "sample mismatch mid channel: job not ended");
    check(m.drain(kStreamChan) == uint32_t(right.chan.size()) - 11 && m.drain(kStreamRx) == 47,
          "sample mismatch mid channel: allowances " + std::to_string(m.drain(kStreamChan)) + " and " +
              std::to_string(m.drain(kStreamRx)));
    ports.send(kStreamChan, part(right.chan, 20, right.chan.size()));
    ports.send(kStreamChan, s2.chan);
    ports.send(kStreamRx, s2.rx);
    ports.drain(m, 5);
    check(ports.expired.empty() && m.run() == 2 && same_packet(m.result(1), run_alone(next, s2)),
          "sample mismatch mid channel: next job differs from the job alone");
  }
}

// R8-2: a sample packet cut between the two beats of an RE
void test_cut_inside_re(std::mt19937& rng) {
  Desc d;
  d.seq = 5;
  d.prb_count = 1;
  Desc next = d;
  next.seq = 6;

  // The chapter's example and its neighbours: 13 to 16 beats, then the next
  // job's start beat. Groups are erased unless all four REs arrived whole.
  for (int beats : {13, 14, 15, 16}) {
    const std::string id = "cut after " + std::to_string(beats) + " sample beats";
    Stimulus s = make_job(d, rng);
    Stimulus s2 = make_job(next, rng);
    JobModel m;
    feed(m, d);
    feed(m, next);
    Stimulus cut = s;
    cut.rx.resize(size_t(beats));
    feed(m, cut);
    feed(m, s2);
    check(m.run() == 2, id + ": jobs not completed");
    const JobResult& r = m.result(0);
    const int whole = beats / 2;
    const int groups_ok = whole / 4;
    Unpacked u = unpack(r, d);
    bool right = r.code == kLengthError && r.erased_res >= uint32_t(12 - 4 * groups_ok);
    for (int re = 4 * groups_ok; re < 12; re++) right &= u.erased[size_t(re)];
    check(right, id + ": code " + std::to_string(r.code) + ", " + std::to_string(r.erased_res) + " erased");
    JobResult alone = run_alone(d, s);
    bool kept = true;
    for (int re = 0; re < 4 * groups_ok; re++) kept &= u.erased[size_t(re)] == unpack(alone, d).erased[size_t(re)];
    check(kept, id + ": REs before the cut differ from the whole job");
    check(m.result(1).code == kOk && same_packet(m.result(1), run_alone(next, s2)),
          id + ": next job differs from the job alone");
  }

  // TLAST on an RE's first beat
  {
    Stimulus s = make_job(d, rng);
    Stimulus s2 = make_job(next, rng);
    s.rx.resize(15);
    s.rx.back().last = true;
    JobModel m;
    feed(m, d);
    feed(m, next);
    feed(m, s);
    feed(m, s2);
    check(m.run() == 2, "TLAST on a first beat: jobs not completed");
    Unpacked u = unpack(m.result(0), d);
    bool right = m.result(0).code == kLengthError;
    for (int re = 4; re < 12; re++) right &= u.erased[size_t(re)];
    check(right, "TLAST on a first beat: groups 1 and 2 not erased");
    check(same_packet(m.result(1), run_alone(next, s2)), "TLAST on a first beat: next job differs");
  }

  // A time-out between the two beats, cycle by cycle: the discarded first beat
  // counts as taken, so 9 beats join the allowance, and the late beats do not
  // count toward the next job's time-out
  {
    const int timeout = 60;
    Stimulus s = make_job(d, rng);
    Stimulus s2 = make_job(next, rng);
    JobModel m;
    m.config(0x10, timeout);
    feed(m, d);
    feed(m, next);
    Ports ports;
    ports.send(kStreamChan, s.chan);
    ports.send(kStreamRx, part(s.rx, 0, 15));
    ports.run(m, 40 + timeout);
    check(ports.expired.size() == 1 && ports.expired[0].first == 0, "time-out inside an RE: no time-out");
    check(m.running() == 1 && m.result(0).code == kInputTimeout, "time-out inside an RE: code");
    Unpacked u = unpack(m.result(0), d);
    bool right = true;
    for (int re = 0; re < 12; re++) right &= u.erased[size_t(re)] == (re >= 4);
    check(right, "time-out inside an RE: groups 1 and 2 not erased alone");
    check(m.drain(kStreamRx) == 9, "time-out inside an RE: allowance " + std::to_string(m.drain(kStreamRx)));
    ports.send(kStreamRx, part(s.rx, 15, s.rx.size()), 3);
    ports.send(kStreamChan, s2.chan, 20);
    ports.send(kStreamRx, s2.rx, timeout - 15);
    ports.drain(m, 5);
    check(ports.expired.size() == 1 && m.run() == 2 && same_packet(m.result(1), run_alone(next, s2)),
          "time-out inside an RE: next job");
  }
}

// R8-3: an iterative job at NR = 8 takes one a-priori record per RE
void test_apri_nr8(std::mt19937& rng) {
  Desc d;
  d.seq = 40;
  d.nt = 4;
  d.ns = 4;
  for (int l = 0; l < 4; l++) d.mod[l] = 2;
  d.prb_count = 2;
  d.t1 = 80;
  d.apri = 1;
  d.apri_scale = 0x40;
  const int n = d.llrs_per_re();
  const int llrs = n * d.res();

  auto apri_packet = [&](const std::vector<int>& bytes) {
    std::vector<StreamBeat> beats;
    for (size_t base = 0; base < bytes.size(); base += 16) {
      StreamBeat b;
      for (size_t i = 0; i < 16 && base + i < bytes.size(); i++) b.data[i / 4] |= uint32_t(bytes[base + i] & 0xFF) << (8 * (i % 4));
      beats.push_back(b);
    }
    beats.front().user = 1u | uint32_t(d.seq) << 1;
    beats.back().last = true;
    return beats;
  };
  auto run_with = [&](const Desc& desc, const Stimulus& s, const std::vector<StreamBeat>& apri) {
    JobModel m;
    feed(m, desc);
    feed(m, s);
    for (const StreamBeat& b : apri) m.push_apri(b.data, b.last, b.user);
    m.run();
    return m.result(0);
  };

  std::vector<int> zero(static_cast<size_t>(llrs), 0);
  std::vector<int> priors(static_cast<size_t>(llrs));
  for (int& v : priors) v = int(rng() % 256) - 128;
  std::mt19937 same(rng());
  std::mt19937 again = same;
  Stimulus s8 = make_job(d, same, 8, {6, 1, 4, 3}, 600, 40);
  Desc d4 = d;
  d4.nr_code = 0;
  Stimulus s4 = make_job(d4, again, 4, rows_of(4), 600, 40);
  Desc plain = d;
  plain.apri = 0;

  // All-zero priors give the plain job, and priors give what the NR = 4 job gives
  JobResult zero8 = run_with(d, s8, apri_packet(zero));
  check(zero8.code == kOk && zero8.apri_records.size() == size_t(d.res()) && same_packet(zero8, run_alone(plain, s8)),
        "iterative NR = 8 job with zero priors differs from the plain job");
  JobResult with8 = run_with(d, s8, apri_packet(priors));
  JobResult with4 = run_with(d4, s4, apri_packet(priors));
  check(with8.code == kOk && with4.code == kOk && same_packet(with8, with4),
        "iterative NR = 8 job differs from its NR = 4 form with the same priors");
  bool records = with8.apri_records.size() == size_t(d.res());
  for (int re = 0; re < d.res() && records; re++) {
    const ApriRec& rec = with8.apri_records[size_t(re)];
    int i = re * n;
    for (int l = 0; l < d.nt; l++)
      for (int q = 0; q < mod_bits(d.mod[l]); q++, i++) {
        int byte = priors[size_t(i)] == -128 ? -127 : priors[size_t(i)];
        records &= rec.llr[l][q] == byte && !rec.missing;
      }
  }
  check(records, "iterative NR = 8 job: records are not the packet's bytes RE by RE");

  // A short a-priori packet erases the REs without all their n LLRs, by RE
  std::vector<StreamBeat> short_apri = apri_packet(priors);
  short_apri.resize(10);
  short_apri.back().last = true;
  JobResult cut = run_with(d, s8, short_apri);
  Unpacked u = unpack(cut, d);
  bool right = cut.code == kLengthError;
  const Unpacked full = unpack(with8, d);
  for (int re = 0; re < d.res(); re++) {
    bool expect = (re + 1) * n > 160 || full.erased[size_t(re)];
    right &= u.erased[size_t(re)] == expect;
  }
  check(right, "iterative NR = 8 job: short a-priori packet erases other REs than those it cuts");

  // A sample packet at the other NR ends an iterative job like a plain one, and
  // the next iterative job takes its own a-priori packet
  Desc next = d;
  next.seq = d.seq + 1;
  Stimulus s_next = make_job(next, rng);
  Stimulus wrong = s8;
  Desc sent = d;
  sent.nr_code = 0;
  wrong.rx = make_job(sent, rng).rx;
  JobModel m;
  feed(m, d);
  feed(m, next);
  feed(m, wrong);
  feed(m, s_next);
  for (const StreamBeat& b : apri_packet(priors)) m.push_apri(b.data, b.last, b.user);
  std::vector<StreamBeat> next_apri = apri_packet(priors);
  next_apri.front().user = 1u | uint32_t(next.seq) << 1;
  for (const StreamBeat& b : next_apri) m.push_apri(b.data, b.last, b.user);
  check(m.run() == 2 && m.result(0).code == kNrMismatch && m.result(0).erased_res == uint32_t(d.res()),
        "iterative NR = 8 job with a mismatched sample packet");
  check(m.result(1).code == kOk && same_packet(m.result(1), run_with(next, s_next, next_apri)),
        "iterative job after an NR mismatch differs from the job alone");
}

// R8-4: the largest NR = 8 job, 14 symbols of 273 PRBs, whose beat counts pass 16 bits
void test_largest_job(std::mt19937& rng) {
  Desc d;
  d.seq = 77;
  d.nt = 1;
  d.ns = 1;
  d.mod[0] = 0;
  d.sym_first = 0;
  d.sym_count = 14;
  d.prb_first = 0;
  d.prb_count = 273;
  d.t1 = 4;
  Stimulus s = make_job(d, rng, 3000, 20);
  check(s.rx.size() == 91728 && s.chan.size() == 95550, "largest job: 91,728 sample and 95,550 channel beats");
  JobResult whole = run_alone(d, s);
  check(whole.code == kOk && whole.output_res == 45864 && wrong_bits(whole, d, s) == 0,
        "largest job: not detected whole, code " + std::to_string(whole.code));

  // One channel beat short and one surplus
  Stimulus shorter = s;
  shorter.chan.pop_back();
  shorter.chan.back().last = true;
  JobResult r = run_alone(d, shorter);
  Unpacked u = unpack(r, d);
  bool tail = true;
  for (size_t re = u.erased.size() - 4; re < u.erased.size(); re++) tail &= u.erased[re];
  check(r.code == kLengthError && tail && r.erased_res <= whole.erased_res + 4, "largest job one channel beat short");
  Stimulus longer = s;
  longer.chan.back().last = false;
  longer.chan.push_back(longer.chan[1]);
  longer.chan.back().last = true;
  r = run_alone(d, longer);
  check(r.code == kLengthError && r.erased_res == whole.erased_res, "largest job with a surplus channel beat");

  // A time-out after 10,000 samples leaves an allowance past 16 bits
  JobModel m;
  feed(m, d);
  for (const StreamBeat& b : s.chan) m.push_chan(b.data, b.last, b.user);
  for (size_t n = 0; n < 10000; n++) m.push_rx(s.rx[n].data, s.rx[n].last, s.rx[n].user);
  m.input_timeout(0);
  check(m.run() == 1 && m.result(0).code == kInputTimeout && m.drain(kStreamRx) == 81728,
        "largest job: allowance " + std::to_string(m.drain(kStreamRx)) + " after a time-out, expected 81,728");
}

// R8-5: a rejected job with NR code 2 sent at NR = 8, two symbols of 273 PRBs,
// cut by a time-out after 1,000 sample beats; the next job is OK
void test_invalid_nr_drain(std::mt19937& rng) {
  const int timeout = 4096;
  Desc d;
  d.seq = 200;
  d.nr_code = 2;
  d.nt = 1;
  d.ns = 1;
  d.mod[0] = 0;
  d.sym_first = 0;
  d.sym_count = 2;
  d.prb_first = 0;
  d.prb_count = 273;
  Desc sent = d;
  sent.nr_code = 1;
  Desc next = d;
  next.seq = 201;
  next.nr_code = 0;
  next.sym_count = 1;
  next.prb_count = 3;
  Stimulus s = make_job(sent, rng);
  Stimulus s2 = make_job(next, rng);
  check(s.rx.size() == 13104, "invalid NR: 13,104 sample beats at NR = 8");
  JobModel m;
  m.config(0x10, timeout);
  feed(m, d);
  feed(m, next);
  Ports ports;
  ports.send(kStreamChan, s.chan);
  ports.send(kStreamRx, part(s.rx, 0, 1000));
  ports.run(m, int(s.chan.size()) + timeout + 100);
  check(ports.expired.size() == 1 && ports.expired[0].first == 0, "invalid NR: drain not cut by a time-out");
  check(m.running() == 1 && m.result(0).code == kFieldError, "invalid NR: not FIELD_ERROR");
  check(m.drain(kStreamRx) == 12104,
        "invalid NR: sample allowance " + std::to_string(m.drain(kStreamRx)) + ", expected 12,104 at NR = 8");
  ports.send(kStreamRx, part(s.rx, 1000, s.rx.size()));
  ports.send(kStreamChan, s2.chan);
  ports.send(kStreamRx, s2.rx);
  ports.drain(m, 10);
  check(ports.expired.size() == 1, "invalid NR: the next job timed out behind the late beats");
  check(m.run() == 2 && m.result(1).code == kOk && same_packet(m.result(1), run_alone(next, s2)),
        "invalid NR: next job differs from the job alone");

  // Sent at NR = 4 instead, the rejected job meets a mismatch at its start
  // beats, which ends its drain there with the code still FIELD_ERROR
  Desc small = d;
  small.nr_code = 3;
  small.sym_count = 1;
  small.prb_count = 2;
  Desc small_sent = small;
  small_sent.nr_code = 0;
  Desc after = next;
  after.seq = small.seq + 1;
  Stimulus four = make_job(small_sent, rng);
  Stimulus s3 = make_job(after, rng);
  JobModel drained;
  feed(drained, small);
  feed(drained, after);
  feed(drained, four);
  check(drained.run() == 1 && drained.result(0).code == kFieldError && drained.result(0).code_mask == 1 << kFieldError,
        "invalid NR sent at NR = 4: not FIELD_ERROR alone");
  check(drained.drain(kStreamChan) == 49 && drained.drain(kStreamRx) == 47,
        "invalid NR sent at NR = 4: allowances " + std::to_string(drained.drain(kStreamChan)) + " and " +
            std::to_string(drained.drain(kStreamRx)) + ", expected 49 and 47 at NR = 8");
  feed(drained, s3);
  check(drained.run() == 2 && same_packet(drained.result(1), run_alone(after, s3)),
        "invalid NR sent at NR = 4: next job differs from the job alone");
}

}  // namespace

void test_nr8_units(std::mt19937& rng) {
  test_records_nr8(rng);
  test_embedding(rng);
  test_row_order(rng);
  test_qr_float_nr8(rng);
  test_qr_extremes_nr8(rng);
}

void test_nr8_jobs(std::mt19937& rng) {
  test_descriptor_nr();
  test_clean_nr8(rng);
  test_mixed_ring(rng);
  test_nr_mismatch(rng);
  test_cut_inside_re(rng);
  test_apri_nr8(rng);
  test_largest_job(rng);
  test_invalid_nr_drain(rng);
}
