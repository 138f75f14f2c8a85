#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : unit and top-level regression runner
# =============================================================================

set -uo pipefail
cd "$(dirname "$0")/.."

ROOT=$PWD
BUILD=${BUILD:-build}
[[ $BUILD == /* ]] || BUILD=$ROOT/$BUILD
TOP_LIST=dv/tests/top.list
KNOWN_LIST=dv/tests/known_issues.list
TB_FILELIST=dv/tb/tb.f
TB_BIN=$BUILD/tb/Vtb_top
CHAIN_FILELIST=dv/tb/tb_chain.f
CHAIN_BIN=$BUILD/tb_chain/Vtb_chain
CHAIN_TESTS="wsp_chain_bypass extest_chain"
DEFAULT_SEED=1
UNIT_TIMEOUT=${UNIT_TIMEOUT:-1800}
TEST_TIMEOUT=${TEST_TIMEOUT:-1800}
JOBS=${JOBS:-$(nproc)}
((JOBS > 8)) && JOBS=8
UNIT_JOBS=${UNIT_JOBS:-2}
TB_JOBS=${TB_JOBS:-$JOBS}
CHAIN_JOBS=${CHAIN_JOBS:-2}
FIRST_FAIL=${FIRST_FAIL:-0}

# COVERAGE=1 builds every bench with Verilator line and user coverage and
# leaves one data file per entry in $BUILD/coverage. COVERAGE_TOGGLE=1 adds
# toggle coverage (make coverage-toggle).
COVERAGE=${COVERAGE:-0}
COVERAGE_TOGGLE=${COVERAGE_TOGGLE:-0}
COVERAGE_DIR=$BUILD/coverage

export ROOT BUILD TB_BIN CHAIN_BIN CHAIN_TESTS DEFAULT_SEED UNIT_TIMEOUT TEST_TIMEOUT FIRST_FAIL
export COVERAGE COVERAGE_TOGGLE COVERAGE_DIR

# -----------------------------------------------------------------------------
# One entry
# -----------------------------------------------------------------------------
# Each run leaves build/results/<tag> holding PASS or FAIL and a reason.
# With FIRST_FAIL=1 (mutant runs) the first failing entry marks the run
# killed, and entries that have not started yet are skipped.
killed_mark() {
  [[ $FIRST_FAIL == 1 && -e $BUILD/results/killed ]]
}

record() {
  local file=$1
  local verdict=$2
  echo "$verdict $3 $4" >"$file"
  [[ $FIRST_FAIL == 1 && $verdict == FAIL ]] && touch "$BUILD/results/killed"
  return 0
}

run_unit() {
  local name=$1
  local log=$BUILD/unit/$name.log
  local verdict=PASS
  local reason=""

  if killed_mark; then
    echo "SKIP 0" >"$BUILD/results/unit_$name"
    return
  fi

  local start=$SECONDS

  # The bench is built on its own first, so that a build error is told
  # apart from a failing test. The build has no time limit of its own,
  # because a busy machine can stretch it well past the run limit.
  mkdir -p "$BUILD/unit/$name"
  if ((COVERAGE)); then
    rm -rf "$BUILD/unit/$name/coverage" "dv/unit/$name/coverage.dat"
    mkdir -p "$BUILD/unit/$name/coverage"
  fi
  local bench=$BUILD/unit/$name/obj/Vkz_${name}_tb
  local makefiles=()
  ((COVERAGE)) && makefiles=(-f Makefile -f "$ROOT/dv/cov/unit.mk")
  local status=0
  if make -C "dv/unit/$name" "${makefiles[@]}" -n BUILD="$BUILD/unit/$name" "$bench" \
    >/dev/null 2>&1; then
    make -C "dv/unit/$name" "${makefiles[@]}" BUILD="$BUILD/unit/$name" "$bench" >"$log" 2>&1
    status=$?
  fi
  if ((status == 0)); then
    timeout "$UNIT_TIMEOUT" make -C "dv/unit/$name" "${makefiles[@]}" BUILD="$BUILD/unit/$name" \
      >>"$log" 2>&1
    status=$?
  elif ((status != 124)); then
    status=125
  fi

  # Coverage data of every run of the bench, merged into one file
  if ((COVERAGE)); then
    [[ -f dv/unit/$name/coverage.dat ]] && mv "dv/unit/$name/coverage.dat" "$BUILD/unit/$name/coverage/"
    local parts=()
    local part
    for part in "$BUILD/unit/$name"/coverage/*.dat; do
      [[ -s $part ]] && parts+=("$part")
    done
    if ((${#parts[@]} > 0)); then
      verilator_coverage --write "$COVERAGE_DIR/unit_$name.dat" "${parts[@]}" >>"$log" 2>&1
    fi
  fi

  if ((status == 124)); then
    verdict=TIMEOUT reason="timeout after ${UNIT_TIMEOUT} s"
  elif ((status == 125)); then
    verdict=BUILD reason="bench did not build"
  elif ((status != 0)); then
    verdict=FAIL reason="exit $status"
  elif grep -qE '%Error|%Fatal' "$log"; then
    verdict=FAIL reason="error message in log"
  elif ! grep -qE ': [1-9][0-9]* passed, 0 failed' "$log"; then
    verdict=FAIL reason="no passing summary line"
  fi
  record "$BUILD/results/unit_$name" "$verdict" "$((SECONDS - start))" "$reason"
}

run_top() {
  local line=$1
  local name=${line%% *}
  local args=""
  [[ $line == *" "* ]] && args=${line#* }
  local seed=$DEFAULT_SEED

  if [[ $args =~ \+SEED=([0-9]+) ]]; then
    seed=${BASH_REMATCH[1]}
  else
    args="$args +SEED=$seed"
  fi
  local tag=${name}_s$seed
  local log=$BUILD/tests/$tag.log

  if killed_mark; then
    echo "SKIP 0" >"$BUILD/results/top_$tag"
    return
  fi

  local verdict=PASS
  local reason=""
  local start=$SECONDS
  local bin=$TB_BIN
  [[ " $CHAIN_TESTS " == *" $name "* ]] && bin=$CHAIN_BIN
  ((COVERAGE)) && args="$args +verilator+coverage+file+$COVERAGE_DIR/top_$tag.dat"

  # shellcheck disable=SC2086
  timeout "$TEST_TIMEOUT" "$bin" +TEST="$name" $args \
    +verilator+rand+reset+2 +verilator+seed+$((seed == 0 ? 1 : seed)) >"$log" 2>&1
  local status=$?

  if ((status == 124)); then
    verdict=TIMEOUT reason="timeout after ${TEST_TIMEOUT} s"
  elif ((status != 0)); then
    verdict=FAIL reason="exit $status"
  elif grep -qE 'TEST FAILED|%Error|%Fatal' "$log"; then
    verdict=FAIL reason=$(grep -m1 -E 'TEST FAILED|%Error|%Fatal' "$log" | cut -c1-80)
  elif ! grep -q 'TEST PASSED' "$log"; then
    verdict=FAIL reason="no TEST PASSED line"
  fi
  record "$BUILD/results/top_$tag" "$verdict" "$((SECONDS - start))" "$reason"
}

export -f killed_mark record run_unit run_top

# -----------------------------------------------------------------------------
# Entries
# -----------------------------------------------------------------------------
units=()
top_lines=()
setup_errors=()

for dir in dv/unit/*/; do
  [[ -d $dir ]] || continue
  name=$(basename "$dir")
  if [[ -f $dir/Makefile ]]; then
    units+=("$name")
  else
    setup_errors+=("unit/$name has no Makefile")
  fi
done

if [[ -f $TOP_LIST ]]; then
  while read -r line; do
    [[ -z $line || $line == \#* ]] && continue
    top_lines+=("$line")
  done <"$TOP_LIST"
  ((${#top_lines[@]} == 0)) && setup_errors+=("$TOP_LIST lists no test")
else
  setup_errors+=("$TOP_LIST is missing")
fi
for name in $CHAIN_TESTS; do
  top_lines+=("$name")
done

# Entries named on the command line (unit/<name> or a top-level test name)
if (($# > 0)); then
  selected_units=()
  selected_lines=()
  for entry in "$@"; do
    found=0
    if [[ $entry == unit/* ]]; then
      for name in "${units[@]}"; do
        [[ unit/$name == "$entry" ]] && selected_units+=("$name") && found=1
      done
    else
      for line in "${top_lines[@]}"; do
        [[ $line == "$entry" || ${line%% *} == "$entry" ]] && selected_lines+=("$line") && found=1
      done
    fi
    if ((found == 0)); then
      echo "run_tests: no test named '$entry'"
      exit 2
    fi
  done
  units=("${selected_units[@]}")
  top_lines=("${selected_lines[@]}")
  setup_errors=()
fi

declare -A known=()
if [[ -f $KNOWN_LIST ]]; then
  while read -r name reason; do
    [[ -z $name || $name == \#* ]] && continue
    known[$name]=$reason
  done <"$KNOWN_LIST"
fi

rm -rf "$BUILD/results"
mkdir -p "$BUILD/results" "$BUILD/unit" "$BUILD/tests" "$BUILD/tb"
if ((COVERAGE)); then
  rm -rf "$COVERAGE_DIR"
  mkdir -p "$COVERAGE_DIR"
fi

# -----------------------------------------------------------------------------
# Builds and runs
# -----------------------------------------------------------------------------
# Test tasks are kept out of line (no_inline_task), so that no C++
# function grows past what gcc optimizes in reasonable time. Verilator reports
# such tasks as IMPURE because they touch module variables. The waiver is safe
# here because they write testbench variables only. The design pins are driven
# by inlined processes or by event-triggered copies, whose scheduling is exact.
# The C++ is compiled at -O1, because gcc 12 at -O2 miscompiled a test
# coroutine (a KZ_SETUP read-back returned stale words) and ran no faster.
# The register header is found through -CFLAGS, because the DPI-C harness
# includes it by name.
# The C++ is written as many small files and never grouped, so that a
# mutant, which changes a few functions, recompiles only their files through
# the compiler cache. Grouping would also tie the files to the job count.
TB_FLAGS=(--binary --timing --assert -Wno-fatal -Wno-IMPURE --x-assign unique --x-initial unique
  --output-groups 0 --output-split 5000 --output-split-cfuncs 5000
  -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_GLOBAL=-O1 -CFLAGS "-I$ROOT/sw")
((COVERAGE)) && TB_FLAGS+=(--coverage-line --coverage-user "$ROOT/dv/cov/kz_cov.vlt")
((COVERAGE && COVERAGE_TOGGLE)) && TB_FLAGS+=(--coverage-toggle)

# Compiler cache, shared with the mutant copies under $BUILD/mutants
if [[ -z ${OBJCACHE+set} ]] && command -v ccache >/dev/null; then
  export OBJCACHE=ccache
fi
export CCACHE_DIR=${CCACHE_DIR:-$BUILD/ccache}
export CCACHE_BASEDIR=${CCACHE_BASEDIR:-$ROOT}
export CCACHE_NOHASHDIR=1

build_tb() {
  local filelist=$1
  local top=$2
  local dir=$3
  local jobs=$4
  local start=$SECONDS
  mkdir -p "$dir"
  verilator "${TB_FLAGS[@]}" -j "$jobs" -f "$filelist" --top-module "$top" -Mdir "$dir" \
    -o "V$top" >"$dir/build.log" 2>&1
  local status=$?
  echo "build: $top in $((SECONDS - start)) s, exit $status"
  return $status
}

# Long tests first in a regression, short tests first in a mutant run, which
# wants its first kill soon
LONG_TESTS="march_session_gap fuse_blank_otp session_budget fuse_model_selftest
  fuse_power_up_time bira_spare_dead fuse_tester_flow march_backgrounds bira_accumulate
  diag_2000_fails bira_reset_mid bira_main_spare_main bira_fail_every_read march_session_16
  extest_intest_ring bira_spare_stuck bira_dead_line march_transparency march_refused
  march_fault_disturb apb_firmware_flow bira_tester_flow extest_wrstn_stopped extest_mid_run
  bira_abort march_ucode apb_fail_run"

run_lines() {
  local jobs=$1
  shift
  local long_order=()
  local short_order=()
  local long
  local line
  for long in $LONG_TESTS; do
    for line in "$@"; do
      [[ ${line%% *} == "$long" ]] && long_order+=("$line")
    done
  done
  for line in "$@"; do
    [[ " $(echo $LONG_TESTS) " == *" ${line%% *} "* ]] || short_order+=("$line")
  done
  if [[ $FIRST_FAIL == 1 ]]; then
    printf '%s\n' "${short_order[@]}" "${long_order[@]}"
  else
    printf '%s\n' "${long_order[@]}" "${short_order[@]}"
  fi | xargs -d '\n' -P "$jobs" -I{} bash -c 'run_top "$1"' _ {}
}

# A testbench that does not build leaves a mark, and its tests are reported
# as not built
build_and_run() {
  local filelist=$1
  local top=$2
  local dir=$3
  local build_jobs=$4
  local test_jobs=$5
  shift 5
  if [[ ! -f $filelist ]]; then
    echo "$filelist is missing" >"$BUILD/results/unbuilt_$top"
  elif ! build_tb "$filelist" "$top" "$dir" "$build_jobs"; then
    echo "$top did not build, see $dir/build.log" >"$BUILD/results/unbuilt_$top"
  else
    run_lines "$test_jobs" "$@"
  fi
}

main_lines=()
chain_lines=()
for line in "${top_lines[@]}"; do
  if [[ " $CHAIN_TESTS " == *" ${line%% *} "* ]]; then
    chain_lines+=("$line")
  else
    main_lines+=("$line")
  fi
done

# The unit benches, the chain testbench and the main testbench go side by
# side, and the tests of each testbench start as soon as it is built
unit_pid=""
if ((${#units[@]} > 0)); then
  printf '%s\n' "${units[@]}" | xargs -d '\n' -P "$UNIT_JOBS" -I{} bash -c 'run_unit "$1"' _ {} &
  unit_pid=$!
fi

chain_pid=""
if ((${#chain_lines[@]} > 0)); then
  build_and_run "$CHAIN_FILELIST" tb_chain "$BUILD/tb_chain" "$CHAIN_JOBS" "$CHAIN_JOBS" \
    "${chain_lines[@]}" &
  chain_pid=$!
fi

if ((${#main_lines[@]} > 0)); then
  build_and_run "$TB_FILELIST" tb_top "$BUILD/tb" "$TB_JOBS" "$JOBS" "${main_lines[@]}"
fi

[[ -n $chain_pid ]] && wait "$chain_pid"
[[ -n $unit_pid ]] && wait "$unit_pid"

# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
passed=0
failed=0
known_failed=0
timed_out=0
unbuilt=0
skipped=0

report() {
  local name=$1
  local result=$2
  local label=${3:-$1}
  local verdict
  local seconds
  local reason
  read -r verdict seconds reason <<<"$result"

  if [[ $verdict == SKIP ]]; then
    skipped=$((skipped + 1))
    printf '  %-6s %s (after a failure)\n' SKIP "$label"
  elif [[ $verdict == PASS ]]; then
    passed=$((passed + 1))
    if [[ -v known[$name] ]]; then
      printf '  %-6s %s, %s s (listed as a known issue, now passes)\n' PASS "$label" "$seconds"
    else
      printf '  %-6s %s, %s s\n' PASS "$label" "$seconds"
    fi
  elif [[ -v known[$name] ]]; then
    known_failed=$((known_failed + 1))
    printf '  %-6s %s: %s (known issue: %s)\n' KNOWN "$label" "$reason" "${known[$name]}"
  else
    failed=$((failed + 1))
    [[ $verdict == TIMEOUT ]] && timed_out=$((timed_out + 1))
    [[ $verdict == BUILD ]] && unbuilt=$((unbuilt + 1))
    printf '  %-6s %s: %s\n' FAIL "$label" "$reason"
  fi
}

for error in "${setup_errors[@]}"; do
  failed=$((failed + 1))
  printf '  %-6s %s\n' FAIL "$error"
done

for name in "${units[@]}"; do
  report "unit/$name" "$(cat "$BUILD/results/unit_$name" 2>/dev/null || echo 'FAIL 0 no result')"
done

for top in tb_top tb_chain; do
  if [[ -f $BUILD/results/unbuilt_$top ]]; then
    printf '  %-6s %s\n' FAIL "$(cat "$BUILD/results/unbuilt_$top")"
  fi
done

for line in "${top_lines[@]}"; do
  name=${line%% *}
  seed=$DEFAULT_SEED
  [[ $line =~ \+SEED=([0-9]+) ]] && seed=${BASH_REMATCH[1]}
  top=tb_top
  [[ " $CHAIN_TESTS " == *" $name "* ]] && top=tb_chain
  if [[ -f $BUILD/results/unbuilt_$top ]]; then
    report "$name" "BUILD 0 $top not built" "$name +SEED=$seed"
  else
    report "$name" "$(cat "$BUILD/results/top_${name}_s$seed" 2>/dev/null || echo 'FAIL 0 no result')" \
      "$name +SEED=$seed"
  fi
done

summary="test: $passed passed, $failed failed"
((known_failed > 0)) && summary="$summary, $known_failed known"
((skipped > 0)) && summary="$summary, $skipped skipped"
echo "$summary"

# A mutant run must tell a failing test (1) from a build error (2) and from
# a wall-clock time-out (3), because only the first is a kill
if ((failed > timed_out + unbuilt)); then
  exit 1
elif ((unbuilt > 0)); then
  exit 2
elif ((timed_out > 0)); then
  exit 3
fi
