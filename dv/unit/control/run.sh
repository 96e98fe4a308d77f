#!/usr/bin/env bash
set -euo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../../.." && pwd)
build=${BUILD_DIR:-/work/build/control}
mkdir -p "$build"
cd "$root"

# the low optimisation levels keep the C++ build of the bench short
verilator -Wall --binary --timing --assert \
  --x-initial unique --x-assign unique \
  --timescale 1ns/1ps \
  --top-module tb_ptg_control \
  --Mdir "$build/obj" --build-jobs 2 \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" \
  -o tb_ptg_control \
  dv/unit/control/waivers.vlt \
  -f dv/unit/control/files.f

# the exit status and the closing line must both report a pass
log="$build/tb_ptg_control.log"
status=0
"$build/obj/tb_ptg_control" +verilator+rand+reset+2 +verilator+seed+7 "$@" | tee "$log" || status=$?
if [ "$status" -ne 0 ]; then
  echo "TEST FAILED"
  exit "$status"
fi
if [ "$(grep -v '^- ' "$log" | tail -n 1)" != "TEST PASSED" ]; then
  echo "TEST FAILED"
  exit 1
fi
