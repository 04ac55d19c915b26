#!/usr/bin/env bash
# Builds and runs the hit port testbench at full size and at the small configuration.
set -u
cd "$(dirname "$0")/../../.."
out=${HIT_PORT_BUILD:-build/hit}

# With COV_DIR set, the build takes line and user coverage and each size writes its own file.
# The instrumented C++ is compiled without optimization, because its compile time dominates.
coverage=()
if [[ -n ${COV_DIR:-} ]]; then
  out=$COV_DIR
  coverage=(--coverage-line --coverage-user -j 2 -CFLAGS -O0
    -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0")
fi
mkdir -p "$out"
status=0
for size in full small; do
  params=()
  [[ $size == small ]] && params=(-GNumPorts=2 -GChPerPort=8 -GNumCores=2)
  if verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --top-module tb_hit_port \
      -Idv/unit/hit_port -f dv/unit/hit_port/hit_port.f "${params[@]}" "${coverage[@]}" --Mdir "$out/$size" \
      -o tb_hit_port -CFLAGS -O1 >"$out/$size.build.log" 2>&1; then
    cover_file=()
    [[ -n ${COV_DIR:-} ]] && cover_file=("+verilator+coverage+file+$out/$size.dat")
    "$out/$size/tb_hit_port" "${cover_file[@]}" +verilator+error+limit+1000000 >"$out/$size.log" 2>&1
  else
    echo "build failed, see $out/$size.build.log" >"$out/$size.log"
  fi
  echo "$size size:"
  grep -E "^[0-9]+ passed, [0-9]+ failed$" "$out/$size.log" | tail -1
  grep -q "^[0-9]* passed, 0 failed$" "$out/$size.log" || status=1
done
exit $status
