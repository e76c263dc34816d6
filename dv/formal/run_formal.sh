#!/usr/bin/env bash
# Run the proofs of dv/formal from the repository root and print one line each.
# Usage: dv/formal/run_formal.sh [PROOF...]   (default: the CI set, e.g. fifo:flops)
set -u
cd "$(dirname "$0")/../.."
out=build/formal
mkdir -p "$out"

# The reorder buffer's depth and the number of classification groups are
# package constants, so the small proofs read edited copies of the package.
derive() {
  local name=$1
  shift
  mkdir -p "$out/$name"
  cp rtl/dsd_pkg.sv "$out/$name/dsd_pkg.sv"
  local setting
  for setting in "$@"; do
    local constant=${setting%%=*} value=${setting#*=}
    sed -i -E "s/localparam int $constant = [0-9]+;/localparam int $constant = $value;/" "$out/$name/dsd_pkg.sv"
    if ! grep -q "localparam int $constant = $value;" "$out/$name/dsd_pkg.sv"; then
      echo "FAIL formal: could not set $constant = $value in a copy of rtl/dsd_pkg.sv"
      exit 1
    fi
  done
}
derive pkg_rob4 ROB_DEPTH=4 TAG_W=2
derive pkg_rob16 ROB_DEPTH=16 TAG_W=4
derive pkg_cls4 ROB_DEPTH=4 TAG_W=2 NUM_CLS_GROUPS=4 CLS_GROUP_W=2

# rob:full (128 entries) takes over half an hour and is left out of the CI set
proofs=(fifo:flops fifo:ram_control fifo:ram_data
  rob:small rob:medium
  packer:bytes packer:ends
  flow:flow flow:progress
  classifier:ownership classifier:progress)
[ $# -gt 0 ] && proofs=("$@")

run_one() {
  local unit=${1%%:*} task=${1#*:}
  local dir="build/formal/${unit}_${task}"
  local start=$SECONDS
  timeout "${PROOF_TIMEOUT:-1200}" sby -f -d "$dir" "dv/formal/$unit.sby" "$task" >"$dir.log" 2>&1
  local rc=$? took=$((SECONDS - start))
  # A bounded check passes only to its depth, and the line says so
  local mode depth kind=proved
  mode=$(grep -E "^($task: )?mode " "dv/formal/$unit.sby" | tail -1 | awk '{print $NF}')
  depth=$(grep -E "^($task: )?depth " "dv/formal/$unit.sby" | tail -1 | awk '{print $NF}')
  [ "$mode" = bmc ] && kind="bounded to depth $depth"
  if grep -q 'DONE (PASS' "$dir.log"; then
    echo "PASS $unit:$task ($kind, ${took} s)"
  elif [ $rc -eq 124 ]; then
    echo "FAIL $unit:$task (time-out after ${took} s)"
  else
    echo "FAIL $unit:$task ($(grep -o 'DONE ([A-Z]*' "$dir.log" | tail -1 | cut -c7-), ${took} s)"
  fi
}
export -f run_one

results=$(printf '%s\n' "${proofs[@]}" | xargs -P "${JOBS:-4}" -I{} bash -c 'run_one "$1"' _ {})
echo "$results"
failed=$(grep -c '^FAIL' <<<"$results")
echo "$(grep -c '^PASS' <<<"$results") proofs passed, $failed failed"
[ "$failed" -eq 0 ]
