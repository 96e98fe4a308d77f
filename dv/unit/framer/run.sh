#!/usr/bin/env bash
set -uo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../../.." && pwd)
build=${BUILD_DIR:-/work/build/framer}
mkdir -p "$build"

failed() {
  echo "TEST FAILED"
  exit 1
}

# file list paths are relative to the repository root
cd "$root" || failed
mapfile -t sources < <(grep -v '^\s*$' dv/unit/framer/files.f)
hdl=("${sources[@]:1}")

# lint, with the testbench as the top so that every interface member is driven and read
# The package serves every unit, so its unused members are only reported by the full-block lint.
verilator --lint-only -Wall "${sources[@]}" --top-module tb_ptg_framer || failed
slang --quiet -f rtl/lint/slang.f -Wno-unused-package-parameter -Wno-unused-package-typedef \
  "${hdl[@]}" --top tb_ptg_framer || failed

verilator -Wall --binary --timing --assert \
  --x-initial unique --x-assign unique \
  --timescale 1ns/1ps \
  --top-module tb_ptg_framer \
  --Mdir "$build/obj" \
  -o tb_ptg_framer \
  "${sources[@]}" >"$build/build.log" 2>&1 || { cat "$build/build.log"; failed; }

# the exit status and the last line before the simulator's finish notice must both pass
log="$build/tb_ptg_framer.log"
status=0
"$build/obj/tb_ptg_framer" +verilator+rand+reset+2 +verilator+seed+7 +verilator+quiet "$@" \
  >"$log" 2>&1 || status=$?
grep -v '^- .*: Verilog \$finish$' "$log"
last=$(grep -v '^- .*: Verilog \$finish$' "$log" | tail -n 1)
if [ "$status" -ne 0 ] || [ "$last" != "TEST PASSED" ]; then
  failed
fi
