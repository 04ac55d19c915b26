#!/usr/bin/env bash
# Builds and runs the time binner testbench at full size and at the small formal configuration.
set -u
cd "$(dirname "$0")/../../.."
out=build/bin
mkdir -p "$out"
passed=0
failed=0
run() {
  local name=$1
  shift
  local log="$out/$name.log"
  if verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 2 \
      -f dv/unit/binner/binner.f rtl/sva/cb_binner_chk.sv rtl/sva/cb_bin_lane_chk.sv rtl/sva/cb_bin_desc_chk.sv \
      dv/unit/binner/tb_binner.sv --top-module tb_binner --Mdir "$out/$name" -o tb_binner "$@" \
      >"$out/$name.build.log" 2>&1; then
    "$out/$name/tb_binner" >"$log" 2>&1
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
