// Extrinsic bytes and a-posteriori decisions of a case folder with a-priori bytes, through the unit functions
#include <algorithm>
#include <cstdio>
#include <iterator>
#include <cstdlib>
#include <fstream>
#include <string>
#include <vector>

#include "../dsd_model.h"

using namespace dsd;

namespace {

struct Beat {
  uint32_t w[4] = {};
};

std::vector<Beat> read_hex(const std::string& path) {
  std::ifstream in(path);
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
    for (int word = 0; word < 4 && digits > size_t(8 * word); word++) {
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

int byte_of(const Beat& b, int n) { return int((b.w[n / 4] >> (8 * (n % 4))) & 0xFF); }

// apri_beats.hex of dv/gen/apri_float.py: {tuser[16:0], tlast, tkeep[15:0], tdata[127:0]} a line
bool read_apri_beats(const std::string& path, std::vector<StreamBeat>& beats) {
  std::ifstream in(path);
  if (!in) return false;
  std::string line;
  while (std::getline(in, line)) {
    if (line.size() != 41) continue;
    StreamBeat b;
    for (int word = 0; word < 4; word++)
      b.data[word] = uint32_t(std::stoul(line.substr(size_t(33 - 8 * word), 8), nullptr, 16));
    uint64_t top = std::stoull(line.substr(0, 9), nullptr, 16);
    b.last = ((top >> 16) & 1) != 0;
    b.user = uint32_t(top >> 17) & 0x1FFFFu;
    beats.push_back(b);
  }
  return true;
}

}  // namespace

int main(int argc, char** argv) {
  ApriRules rules;
  bool usage = argc != 4 && argc != 6;
  if (argc == 6) {
    std::string name = argv[5];
    rules.start_path = name.rfind("start", 0) == 0 || name.rfind("both", 0) == 0;
    rules.start_beside_s1 = name == "start" || name == "both";
    rules.same_bit = name.rfind("same", 0) == 0 || name.rfind("both", 0) == 0;
    const char* names[] = {"none", "start", "start_t1", "same", "both", "both_t1"};
    usage = std::string(argv[4]) != "--rules" || std::find(std::begin(names), std::end(names), name) == std::end(names);
  }
  if (usage) {
    std::fprintf(stderr,
                 "usage: apri_case CASE_DIR APRI_HEX OUT_HEX [--rules RULES]\n"
                 "  APRI_HEX holds one line per RE: its a-priori bytes in LLR-stream order, byte 0 lowest;\n"
                 "  the descriptor's APRI_SCALE applies. OUT_HEX gets per RE the output bytes and then\n"
                 "  the a-posteriori bits, the signs of L_D (layer l in bits 8l and up), one line each.\n"
                 "  RULES picks the model's a-priori rules: none, start (the start path beside S1),\n"
                 "  start_t1 (the start path within S1), same (the same-bit reference), both (the default)\n"
                 "  or both_t1. When CASE_DIR holds apri_beats.hex, the job also runs through the\n"
                 "  job-level model from those beats, and its packet must equal the RE-level bytes.\n");
    return 2;
  }
  set_apri_rules(rules);
  std::string dir = argv[1];
  std::vector<Beat> desc_words = read_hex(dir + "/desc.hex");
  std::vector<Beat> chan = read_hex(dir + "/chan.hex");
  std::vector<Beat> rx = read_hex(dir + "/rx.hex");
  std::vector<Beat> apri = read_hex(argv[2]);
  if (desc_words.size() != 16) return 2;
  uint32_t desc[16];
  for (int w = 0; w < 16; w++) desc[w] = desc_words[size_t(w)].w[0];
  JobCfg cfg = decode_descriptor(desc);
  const int res = cfg.sym_count * cfg.prb_count * kGroupsPerPrb * kGroupRes;
  const int nr = rx_count(cfg.nr8);
  const int chan_per_prb = chan_beats_per_prb(cfg.nr8);
  const int rx_per_re = rx_beats_per_re(cfg.nr8);
  if (cfg.reject || cfg.ni != 0 || !cfg.apri || int(rx.size()) < res * rx_per_re || int(apri.size()) < res ||
      int(chan.size()) < cfg.sym_count * cfg.prb_count * chan_per_prb) {
    std::fprintf(stderr, "case %s is not a complete plain-mode iterative job\n", dir.c_str());
    return 2;
  }
  int per_re = 0;
  for (int l = 0; l < cfg.nt; l++) per_re += mod_bits(cfg.mod[l]);
  if (per_re > 16) {
    std::fprintf(stderr, "more than 16 LLRs per RE do not fit one line of %s\n", argv[2]);
    return 2;
  }
  std::FILE* out = std::fopen(argv[3], "w");
  if (!out) return 2;

  Task task;
  task.nt = cfg.nt;
  task.t1 = cfg.t1;
  for (int i = 0; i < kMaxLayers; i++) task.b[i] = cfg.b[i];
  task.cap = cfg.cap;
  task.lmax = cfg.lmax;
  long visits = 0;
  long cap_hits = 0;
  long s2_cap_hits = 0;
  long clamped = 0;
  long erased = 0;
  std::vector<int> all_bytes;
  std::vector<bool> all_erased;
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
        std::string line;
        int posterior = 0;
        int count = 0;
        for (int l = 0; l < cfg.nt; l++) count += mod_bits(cfg.mod[l]);
        std::vector<int> bytes(size_t(count), 0);
        if (qr_out.erase == 0 && !saturated) {
          for (int k = 0; k < kMaxLayers; k++) {
            task.level_mod[k] = k < cfg.nt ? cfg.mod[qr_out.perm[k]] : 0;
            task.weight[k] = qr_out.weight[k];
            task.factor[k] = qr_out.factor[k];
          }
          for (int n = 0; n < kNumRbar; n++) task.rbar[n] = qr_out.rbar[n];
          int layer_bytes[kMaxLayers][kBitsMax] = {};
          int pos = 0;
          for (int l = 0; l < cfg.nt; l++)
            for (int q = 0; q < mod_bits(cfg.mod[l]); q++, pos++) layer_bytes[l][q] = byte_of(apri[size_t(e)], pos);
          clamped += apri_load(task, qr_out.perm, layer_bytes, cfg.apri_scale);
          Result result = engine(task);
          LlrOut llr_out = llr(result, cfg.llr_scale);
          visits += result.visits;
          cap_hits += result.s1_cap_hit;
          s2_cap_hits += result.s2_cap_hit;
          pos = 0;
          for (int l = 0; l < cfg.nt; l++) {
            int k = 0;
            while (qr_out.perm[k] != l) k++;
            for (int q = 0; q < mod_bits(cfg.mod[l]); q++) {
              int bit = (result.label[k] >> q) & 1;
              if (result.delta[k][q] < 0) bit ^= 1;
              posterior |= bit << (8 * l + q);
            }
            for (int q = 0; q < mod_bits(cfg.mod[l]); q++, pos++) bytes[size_t(pos)] = llr_out.llr[k][q];
          }
        } else {
          erased++;
        }
        for (int n = 0; n < count; n++) {
          all_bytes.push_back(int(int8_t(bytes[size_t(n)] & 0xFF)));
          all_erased.push_back(qr_out.erase != 0 || saturated);
        }
        for (int n = count - 1; n >= 0; n--) {
          char hex[3];
          std::snprintf(hex, sizeof hex, "%02x", bytes[size_t(n)] & 0xFF);
          line += hex;
        }
        std::fprintf(out, "%s %08x\n", line.c_str(), unsigned(posterior));
      }
    }
  }
  std::fclose(out);

  // The same job through the job-level model from the stream beats, when the folder has them
  std::vector<StreamBeat> apri_stream;
  if (read_apri_beats(dir + "/apri_beats.hex", apri_stream)) {
    JobModel m;
    m.push_desc(desc);
    for (size_t n = 0; n < chan.size(); n++) {
      uint32_t user = (n == 0 ? 1u : 0u) | (n % size_t(chan_per_prb) == 0 ? 2u : 0u);
      m.push_chan(chan[n].w, n + 1 == chan.size(), user);
    }
    for (size_t n = 0; n < rx.size(); n++)
      m.push_rx(rx[n].w, n + 1 == rx.size(),
                n == 0 ? 1u | uint32_t(cfg.seq) << 1 | uint32_t(cfg.nr8) << kRxTuserNrBit : 0u);
    for (const StreamBeat& b : apri_stream) m.push_apri(b.data, b.last, b.user);
    if (m.run() != 1) {
      std::fprintf(stderr, "%s: the job-level model did not complete the job\n", dir.c_str());
      return 1;
    }
    const JobResult& r = m.result(0);
    size_t pos = 0;
    long differ = 0;
    for (const OutBeat& b : r.beats)
      for (int i = 0; i < 16; i++) {
        if (!((b.keep >> i) & 1)) continue;
        int value = int(int8_t((b.data[i / 4] >> (8 * (i % 4))) & 0xFF));
        bool flag = ((b.user >> i) & 1) != 0;
        if (pos >= all_bytes.size() || value != all_bytes[pos] || flag != all_erased[pos]) differ++;
        pos++;
      }
    if (r.code != kOk || pos != all_bytes.size() || differ != 0) {
      std::fprintf(stderr, "%s: job-level model code %d, %zu LLRs, %ld differ from the RE-level bytes\n", dir.c_str(),
                   r.code, pos, differ);
      return 1;
    }
    std::printf("%s: the job-level model from apri_beats.hex gives the same %zu LLRs\n", dir.c_str(), pos);
  }
  std::printf("%s: %d REs, %ld erased, mean visits %.2f, %ld stage-1 cap hits, %ld stage-2 cap hits, %ld bytes of -128\n",
              dir.c_str(), res, erased, double(visits) / double(res - erased > 0 ? res - erased : 1), cap_hits,
              s2_cap_hits, clamped);
  return 0;
}
