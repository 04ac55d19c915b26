#!/usr/bin/env bash
# Builds and runs the time binner testbench at full size and at the small formal configuration.
set -u
cd "$(dirname "$0")/../../.."
out=${BINNER_BUILD:-build/bin}

# With COV_DIR set, the build takes line and user coverage and each size writes its own file.
# The instrumented C++ is compiled without optimization, because its compile time dominates.
coverage=()
if [[ -n ${COV_DIR:-} ]]; then
  out=$COV_DIR
  coverage=(--coverage-line --coverage-user -j 2 -CFLAGS -O0
    -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0")
fi
mkdir -p "$out"
passed=0
failed=0
run() {
  local name=$1
  shift
  local log="$out/$name.log"
  if verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 2 \
      -f dv/unit/binner/binner.f rtl/sva/cb_binner_chk.sv rtl/sva/cb_bin_lane_chk.sv rtl/sva/cb_bin_desc_chk.sv \
      dv/unit/binner/tb_binner.sv --top-module tb_binner --Mdir "$out/$name" -o tb_binner "${coverage[@]}" "$@" \
      >"$out/$name.build.log" 2>&1; then
    local cover_file=()
    [[ -n ${COV_DIR:-} ]] && cover_file=("+verilator+coverage+file+$out/$name.dat")
    "$out/$name/tb_binner" "${cover_file[@]}" >"$log" 2>&1
  else
    echo "build failed, see $out/$name.build.log" >"$log"
  fi
  grep -E "^(PASS|FAIL|ERROR|%Error|\[)" "$log" | head -60
  local line
  line=$(grep -E "^[0-9]+ passed, [0-9]+ failed$" "$log" | tail -1)
  if [[ -n "$line" ]] && ! grep -q "%Error" "$log"; then
    passed=$((passed + ${line%% passed*}))
    local f=${line#*, }
    failed=$((failed + ${f%% failed}))
  else
    echo "$name: run did not complete"
    failed=$((failed + 1))
  fi
}
run full
run small -GNumPorts=2 -GChPerPort=8
echo "$passed passed, $failed failed"
