#!/usr/bin/env bash
# Builds the reference model's self-test, runs it and compares the constellations with py3gpp
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${BUILD_DIR:-$root/build/model}
mkdir -p "$build"
cd "$root"

g++ -std=c++17 -O2 -Wall -Wextra -Werror -o "$build/test_model" \
  dv/model/test/test_model.cpp dv/model/test/test_search.cpp dv/model/test/test_job.cpp \
  dv/model/test/test_health.cpp dv/model/test/test_interference.cpp dv/model/test/test_lookahead.cpp dv/model/test/test_apri.cpp \
  dv/model/test/test_apri_job.cpp dv/model/test/test_nr8.cpp \
  dv/model/dsd_model_constellation.cpp dv/model/dsd_model_records.cpp \
  dv/model/dsd_model_search.cpp dv/model/dsd_model_apri.cpp dv/model/dsd_model_qr.cpp dv/model/dsd_model_rotate.cpp \
  dv/model/dsd_model_job.cpp dv/model/dsd_model_health.cpp

# The DPI layer has no main, so it is only compiled
g++ -std=c++17 -O2 -Wall -Wextra -Werror -c -o "$build/dsd_model_dpi.o" dv/model/dsd_model_dpi.cpp

# Sign BER of a target case folder, run by hand (see dv/model/README.rst)
g++ -std=c++17 -O2 -Wall -Wextra -Werror -o "$build/ber_case" dv/model/test/ber_case.cpp \
  dv/model/dsd_model_constellation.cpp dv/model/dsd_model_records.cpp \
  dv/model/dsd_model_search.cpp dv/model/dsd_model_apri.cpp dv/model/dsd_model_qr.cpp dv/model/dsd_model_rotate.cpp \
  dv/model/dsd_model_job.cpp dv/model/dsd_model_health.cpp

# Extrinsic bytes of a case folder with a-priori bytes, run by dv/gen/apri_float.py
g++ -std=c++17 -O2 -Wall -Wextra -Werror -o "$build/apri_case" dv/model/test/apri_case.cpp \
  dv/model/dsd_model_constellation.cpp dv/model/dsd_model_records.cpp \
  dv/model/dsd_model_search.cpp dv/model/dsd_model_apri.cpp dv/model/dsd_model_qr.cpp dv/model/dsd_model_rotate.cpp \
  dv/model/dsd_model_job.cpp dv/model/dsd_model_health.cpp

status=0
"$build/test_model" "$@" > "$build/selftest.log" || status=$?
grep -v '^TEST PASSED$' "$build/selftest.log" || true
if [ "$status" -ne 0 ] || ! grep -q '^TEST PASSED$' "$build/selftest.log"; then
  echo "model self-test failed"
  exit 1
fi

# The QR comparison with floating point on more seeds than the full run
for seed in 1 2 3 4 5 6 7 8 9 10; do
  if ! "$build/test_model" --qr-float +seed=$seed > "$build/qr_seed$seed.log"; then
    grep -v '^TEST PASSED$' "$build/qr_seed$seed.log" || true
    echo "QR comparison failed on seed $seed"
    exit 1
  fi
  grep '^QR weights' "$build/qr_seed$seed.log" | sed "s/^/seed $seed: /"
done

# The groups that draw random cases and run in seconds, on nine more seeds. The
# searches against exhaustive and second implementations and the interference
# group take minutes each, so they run on seed 1 only.
quick=records,first_descent,stage2,llr,qr_float,qr_extremes,determinism,jobs,health,lookahead,apri,apri_jobs,nr8,nr8_jobs
printf '%s\n' 2 3 4 5 6 7 8 9 10 | xargs -P 3 -I{} sh -c \
  "'$build/test_model' +seed={} +only=$quick > '$build/quick_seed{}.log' 2>&1" || true
failed=0
for seed in 2 3 4 5 6 7 8 9 10; do
  grep -q '^TEST PASSED$' "$build/quick_seed$seed.log" && continue
  grep '^FAIL' "$build/quick_seed$seed.log" | sed "s/^/seed $seed: /" || true
  echo "model self-test failed on seed $seed"
  failed=1
done
[ "$failed" -eq 0 ] || exit 1
echo "self-test groups $quick passed on seeds 2 to 10"

python3 dv/model/test/check_constellation.py "$build/test_model"
echo "TEST PASSED"
