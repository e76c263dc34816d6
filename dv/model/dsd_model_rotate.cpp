// Rotation of one RE by the QR unit's filter
#include <algorithm>

#include "dsd_model.h"

namespace dsd {

void rotate(const QrOut& group, const Rx& rx, int nt, Cplx ybar[kMaxLayers], bool& saturated) {
  saturated = false;
  const int nr = rx_count(group.nr8);
  for (int k = 0; k < kMaxLayers; k++) {
    int64_t acc_re = 0;
    int64_t acc_im = 0;
    for (int r = 0; r < nr; r++) {
      const Cplx& f = group.filt[k][r];
      const Cplx& y = rx.y[r];
      acc_re += f.re * y.re - f.im * y.im;
      acc_im += f.re * y.im + f.im * y.re;
    }
    int shift = group.filt_exp[k];
    int64_t half = shift > 0 ? int64_t(1) << (shift - 1) : 0;
    bool clipped = false;
    auto scale = [&](int64_t acc) {
      int64_t v = (acc + half) >> shift;
      int64_t s = std::min<int64_t>(std::max<int64_t>(v, -32768), 32767);
      if (s != v) clipped = true;
      return s;
    };
    ybar[k].re = scale(acc_re);
    ybar[k].im = scale(acc_im);
    if (clipped && k < nt) saturated = true;
  }
}

}  // namespace dsd
