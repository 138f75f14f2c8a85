#!/usr/bin/env bash
# =============================================================================
# run_gls.sh : top-level tests on the gate-level netlist
# =============================================================================

set -uo pipefail
cd "$(dirname "$0")/../.."

ROOT=$PWD
NETLIST=${NETLIST:?NETLIST is not set}
LIBERTY=${LIBERTY:?LIBERTY is not set}
GLS_BUILD=${GLS_BUILD:?GLS_BUILD is not set}
TB_JOBS=${TB_JOBS:-2}
JOBS=${JOBS:-2}
TEST_TIMEOUT=${TEST_TIMEOUT:-3600}
TEST_LIST=dv/gls/gls.list

[[ -s $NETLIST ]] || { echo "gls: no netlist at $NETLIST"; exit 1; }
[[ -s $LIBERTY ]] || { echo "gls: no Liberty file at $LIBERTY"; exit 1; }
rm -rf "$GLS_BUILD"
mkdir -p "$GLS_BUILD/tests" "$GLS_BUILD/results"

# -----------------------------------------------------------------------------
# Cell models
# -----------------------------------------------------------------------------
start=$SECONDS
KZ_LIBERTY=$LIBERTY KZ_NETLIST=$NETLIST KZ_OUTPUT=$GLS_BUILD/kz_top_netlist.v \
  yosys -q -l "$GLS_BUILD/netlist.log" -c dv/gls/netlist.tcl >/dev/null 2>&1
status=$?
if ((status != 0)) || [[ ! -s $GLS_BUILD/kz_top_netlist.v ]]; then
  tail -n 20 "$GLS_BUILD/netlist.log"
  echo "gls: the netlist could not be modelled"
  exit 1
fi
echo "gls: netlist modelled in $((SECONDS - start)) s"

# -----------------------------------------------------------------------------
# Testbench
# -----------------------------------------------------------------------------
# The RTL file list of the testbench is swapped for the packages, the netlist
# and its kz_top shell. KZ_PNR_CLUSTER gives the testbench the cluster the
# netlist was built from. The property modules are left out, because they
# bind into units that the flat netlist no longer has.
sed -e "s#^-f rtl/kz_top.f#+incdir+rtl/common\nrtl/pkg/kz_misr_pkg.sv\nrtl/pkg/kz_pkg.sv\nrtl/pkg/kz_rom_pkg.sv\n$GLS_BUILD/kz_top_netlist.v\ndv/gls/kz_top_gls.sv#" \
  -e '\#^dv/formal/#d' dv/tb/tb.f >"$GLS_BUILD/gls.f"
grep -q kz_top_netlist "$GLS_BUILD/gls.f" || { echo "gls: tb.f has no rtl/kz_top.f line"; exit 1; }

start=$SECONDS
verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-IMPURE \
  --x-assign unique --x-initial unique +define+KZ_PNR_CLUSTER \
  -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_GLOBAL=-O1 -CFLAGS "-I$ROOT/sw" \
  -j "$TB_JOBS" -f "$GLS_BUILD/gls.f" --top-module tb_top -Mdir "$GLS_BUILD/tb" -o Vtb_top \
  >"$GLS_BUILD/build.log" 2>&1
status=$?
if ((status != 0)); then
  grep -m 10 -E '%Error' "$GLS_BUILD/build.log"
  echo "gls: the testbench did not build"
  exit 1
fi
echo "gls: testbench built in $((SECONDS - start)) s"

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
run_test() {
  local line=$1
  local name=${line%% *}
  local args=""
  [[ $line == *" "* ]] && args=${line#* }
  local seed=1
  [[ $args =~ \+SEED=([0-9]+) ]] && seed=${BASH_REMATCH[1]} || args="$args +SEED=$seed"
  local tag=${name}_s$seed
  local log=$GLS_BUILD/tests/$tag.log
  local verdict=PASS
  local reason=""
  local start=$SECONDS

  # shellcheck disable=SC2086
  timeout "$TEST_TIMEOUT" "$GLS_BUILD/tb/Vtb_top" +TEST="$name" $args \
    +verilator+rand+reset+2 +verilator+seed+$seed >"$log" 2>&1
  local status=$?

  if ((status == 124)); then
    verdict=FAIL reason="timeout after ${TEST_TIMEOUT} s"
  elif ((status != 0)); then
    verdict=FAIL reason="exit $status"
  elif grep -qE 'TEST FAILED|%Error|%Fatal' "$log"; then
    verdict=FAIL reason=$(grep -m1 -E 'TEST FAILED|%Error|%Fatal' "$log" | cut -c1-80)
  elif ! grep -q 'TEST PASSED' "$log"; then
    verdict=FAIL reason="no TEST PASSED line"
  fi
  echo "$verdict $((SECONDS - start)) $reason" >"$GLS_BUILD/results/$tag"
}

export -f run_test
export GLS_BUILD TEST_TIMEOUT

lines=()
while read -r line; do
  [[ -z $line || $line == \#* ]] && continue
  lines+=("$line")
done <"$TEST_LIST"
((${#lines[@]} > 0)) || { echo "gls: $TEST_LIST lists no test"; exit 1; }

printf '%s\n' "${lines[@]}" | xargs -d '\n' -P "$JOBS" -I{} bash -c 'run_test "$1"' _ {}

# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
passed=0
failed=0
for line in "${lines[@]}"; do
  name=${line%% *}
  seed=1
  [[ $line =~ \+SEED=([0-9]+) ]] && seed=${BASH_REMATCH[1]}
  read -r verdict seconds reason <<<"$(cat "$GLS_BUILD/results/${name}_s$seed" 2>/dev/null ||
    echo 'FAIL 0 no result')"
  if [[ $verdict == PASS ]]; then
    passed=$((passed + 1))
    printf '  %-6s %s +SEED=%s, %s s\n' PASS "$name" "$seed" "$seconds"
  else
    failed=$((failed + 1))
    printf '  %-6s %s +SEED=%s: %s\n' FAIL "$name" "$seed" "$reason"
  fi
done

echo "gls: $passed passed, $failed failed on $NETLIST"
((failed == 0))
