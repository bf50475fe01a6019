#!/usr/bin/env bash
# usage: scripts/netlist_check.sh VARIANT NETLIST [OUT]
# Runs the two gate-level checks on a synthesized default build (make synth): reset from X in
# Icarus Verilog, and one top-level test in Verilator. VARIANT is l1 (build 0, top_ld_miss_hit)
# or l2 (build 1, l2tb_hit_b1). Each check prints PASS or FAIL with its wall time, CPU time and
# peak memory, and the script fails unless both pass. DZ_NETLIST_CHECKS=reset or =test runs one
# of them alone, DZ_NETLIST_TEST names another test line of the variant's list.
set -uo pipefail

if [ $# -lt 2 ]; then
  echo "usage: $0 l1|l2 NETLIST [OUT]" >&2
  exit 2
fi
variant=$1
netlist=$(realpath -m "$2")
out=$(realpath -m "${3:-build/netlist/$variant}")
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
checks=${DZ_NETLIST_CHECKS:-reset test}

case "$variant" in
  l1)
    build=0
    top=dz_l1_build
    test_line=${DZ_NETLIST_TEST:-top_ld_miss_hit}
    list=dv/tests/tests.list
    runner=dv/tests/run_top.sh
    define=
    ;;
  l2)
    build=1
    top=dz_l2_build
    test_line=${DZ_NETLIST_TEST:-l2tb_hit_b1}
    list=dv/l2tb/tests.list
    runner=dv/l2tb/run_l2tb.sh
    define=-DDZ_NL_L2
    ;;
  *)
    echo "FAIL unknown variant $variant (l1 or l2)"
    exit 1
    ;;
esac
mkdir -p "$out"

status=0
fail() {
  echo "FAIL $variant $*"
  status=1
}

# Wall time, CPU time and peak memory of a command, appended to the file given first
timed() {
  local file=$1
  shift
  /usr/bin/time -f "%e s wall clock, %U s user and %S s system CPU, peak memory %M kB" \
    -a -o "$file" "$@"
}

# TOOLS AND INPUTS
missing=0
for tool in verilator iverilog vvp /usr/bin/time; do
  command -v "$tool" >/dev/null || { fail "$tool is not on PATH"; missing=1; }
done
[ -f "$netlist" ] || { fail "no netlist at $netlist (run make synth first)"; missing=1; }
[ -n "${FLOW_HOME:-}" ] && [ -d "$FLOW_HOME/platforms/asap7/verilog/stdcell" ] ||
  { fail "FLOW_HOME does not hold the ASAP7 cell models"; missing=1; }
if [ "$missing" = 1 ]; then
  echo "FAIL $variant netlist checks could not run"
  exit 1
fi
if ! grep -q "^module $top(" "$netlist"; then
  echo "FAIL $variant netlist $netlist has no module $top"
  exit 1
fi
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
echo "$variant netlist $netlist ($(grep -c '_ASAP7_75t_R ' "$netlist") cell instances)"

# RESET FROM X
# Port widths and handshake bits come from the RTL's port types, through a small Verilator
# program, so the Icarus testbench needs none of the package's syntax.
fields=$out/fields
if [[ " $checks " != *" reset "* ]]; then
  echo "reset check not selected"
elif ! verilator --binary -Wno-fatal -Wno-lint -Wno-style -Irtl/include -Mdir "$fields" \
    -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" --top-module dz_nl_fields \
    -GBuild="$build" rtl/pkg/dz_pkg.sv dv/netlist/dz_nl_fields.sv -o Vdz_nl_fields \
    >"$out/fields.log" 2>&1 ||
  ! "$fields/Vdz_nl_fields" >"$out/fields.txt" 2>>"$out/fields.log"; then
  fail "port map of $top (log $out/fields.log)"
else
  sed -n 's/^width //p' "$out/fields.txt" >"$out/dz_nl_widths.svh"
  sed -n 's/^idle //p' "$out/fields.txt" >"$out/dz_nl_idle.svh"
  sed -n 's/^check //p' "$out/fields.txt" >"$out/dz_nl_checks.svh"
  echo "reset check: $(wc -l <"$out/dz_nl_checks.svh") handshake bits and tlbm_valid_o, irq_o"
  rm -f "$out/reset.time"
  # The PDK's models with their UDPs, and the macro models that the RTL simulations use
  if timed "$out/reset.time" iverilog -g2012 -DDZ_MACRO_X_START $define -I"$out" \
      -s dz_nl_reset_tb -o "$out/reset.vvp" dv/netlist/dz_nl_reset_tb.sv "$netlist" \
      "$cells"/asap7sc7p5t_*.v rtl/prim/asap7/*.sv >"$out/reset_build.log" 2>&1; then
    timed "$out/reset.time" vvp -n "$out/reset.vvp" >"$out/reset.log" 2>&1
    code=$?
    grep -E '^(PASS|FAIL)|judged' "$out/reset.log" | head -25
    sed 's/^/reset check build and run: /' "$out/reset.time"
    if [ "$code" != 0 ] || ! grep -q '^PASS' "$out/reset.log" || grep -q '^FAIL' "$out/reset.log"; then
      fail "netlist reset from X (exit status $code, log $out/reset.log)"
    else
      echo "PASS $variant netlist reset from X"
    fi
  else
    tail -20 "$out/reset_build.log"
    fail "Icarus build of the reset check (log $out/reset_build.log)"
  fi
fi

# TOP-LEVEL TEST
# The test's own line of the variant's list, run on the netlist at the same build and seed
line=$(awk -v name="$test_line" '$1 == name' "$list")
command=${line#"$test_line"}
if [[ " $checks " != *" test "* ]]; then
  echo "gate-level test not selected"
elif [ -z "$line" ] || ! [[ "$command" =~ ^\ +$runner\ $build\  ]] ||
    [[ "$command" =~ \ known\ *$ ]]; then
  fail "test $test_line is not a passing build-$build line of $list"
else
  echo "gate-level test:$command"
  rm -f "$out/test_build.time" "$out/test.time"
  # The testbench is built first on its own, so that build and run are measured apart
  export DZ_NETLIST=$netlist DZ_NETLIST_DIR=$out DZ_COVERAGE=0
  export DZ_BUILD_MINUTES=${DZ_NETLIST_BUILD_MINUTES:-180}
  export DZ_L2_BUILD_MINUTES=${DZ_NETLIST_BUILD_MINUTES:-180}
  export DZ_OPT_FLAGS=${DZ_NETLIST_OPT_FLAGS:-OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0}
  DZ_BUILD_ONLY=1 timed "$out/test_build.time" bash -c "$command" >"$out/test_build.log" 2>&1
  code=$?
  tail -3 "$out/test_build.log"
  sed 's/^/gate-level testbench build: /' "$out/test_build.time"
  if [ "$code" = 0 ]; then
    timed "$out/test.time" bash -c "$command" >"$out/test.log" 2>&1
    code=$?
    tail -5 "$out/test.log"
    sed 's/^/gate-level test run: /' "$out/test.time"
  else
    echo "FAIL testbench build" >"$out/test.log"
  fi
  if [ "$code" = 0 ] && grep -q '^PASS' "$out/test.log" && ! grep -q '^FAIL' "$out/test.log"; then
    echo "PASS $variant gate-level $test_line"
  else
    fail "gate-level $test_line (exit status $code, log $out/test.log)"
  fi
fi

if [ "$status" = 0 ] && [ "$checks" != "reset test" ]; then
  echo "PASS $variant selected netlist checks ($checks)"
elif [ "$status" = 0 ]; then
  echo "PASS $variant netlist checks"
else
  echo "FAIL $variant netlist checks"
fi
exit "$status"
