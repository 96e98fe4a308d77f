#!/usr/bin/env bash
set -uo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../../.." && pwd)
build=${BUILD_DIR:-/work/build/extractor}
mkdir -p "$build"

failed() {
  echo "TEST FAILED"
  exit 1
}

# file list paths are relative to the repository root
cd "$root" || failed
mapfile -t sources < <(grep -v '^\s*$' dv/unit/extractor/files.f)
rtl=("${sources[@]:0:${#sources[@]}-1}")

# lint both instances through a wrapper that drives and reads every interface member
# The package serves every unit, so its unused members are only reported by the full-block lint.
verilator --lint-only -Wall dv/unit/extractor/lint.vlt "${rtl[@]}" \
  dv/unit/extractor/lint_ptg_extractor.sv --top-module lint_ptg_extractor || failed
slang --quiet -f rtl/lint/slang.f -Wno-unused-package-parameter -Wno-unused-package-typedef \
  "${rtl[@]}" dv/unit/extractor/lint_ptg_extractor.sv --top lint_ptg_extractor || failed

# same build flags as the regression
verilator --binary --timing --assert \
  --x-initial unique --x-assign unique \
  --timescale 1ns/1ps \
  rtl/lint/verilator.vlt \
  --top-module tb_ptg_extractor \
  --Mdir "$build/obj" \
  -o tb_ptg_extractor \
  -j 0 \
  -f dv/unit/extractor/files.f >"$build/build.log" 2>&1 || { cat "$build/build.log"; failed; }

# the exit status and the last line before the simulator's finish notice must both pass
log="$build/tb_ptg_extractor.log"
status=0
"$build/obj/tb_ptg_extractor" +verilator+rand+reset+2 +verilator+seed+11 +verilator+quiet "$@" \
  >"$log" 2>&1 || status=$?
grep -v '^- .*: Verilog \$finish$' "$log"
last=$(grep -v '^- .*: Verilog \$finish$' "$log" | tail -n 1)
if [ "$status" -ne 0 ] || [ "$last" != "TEST PASSED" ]; then
  failed
fi
