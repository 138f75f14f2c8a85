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
PNR_LIST=dv/tests/top_pnr.list
KNOWN_LIST=dv/tests/known_issues.list
TB_FILELIST=dv/tb/tb.f
TB_BIN=$BUILD/tb/Vtb_top
PNR_BIN=$BUILD/tb_pnr/Vtb_top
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

# Further Verilator options for the top-level testbench, such as the
# +define+KZ_PNR_CLUSTER of a mutant run
read -ra TB_OPTIONS <<<"${TB_OPTIONS:-}"

# COVERAGE=1 builds every bench with Verilator line and user coverage and
# leaves one data file per entry in $BUILD/coverage. COVERAGE_TOGGLE=1 adds
# toggle coverage (make coverage-toggle).
# UNIT_COVERAGE=1 does the same for the unit benches alone (mutant runs).
COVERAGE=${COVERAGE:-0}
COVERAGE_TOGGLE=${COVERAGE_TOGGLE:-0}
UNIT_COVERAGE=${UNIT_COVERAGE:-$COVERAGE}
COVERAGE_DIR=$BUILD/coverage

export ROOT BUILD TB_BIN PNR_BIN CHAIN_BIN CHAIN_TESTS DEFAULT_SEED UNIT_TIMEOUT TEST_TIMEOUT
export FIRST_FAIL
export COVERAGE COVERAGE_TOGGLE UNIT_COVERAGE COVERAGE_DIR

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

# CPU seconds (user and system) of the finished children of this shell, in
# milliseconds. The times builtin must run in this shell, not in a command
# substitution, whose own children are none.
cpu_now() {
  local file=$BUILD/results/.times_$BASHPID
  local user
  local system
  local value
  times >"$file"
  { read -r _ && read -r user system; } <"$file"
  rm -f "$file"
  CPU_MS=0
  for value in "$user" "$system"; do
    CPU_MS=$((CPU_MS + 60000 * ${value%%m*}))
    value=${value#*m}
    value=${value%s}
    CPU_MS=$((CPU_MS + 10#${value/./}))
  done
}

# One line per build or run in $BUILD/results/cpu.tsv: name, wall and CPU
log_cpu() {
  printf '%s\t%d\t%d\n' "$1" "$2" "$(((${3} + 500) / 1000))" >>"$BUILD/results/cpu.tsv"
}

run_unit() {
  local name=$1
  local dir=${name%%.*}
  local settings=()
  [[ $name == *.rows* ]] && settings=(ROWS="${name##*.rows}")
  local log=$BUILD/unit/$name.log
  local verdict=PASS
  local reason=""

  if killed_mark; then
    echo "SKIP 0" >"$BUILD/results/unit_$name"
    return
  fi

  local start=$SECONDS
  cpu_now
  local cpu_start=$CPU_MS

  # The bench is built on its own first, so that a build error is told
  # apart from a failing test. The build has no time limit of its own,
  # because a busy machine can stretch it well past the run limit.
  mkdir -p "$BUILD/unit/$name"
  if ((UNIT_COVERAGE)); then
    rm -rf "$BUILD/unit/$name/coverage"
    mkdir -p "$BUILD/unit/$name/coverage"
  fi
  local bench=$BUILD/unit/$name/obj/Vkz_${name}_tb
  local makefiles=()
  ((UNIT_COVERAGE)) && makefiles=(-f Makefile -f "$ROOT/dv/cov/unit.mk")

  # A part of a split bench keeps the binary name of its folder
  [[ $name != "$dir" ]] && bench=$BUILD/unit/$name/obj/Vkz_${dir}_tb
  local status=0
  if make -C "dv/unit/$dir" "${makefiles[@]}" -n BUILD="$BUILD/unit/$name" "${settings[@]}" \
    "$bench" >/dev/null 2>&1; then
    make -C "dv/unit/$dir" "${makefiles[@]}" BUILD="$BUILD/unit/$name" "${settings[@]}" "$bench" \
      >"$log" 2>&1
    status=$?
  fi
  cpu_now
  log_cpu "build unit/$name" "$((SECONDS - start))" "$((CPU_MS - cpu_start))"
  local cpu_built=$CPU_MS
  local built=$SECONDS
  if ((status == 0)); then
    timeout "$UNIT_TIMEOUT" make -C "dv/unit/$dir" "${makefiles[@]}" BUILD="$BUILD/unit/$name" \
      "${settings[@]}" >>"$log" 2>&1
    status=$?
  elif ((status != 124)); then
    status=125
  fi

  # Coverage data of every run of the bench, merged into one file
  if ((UNIT_COVERAGE)); then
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
  cpu_now
  log_cpu "run unit/$name" "$((SECONDS - built))" "$((CPU_MS - cpu_built))"
  record "$BUILD/results/unit_$name" "$verdict" "$((SECONDS - start))" "$reason"
}

# A line of the reduced-cluster list comes as pnr/<name> and runs on its own
# build of tb_top, with results and coverage data of its own names
run_top() {
  local line=$1
  local name=${line%% *}
  local prefix=""
  local bin=$TB_BIN
  if [[ $name == pnr/* ]]; then
    name=${name#pnr/}
    prefix=pnr.
    bin=$PNR_BIN
  fi
  local args=""
  [[ $line == *" "* ]] && args=${line#* }
  local seed=$DEFAULT_SEED

  if [[ $args =~ \+SEED=([0-9]+) ]]; then
    seed=${BASH_REMATCH[1]}
  else
    args="$args +SEED=$seed"
  fi
  local tag=${prefix}${name}_s$seed
  local log=$BUILD/tests/$tag.log

  if killed_mark; then
    echo "SKIP 0" >"$BUILD/results/top_$tag"
    return
  fi

  local verdict=PASS
  local reason=""
  local start=$SECONDS
  [[ -z $prefix && " $CHAIN_TESTS " == *" $name "* ]] && bin=$CHAIN_BIN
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
  cpu_now
  log_cpu "run ${prefix:+pnr/}${tag#"$prefix"}" "$((SECONDS - start))" "$CPU_MS"
  record "$BUILD/results/top_$tag" "$verdict" "$((SECONDS - start))" "$reason"
}

export -f killed_mark record cpu_now log_cpu run_unit run_top

# -----------------------------------------------------------------------------
# Entries
# -----------------------------------------------------------------------------
units=()
top_lines=()
setup_errors=()

# The analyzer bench runs as five entries, one for each number of spare rows,
# because it is the longest to build and run. They go first.
UNIT_PARTS=(bira.rows4 bira.rows3 bira.rows2 bira.rows1 bira.rows0)

for dir in dv/unit/*/; do
  [[ -d $dir ]] || continue
  name=$(basename "$dir")
  if [[ ! -f $dir/Makefile ]]; then
    setup_errors+=("unit/$name has no Makefile")
  elif [[ " ${UNIT_PARTS[*]} " == *" $name."* ]]; then
    units=("${UNIT_PARTS[@]}" "${units[@]}")
  else
    units+=("$name")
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

# The reduced-cluster list is optional, and an empty one builds nothing
if [[ -f $PNR_LIST ]]; then
  while read -r line; do
    [[ -z $line || $line == \#* ]] && continue
    top_lines+=("pnr/$line")
  done <"$PNR_LIST"
fi

# Entries named on the command line (unit/<name>, a top-level test name or
# pnr/<name> for a test of the reduced-cluster list)
if (($# > 0)); then
  selected_units=()
  selected_lines=()
  for entry in "$@"; do
    found=0
    if [[ $entry == unit/* ]]; then
      for name in "${units[@]}"; do
        [[ unit/$name == "$entry" || unit/${name%%.*} == "$entry" ]] &&
          selected_units+=("$name") && found=1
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

# A known issue of the reduced-cluster list is listed as pnr/<name>
declare -A known=()
if [[ -f $KNOWN_LIST ]]; then
  while read -r name reason; do
    [[ -z $name || $name == \#* ]] && continue
    known[$name]=$reason
  done <"$KNOWN_LIST"
fi

rm -rf "$BUILD/results"
mkdir -p "$BUILD/results" "$BUILD/unit" "$BUILD/tests" "$BUILD/tb"
if ((COVERAGE || UNIT_COVERAGE)); then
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
# --x-initial unique lets +verilator+rand+reset+2 start every test from a
# random state, and --x-assign unique gives every X a random value as well.
# The C++ is written as many small files and never grouped, so that a
# mutant, which changes a few functions, recompiles only their files through
# the compiler cache. Grouping would also tie the files to the job count.
# No mutant row rebuilds a coverage build, so its files are four times as
# large. Every file loads the precompiled class header, which takes about a
# second on the default cluster.
# Verilator writes the model and its makefile, and build_tb runs make itself
# (--binary less --build), so that the task files can be moved first.
TB_SPLIT=5000
((COVERAGE)) && TB_SPLIT=20000
TB_FLAGS=(--main --exe --timing --assert -Wno-fatal -Wno-IMPURE --x-assign unique --x-initial unique
  --output-groups 0 --output-split "$TB_SPLIT" --output-split-cfuncs 5000 -CFLAGS "-I$ROOT/sw")
TB_MAKE=(OPT_FAST=-O1 OPT_GLOBAL=-O1)
((COVERAGE)) && TB_FLAGS+=(--coverage-line --coverage-user "$ROOT/dv/cov/kz_cov.vlt")
((COVERAGE && COVERAGE_TOGGLE)) && TB_FLAGS+=(--coverage-toggle)

# The mutant rows on the top-level testbench build the layout cluster with
# exactly these options and with coverage (dv/mutants/run.py), so that their
# builds and the reference run take every file they do not change from the
# cache that this build has filled. The DFG optimizer is left out for them,
# because it numbers its temporaries across the whole model.
PNR_OPTIONS=(+define+KZ_PNR_CLUSTER -fno-dfg)

# Compiler cache, shared with the mutant copies under $BUILD/mutants
if [[ -z ${OBJCACHE+set} ]] && command -v ccache >/dev/null; then
  export OBJCACHE=ccache
fi
export CCACHE_DIR=${CCACHE_DIR:-$BUILD/ccache}
export CCACHE_BASEDIR=${CCACHE_BASEDIR:-$ROOT}
export CCACHE_NOHASHDIR=1

# Files that hold test tasks and nothing else move from the fast list of the
# model to the slow one, which is compiled without optimization. The tasks
# are half of the C++ of the reduced cluster and a third of the default one,
# they spend their time waiting on clock edges, and gcc takes twice as long
# over them at -O1. A file is told by its function definitions, the lines
# that start in the first column and end in a brace.
slow_tasks() {
  local classes=$1
  local dir
  dir=$(dirname "$classes")
  local tasks
  tasks=$(awk '
    function close_file() { if (tasks && !other) print name }
    FNR == 1 { close_file(); name = FILENAME; sub(/^.*\//, "", name); sub(/\.cpp$/, "", name)
               tasks = 0; other = 0 }
    /^[A-Za-z].*\{$/ { if (/::__VnoInFunc_/) tasks = 1; else other = 1 }
    END { close_file() }' $(sed -n '/^VM_CLASSES_FAST/,/^$/s/^  \(.*\) \\$/\1/p' "$classes" |
      sed "s#^#$dir/#; s#\$#.cpp#"))
  echo "slow_tasks: $(wc -w <<<"$tasks") task files compiled as slow code"
  [[ -n $tasks ]] || return 0
  awk -v tasks="$tasks" '
    BEGIN { n = split(tasks, list, "\n"); for (i = 1; i <= n; i++) moved["  " list[i] " \\"] = 1 }
    /^VM_CLASSES_FAST/ { fast = 1 }
    /^VM_CLASSES_SLOW/ { fast = 0; print; for (i = 1; i <= n; i++) print "  " list[i] " \\"; next }
    /^$/ { fast = 0 }
    fast && ($0 in moved) { next }
    { print }' "$classes" >"$classes.new" && mv "$classes.new" "$classes"
}

# The body is a subshell, so that its CPU seconds leave out the unit and
# chain jobs, which the main shell reaps in the background while tb_top builds.
build_tb() (
  local filelist=$1
  local top=$2
  local dir=$3
  local jobs=$4
  local label=$5
  local start=$SECONDS
  cpu_now
  local cpu_start=$CPU_MS
  mkdir -p "$dir"
  local options=()
  [[ $top == tb_top ]] && options=("${TB_OPTIONS[@]}")
  [[ $label == tb_top_pnr ]] && options+=("${PNR_OPTIONS[@]}")
  verilator "${TB_FLAGS[@]}" "${options[@]}" -j "$jobs" -f "$filelist" --top-module "$top" \
    -Mdir "$dir" -o "V$top" >"$dir/build.log" 2>&1 &&
    slow_tasks "$dir/V${top}_classes.mk" >>"$dir/build.log" 2>&1 &&
    make -C "$dir" -f "V$top.mk" -j "$jobs" "${TB_MAKE[@]}" "V$top" >>"$dir/build.log" 2>&1
  local status=$?
  cpu_now
  log_cpu "build $label" "$((SECONDS - start))" "$((CPU_MS - cpu_start))"
  echo "build: $label in $((SECONDS - start)) s, $(((CPU_MS - cpu_start) / 1000)) s CPU," \
    "exit $status"
  return $status
)

# Long tests first in a regression, short tests first in a mutant run, which
# wants its first kill soon. The list is ordered by the CPU seconds of each
# test in make test.
LONG_TESTS="diag_2000_fails tm_raw_16 cmd_abort_planning diag_status_during march_backgrounds
  tm_cminus_16 session_budget fuse_tester_flow march_raw_all march_session_16
  march_session_gap tm_bytemask_16 bira_spare_dead bira_accumulate march_transparency
  extest_intest_ring bira_fail_every_read march_fault_disturb extest_wrstn_stopped
  cov_sessions bira_reset_mid diag_grant_near_full march_refused apb_firmware_flow
  bira_main_spare_main apb_soft_repair march_cminus_all march_ucode
  diag_status_once_after apb_release_wrong_port diag_disjoint_16 cov_verdicts
  march_fault_stuck march_byte_all extest_mid_run bira_dead_line diag_tester_polls_busy
  diag_gonogo_65k bira_spare_stuck"

run_lines() {
  local jobs=$1
  shift
  local long_order=()
  local short_order=()
  local long
  local line
  local name
  for long in $LONG_TESTS; do
    for line in "$@"; do
      name=${line%% *}
      [[ ${name#pnr/} == "$long" ]] && long_order+=("$line")
    done
  done
  for line in "$@"; do
    name=${line%% *}
    [[ " $(echo $LONG_TESTS) " == *" ${name#pnr/} "* ]] || short_order+=("$line")
  done
  if [[ $FIRST_FAIL == 1 ]]; then
    printf '%s\n' "${short_order[@]}" "${long_order[@]}"
  else
    printf '%s\n' "${long_order[@]}" "${short_order[@]}"
  fi | xargs -d '\n' -P "$jobs" -I{} bash -c 'run_top "$1"' _ {}
}

# A testbench that does not build leaves a mark under its label (tb_top,
# tb_top_pnr or tb_chain), and its tests are reported as not built
build_and_run() {
  local filelist=$1
  local top=$2
  local dir=$3
  local label=$4
  local build_jobs=$5
  local test_jobs=$6
  shift 6
  if [[ ! -f $filelist ]]; then
    echo "$filelist is missing" >"$BUILD/results/unbuilt_$label"
  elif ! build_tb "$filelist" "$top" "$dir" "$build_jobs" "$label"; then
    echo "$label did not build, see $dir/build.log" >"$BUILD/results/unbuilt_$label"
  else
    run_lines "$test_jobs" "$@"
  fi
}

main_lines=()
chain_lines=()
pnr_lines=()
for line in "${top_lines[@]}"; do
  if [[ $line == pnr/* ]]; then
    pnr_lines+=("$line")
  elif [[ " $CHAIN_TESTS " == *" ${line%% *} "* ]]; then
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
  build_and_run "$CHAIN_FILELIST" tb_chain "$BUILD/tb_chain" tb_chain "$CHAIN_JOBS" "$CHAIN_JOBS" \
    "${chain_lines[@]}" &
  chain_pid=$!
fi

if ((${#main_lines[@]} > 0)); then
  build_and_run "$TB_FILELIST" tb_top "$BUILD/tb" tb_top "$TB_JOBS" "$JOBS" "${main_lines[@]}"
fi

# The reduced cluster builds after the main tests, so that the jobs stay
# within JOBS
if ((${#pnr_lines[@]} > 0)); then
  build_and_run "$TB_FILELIST" tb_top "$BUILD/tb_pnr" tb_top_pnr "$TB_JOBS" "$JOBS" \
    "${pnr_lines[@]}"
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

for top in tb_top tb_top_pnr tb_chain; do
  if [[ -f $BUILD/results/unbuilt_$top ]]; then
    printf '  %-6s %s\n' FAIL "$(cat "$BUILD/results/unbuilt_$top")"
  fi
done

for line in "${top_lines[@]}"; do
  name=${line%% *}
  seed=$DEFAULT_SEED
  [[ $line =~ \+SEED=([0-9]+) ]] && seed=${BASH_REMATCH[1]}
  top=tb_top
  tag=${name}_s$seed
  [[ " $CHAIN_TESTS " == *" $name "* ]] && top=tb_chain
  if [[ $name == pnr/* ]]; then
    top=tb_top_pnr
    tag=pnr.${name#pnr/}_s$seed
  fi
  if [[ -f $BUILD/results/unbuilt_$top ]]; then
    report "$name" "BUILD 0 $top not built" "$name +SEED=$seed"
  else
    report "$name" "$(cat "$BUILD/results/top_$tag" 2>/dev/null || echo 'FAIL 0 no result')" \
      "$name +SEED=$seed"
  fi
done

summary="test: $passed passed, $failed failed"
((known_failed > 0)) && summary="$summary, $known_failed known"
((skipped > 0)) && summary="$summary, $skipped skipped"
echo "$summary"
if [[ -f $BUILD/results/cpu.tsv ]]; then
  awk -F '\t' '{ cpu[$1 ~ /^build/ ? "builds" : "runs"] += $3 }
    END { printf "test: %d s CPU in builds, %d s CPU in runs\n", cpu["builds"], cpu["runs"] }' \
    "$BUILD/results/cpu.tsv"
fi

# A mutant run must tell a failing test (1) from a build error (2) and from
# a wall-clock time-out (3), because only the first is a kill
if ((failed > timed_out + unbuilt)); then
  exit 1
elif ((unbuilt > 0)); then
  exit 2
elif ((timed_out > 0)); then
  exit 3
fi
