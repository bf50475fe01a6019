#!/usr/bin/env bash
# usage: scripts/verilate.sh NAME TOP_MODULE [verilator arguments] [-- runtime plusargs]
set -euo pipefail

if [ $# -lt 2 ]; then
  echo "usage: $0 NAME TOP_MODULE [verilator args] [-- plusargs]" >&2
  exit 2
fi
command -v verilator >/dev/null || { echo "error: verilator not on PATH" >&2; exit 127; }

name=$1
top=$2
shift 2

build_args=()
while [ $# -gt 0 ] && [ "$1" != "--" ]; do
  build_args+=("$1")
  shift
done
[ $# -gt 0 ] && shift

root=$(cd "$(dirname "$0")/.." && pwd)
obj=${DZ_BUILD_DIR:-$root/build/sim}/$name
mkdir -p "$obj"
cd "$root"

coverage_build=()
coverage_run=()
if [ "${DZ_COVERAGE:-0}" = 1 ]; then
  coverage_build=(--coverage-line --coverage-user)
  coverage_run=("+verilator+coverage+file+$obj/coverage.dat")
fi

verilator --binary --timing --assert "${coverage_build[@]}" -j "${DZ_VERILATOR_JOBS:-2}" \
  --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
  -Irtl/include -Irtl/prim -Mdir "$obj" --top-module "$top" -o "V$top" \
  rtl/lint/verilator.vlt "${build_args[@]}" >"$obj/build.log" 2>&1 || {
  tail -40 "$obj/build.log" >&2
  echo "error: verilator build of $name failed" >&2
  exit 1
}

exec "$obj/V$top" +verilator+rand+reset+2 "${coverage_run[@]}" "$@"
