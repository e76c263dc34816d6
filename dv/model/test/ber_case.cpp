// Sign BER of a target case folder through the reference model
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <string>
#include <vector>

#include "../dsd_model.h"

using namespace dsd;

namespace {

struct Beat {
  uint32_t w[4] = {};
};

std::vector<Beat> read_hex(const std::string& path, bool wide, bool required = true) {
  std::ifstream in(path);
  if (!in && !required) return {};
  if (!in) {
    std::fprintf(stderr, "cannot read %s\n", path.c_str());
    std::exit(2);
  }
  std::vector<Beat> beats;
  std::string line;
  while (std::getline(in, line)) {
    if (line.empty()) continue;
    Beat b;
    size_t digits = line.size();
    for (int word = 0; word < (wide ? 4 : 1); word++) {
      if (digits < size_t(8 * word)) break;
      size_t end = digits - size_t(8 * word);
      size_t start = end >= 8 ? end - 8 : 0;
      b.w[word] = uint32_t(std::stoul(line.substr(start, end - start), nullptr, 16));
    }
    beats.push_back(b);
  }
  return beats;
}

Cplx half_words(uint32_t word) {
  Cplx c;
  c.re = int16_t(word & 0xFFFF);
  c.im = int16_t(word >> 16);
  return c;
}

void usage() {
  std::fprintf(stderr,
               "usage: ber_case CASE_DIR [--t1 N] [--b B1,B2,B3,B4]\n"
               "  without options the job-level model runs the case's descriptor;\n"
               "  --t1 and --b run the unit functions with that budget instead (T1 may exceed 255)\n");
  std::exit(2);
}

}  // namespace

int main(int argc, char** argv) {
  if (argc < 2) usage();
  std::string dir = argv[1];
  int t1_override = -1;
  int b_override[kMaxLayers] = {-1, -1, -1, -1};
  for (int i = 2; i < argc; i++) {
    if (!std::strcmp(argv[i], "--t1") && i + 1 < argc) {
      t1_override = std::atoi(argv[++i]);
    } else if (!std::strcmp(argv[i], "--b") && i + 1 < argc) {
      if (std::sscanf(argv[++i], "%d,%d,%d,%d", &b_override[0], &b_override[1], &b_override[2], &b_override[3]) != 4)
        usage();
    } else {
      usage();
    }
  }

  std::vector<Beat> desc_words = read_hex(dir + "/desc.hex", false);
  std::vector<Beat> chan = read_hex(dir + "/chan.hex", true);
  std::vector<Beat> rx = read_hex(dir + "/rx.hex", true);
  std::vector<Beat> sent = read_hex(dir + "/bits.hex", false);
  // Slot cases carry no ML decisions, so only the visits are of use there
  std::vector<Beat> ml = read_hex(dir + "/ml.hex", false, false);
  const bool have_ml = !ml.empty();
  if (desc_words.size() != 16) usage();
  uint32_t desc[16];
  for (int w = 0; w < 16; w++) desc[w] = desc_words[size_t(w)].w[0];
  JobCfg cfg = decode_descriptor(desc);
  const int res = cfg.sym_count * cfg.prb_count * kGroupsPerPrb * kGroupRes;
  const int nr = rx_count(cfg.nr8);
  const int chan_per_prb = chan_beats_per_prb(cfg.nr8);
  const int rx_per_re = rx_beats_per_re(cfg.nr8);
  const int rx_beats = res * rx_per_re;
  const int chan_beats = cfg.sym_count * cfg.prb_count * chan_per_prb;
  if (int(rx.size()) < rx_beats || int(sent.size()) < res || (have_ml && int(ml.size()) < res) ||
      int(chan.size()) < chan_beats) {
    std::fprintf(stderr, "case files in %s are incomplete\n", dir.c_str());
    return 2;
  }

  // Hard decisions per RE and layer, label bits in the order of bits.hex
  std::vector<uint32_t> decided(size_t(res), 0);
  std::vector<bool> erased(size_t(res), false);
  long visits = 0;
  long cap_hits = 0;
  long s1_visits = 0;
  bool unit_chain = t1_override >= 0 || b_override[0] >= 0;

  if (!unit_chain) {
    JobModel model;
    model.config(0x10, 0x10000);
    model.push_desc(desc);
    for (int n = 0; n < chan_beats; n++) {
      uint32_t user = (n % chan_per_prb == 0 ? 2u : 0u) | (n == 0 ? 1u : 0u);
      model.push_chan(chan[size_t(n)].w, n + 1 == chan_beats, user);
    }
    for (int n = 0; n < rx_beats; n++) {
      uint32_t user = n == 0 ? (1u | (uint32_t(cfg.seq) << 1) | (uint32_t(cfg.nr8) << kRxTuserNrBit)) : 0u;
      model.push_rx(rx[size_t(n)].w, n + 1 == rx_beats, user);
    }
    if (model.run() != 1 || !model.result(0).has_packet) {
      std::fprintf(stderr, "the job did not complete in the model\n");
      return 1;
    }
    const JobResult& job = model.result(0);
    std::vector<int> bytes;
    std::vector<bool> flags;
    for (const OutBeat& beat : job.beats)
      for (int n = 0; n < 16; n++) {
        if (!((beat.keep >> n) & 1)) continue;
        bytes.push_back(int(int8_t((beat.data[n / 4] >> (8 * (n % 4))) & 0xFF)));
        flags.push_back((beat.user >> n) & 1);
      }
    size_t pos = 0;
    for (int e = 0; e < res; e++)
      for (int l = 0; l < cfg.nt; l++)
        for (int q = 0; q < mod_bits(cfg.mod[l]); q++, pos++) {
          if (pos >= bytes.size()) {
            std::fprintf(stderr, "LLR packet too short\n");
            return 1;
          }
          if (flags[pos]) erased[size_t(e)] = true;
          if (bytes[pos] < 0) decided[size_t(e)] |= 1u << (8 * l + q);
        }
  } else {
    Task task;
    task.nt = cfg.nt;
    task.t1 = t1_override >= 0 ? t1_override : cfg.t1;
    int t2 = 0;
    for (int i = 0; i < kMaxLayers; i++) {
      task.b[i] = b_override[i] >= 0 ? b_override[i] : cfg.b[i];
      if (i < cfg.nt) t2 += task.b[i] * (cfg.nt - i);
    }
    task.cap = task.t1 + t2;
    task.lmax = cfg.lmax;
    int e = 0;
    for (int unit = 0; unit < cfg.sym_count * cfg.prb_count; unit++) {
      const Beat& header = chan[size_t(unit * chan_per_prb)];
      for (int g = 0; g < kGroupsPerPrb; g++) {
        Group group;
        group.nr8 = cfg.nr8;
        group.sigma2 = header.w[0];
        if (group.sigma2 == 0) group.erase |= 1 << kEraseSigma0;
        if (header.w[1] & 1u) group.erase |= 1 << kEraseSaturated;
        for (int r = 0; r < nr; r++)
          for (int l = 0; l < cfg.nt; l++)
            group.h[r][l] = half_words(chan[size_t(unit * chan_per_prb + 1 + nr * g + r)].w[l]);
        QrOut qr_out = qr(group, cfg, 0x10);
        for (int i = 0; i < kGroupRes; i++, e++) {
          Rx sample;
          sample.nr8 = cfg.nr8;
          for (int r = 0; r < nr; r++)
            sample.y[r] = half_words(rx[size_t(e * rx_per_re + r / kRxPerBeat)].w[r % kRxPerBeat]);
          bool saturated = false;
          rotate(qr_out, sample, cfg.nt, task.ybar, saturated);
          if (qr_out.erase != 0 || saturated) {
            erased[size_t(e)] = true;
            continue;
          }
          for (int k = 0; k < kMaxLayers; k++) {
            task.level_mod[k] = k < cfg.nt ? cfg.mod[qr_out.perm[k]] : 0;
            task.weight[k] = qr_out.weight[k];
            task.factor[k] = qr_out.factor[k];
          }
          for (int n = 0; n < kNumRbar; n++) task.rbar[n] = qr_out.rbar[n];
          SearchTrace trace;
          Result result = engine(task, &trace);
          visits += result.visits;
          s1_visits += trace.s1_visits;
          if (result.s1_cap_hit) cap_hits++;
          for (int k = 0; k < cfg.nt; k++) decided[size_t(e)] |= uint32_t(result.label[k]) << (8 * qr_out.perm[k]);
        }
      }
    }
  }

  // Erased REs count as bit errors, as in the block's BER test
  long bits = 0;
  long errors = 0;
  long ml_errors = 0;
  long erased_res = 0;
  for (int e = 0; e < res; e++) {
    if (erased[size_t(e)]) erased_res++;
    for (int l = 0; l < cfg.nt; l++)
      for (int q = 0; q < mod_bits(cfg.mod[l]); q++) {
        int bit = 8 * l + q;
        uint32_t truth = (sent[size_t(e)].w[0] >> bit) & 1;
        bits++;
        if (erased[size_t(e)] || ((decided[size_t(e)] >> bit) & 1) != truth) errors++;
        if (have_ml && ((ml[size_t(e)].w[0] >> bit) & 1) != truth) ml_errors++;
      }
  }
  if (have_ml && ml_errors == 0) {
    std::fprintf(stderr, "no ML errors in the case\n");
    return 1;
  }
  std::printf("%s: %d REs, %s, ber_model=%.6f", dir.c_str(), res, unit_chain ? "unit chain" : "job-level model",
              double(errors) / double(bits));
  if (have_ml)
    std::printf(" ber_ml=%.6f ratio=%.4f", double(ml_errors) / double(bits), double(errors) / double(ml_errors));
  std::printf(" erased_res=%ld", erased_res);
  if (unit_chain)
    std::printf(" T1=%d b=%d,%d,%d,%d mean_visits=%.2f mean_s1_visits=%.2f s1_cap_hits=%ld",
                t1_override >= 0 ? t1_override : cfg.t1,
                b_override[0] >= 0 ? b_override[0] : cfg.b[0], b_override[1] >= 0 ? b_override[1] : cfg.b[1],
                b_override[2] >= 0 ? b_override[2] : cfg.b[2], b_override[3] >= 0 ? b_override[3] : cfg.b[3],
                double(visits) / double(res - erased_res), double(s1_visits) / double(res - erased_res), cap_hits);
  std::printf("\n");
  return 0;
}
