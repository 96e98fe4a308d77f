#!/usr/bin/env bash
set -uo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../../.." && pwd)
build=${BUILD_DIR:-/work/build/checks}
mkdir -p "$build"
log="$build/tb_ptg_checks.log"

fail() {
  echo "TEST FAILED"
  exit 1
}

cd "$root" || fail
verilator -Wall --binary --timing --assert \
  --x-initial unique --x-assign unique \
  --timescale 1ns/1ps \
  --top-module tb_ptg_checks \
  --Mdir "$build/obj" \
  -o tb_ptg_checks \
  -f dv/unit/checks/checks.f || fail

# The simulator prints its own $finish line, so the verdict is repeated as the last line.
"$build/obj/tb_ptg_checks" +verilator+quiet +verilator+rand+reset+2 +verilator+seed+11 "$@" \
  | tee "$log" || fail
grep -qx 'TEST PASSED' "$log" || fail
echo "TEST PASSED"
