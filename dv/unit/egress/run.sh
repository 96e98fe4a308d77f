#!/usr/bin/env bash
set -uo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../../.." && pwd)
build=${BUILD_DIR:-$root/build/egress}
mkdir -p "$build"
cd "$root"

# the default build and the build without the audit stream, each on its own seed
status=0
for variant in "audit 1 1" "no_audit 0 2"; do
  read -r name audit seed <<<"$variant"
  log="$build/$name.log"
  mkdir -p "$build/$name"
  if ! verilator --binary --timing --assert \
    --x-initial unique --x-assign unique \
    --timescale 1ns/1ps \
    rtl/lint/verilator.vlt \
    --top-module tb_ptg_egress \
    --Mdir "$build/$name/obj" \
    -o sim \
    -j 0 \
    -GAUDIT_ENABLE="$audit" \
    -f dv/unit/egress/files.f >"$build/$name.build.log" 2>&1; then
    echo "$name: build failed, see $build/$name.build.log"
    status=1
    continue
  fi
  "$build/$name/obj/sim" +verilator+rand+reset+2 +verilator+seed+"$seed" +seed="$seed" "$@" \
    >"$log" 2>&1
  result=$?
  grep -v '^- ' "$log"
  last=$(grep -v '^- ' "$log" | grep -v '^$' | tail -n 1)
  if [ "$result" -ne 0 ] || [ "$last" != "TEST PASSED" ]; then
    echo "$name: failed, see $log"
    status=1
  fi
done

if [ "$status" -ne 0 ]; then
  echo "TEST FAILED"
  exit 1
fi
echo "TEST PASSED"
