// A-priori values and the penalty A(x) of iterative jobs
#include <algorithm>

#include "dsd_model.h"

namespace dsd {

int apri_metric(int byte, int apri_scale, bool* clamped) {
  int value = int(int8_t(byte & 0xFF));
  if (clamped) *clamped = value == -128;
  if (value == -128) value = -127;
  return value * (apri_scale & 0xFF);
}

// Axis 0 carries the even label bits, axis 1 the odd ones
uint32_t apri_axis_penalty(int mod, int index, int axis, const int apri_llr[kBitsMax]) {
  int n = (mod & 3) + 1;
  int bits = axis_bits_of_index(mod, index);
  uint32_t sum = 0;
  for (int p = 0; p < n; p++) {
    int llr = apri_llr[2 * p + (axis & 1)];
    int bit = (bits >> p) & 1;
    if ((llr > 0 && bit == 1) || (llr < 0 && bit == 0)) sum += uint32_t(llr < 0 ? -llr : llr);
  }
  return sum;
}

uint32_t apri_penalty(int mod, int index_re, int index_im, const int apri_llr[kBitsMax]) {
  return apri_axis_penalty(mod, index_re, 0, apri_llr) + apri_axis_penalty(mod, index_im, 1, apri_llr);
}

int apri_point_label(int mod, int nearest_label, const int apri_llr[kBitsMax]) {
  int label = nearest_label;
  for (int q = 0; q < mod_bits(mod); q++) {
    if (apri_llr[q] > 0) label &= ~(1 << q);
    if (apri_llr[q] < 0) label |= 1 << q;
  }
  return label;
}

int apri_load(Task& task, const int perm[kMaxLayers], const int bytes[kMaxLayers][kBitsMax], int apri_scale) {
  int clamped_count = 0;
  int nt = std::min(std::max(task.nt, 0), kMaxLayers);
  int ns = task.ns == 0 ? nt : std::min(task.ns, nt);
  task.apri = true;
  for (int k = 0; k < kMaxLayers; k++)
    for (int q = 0; q < kBitsMax; q++) task.apri_llr[k][q] = 0;
  for (int k = 0; k < ns; k++) {
    int layer = perm[k] & 3;
    for (int q = 0; q < mod_bits(task.level_mod[k]); q++) {
      bool clamped = false;
      task.apri_llr[k][q] = apri_metric(bytes[layer][q], apri_scale, &clamped);
      if (clamped) clamped_count++;
    }
  }
  return clamped_count;
}

}  // namespace dsd
