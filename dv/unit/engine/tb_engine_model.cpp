// Engine testbench: one task through the model, with the park record of an extended run
#include <cstring>
#include <vector>

#include "../../model/dsd_model.h"

#if __has_include("svdpi.h")
#include "svdpi.h"
#else
typedef uint32_t svBitVecVal;
#endif

namespace {

int words_of(int bits) { return (bits + 31) / 32; }

}  // namespace

extern "C" {

// Returns 1 when the run parks; the result is then all zero apart from the copied fields
int tb_engine_model_run(const svBitVecVal* task_in, svBitVecVal* result, svBitVecVal* park) {
  int task_words = words_of(dsd::task_bits());
  std::vector<uint32_t> in(size_t(task_words), 0);
  for (int w = 0; w < task_words; w++) in[size_t(w)] = task_in[w];
  int spare = task_words * 32 - dsd::task_bits();
  if (spare) in.back() &= ~0u >> spare;
  dsd::Task task = dsd::unpack_task(in.data());
  dsd::EngineOut out = dsd::run_engine(task);
  std::memset(result, 0, sizeof(svBitVecVal) * size_t(words_of(dsd::result_bits())));
  std::memset(park, 0, sizeof(svBitVecVal) * size_t(words_of(dsd::park_bits())));
  dsd::pack_result(out.result, result);
  dsd::pack_park(out.park, park);
  return out.parked ? 1 : 0;
}
}
