#!/usr/bin/env bash
# Builds the unit and top-level testbenches and runs their tests in parallel.
# Usage: run_tests.sh [-r ROOT] [-o OUT] [-c] [-a ARGS] [TEST_ID ...]
# -c builds with coverage counters and writes each test's data to OUT/data.
# -a adds Verilator arguments to every build.
# A test id is <unit>/<name><plusargs> or top/<build>/<name><plusargs>.
set -euo pipefail

root=.
out=build/test
coverage=0
build_args=""
while getopts "r:o:ca:" option; do
  case $option in
    r) root=$OPTARG ;;
    o) out=$OPTARG ;;
    c) coverage=1 ;;
    a) build_args=$OPTARG ;;
    *) exit 2 ;;
  esac
done
shift $((OPTIND - 1))

mkdir -p "$out"
out=$(cd "$out" && pwd)
cd "$root"
export out coverage build_args
export JOBS=${JOBS:-$(nproc)}
export TEST_TIMEOUT=${TEST_TIMEOUT:-600}
known_list=dv/tests/known_failures.txt

rm -rf "$out/results" "$out/logs" "$out/data"
mkdir -p "$out/results" "$out/logs" "$out/data"
benches=$out/benches.tsv
tests=$out/tests.tsv
: >"$benches"
: >"$tests"

# Missing inputs are recorded as failures, never skipped
fail_setup() {
  local id=$1 reason=$2
  printf 'ERROR\t%s\t0\t%s\n' "$id" "$reason" >"$out/results/${id//\//.}"
}

# Test list line: <name> [+plusarg ...], seed taken from +seed=N. The id is
# the name followed by the plusargs, because a name may appear on several lines.
add_tests() {
  local bench=$1 prefix=$2 list=$3 line name seed args id count=0
  while IFS= read -r line || [[ -n $line ]]; do
    line=${line%%#*}
    read -r -a words <<<"$line"
    [[ ${#words[@]} -eq 0 ]] && continue
    name=${words[0]}
    seed=1
    args=""
    for word in "${words[@]:1}"; do
      if [[ $word == +seed=* ]]; then
        seed=${word#+seed=}
      else
        args+=" $word"
      fi
    done
    id=$prefix$(printf '%s' "${words[@]}")
    if cut -f2 "$tests" | grep -qxF "$id"; then
      fail_setup "$id#2" "listed twice in $list"
      continue
    fi
    printf '%s\t%s\t%s\t%s\t%s\n' "$bench" "$id" "$name" "$seed" "${args# }" >>"$tests"
    count=$((count + 1))
  done <"$list"
  [[ $count -gt 0 ]] || fail_setup "${prefix%/}" "empty test list $list"
}

# UNIT TESTBENCHES AND FORMAL HARNESSES
# A formal harness also runs its properties in Verilator, as formal_<name>.
for dir in dv/unit/*/ dv/formal/*/; do
  [[ -d $dir ]] || continue
  unit=$(basename "$dir")
  [[ $dir == dv/formal/* ]] && unit=formal_$unit
  if [[ ! -f $dir/tb.f || ! -f $dir/tests.list ]]; then
    fail_setup "$unit" "missing tb.f or tests.list in $dir"
    continue
  fi
  printf '%s\t%s\t%s\t%s\n' "$unit" "${dir}tb.f" "tb_$unit" "" >>"$benches"
  add_tests "$unit" "$unit/" "${dir}tests.list"
done

# TOP-LEVEL TESTBENCH
top_list=dv/tests/top.list
if [[ ! -f dv/tb/tb.f || ! -f $top_list ]]; then
  fail_setup top "missing dv/tb/tb.f or $top_list"
else
  declare -A build_define=(
    [default]=BDO_CFG_DEFAULT
    [smpm_tcm]=BDO_CFG_SMPM_TCM
    [smpm]=BDO_CFG_SMPM
  )
  for build in "${!build_define[@]}"; do
    filtered=$out/top_$build.list
    awk -v build="$build" '{ sub(/#.*/, "") } $2 == build { $2 = ""; print }' "$top_list" >"$filtered"
    if [[ -s $filtered ]]; then
      printf '%s\t%s\t%s\t%s\n' "top_$build" dv/tb/tb.f tb_top "+define+BDO_BUILD=${build_define[$build]}" >>"$benches"
      add_tests "top_$build" "top/$build/" "$filtered"
    fi
  done
  unknown=$(awk '{ sub(/#.*/, "") } NF > 0 && $2 !~ /^(default|smpm_tcm|smpm)$/' "$top_list")
  [[ -z $unknown ]] || fail_setup top "unknown build in $top_list: ${unknown%%$'\n'*}"
  [[ -n $(awk '{ sub(/#.*/, "") } NF > 0' "$top_list") ]] || fail_setup top "empty test list $top_list"
fi

# OTL4.4 AND SYSTEM TESTBENCHES
# Each bench is one build of the testbench in dv/<testbench>/tb, with its list
# in dv/tests/<bench>.list. otl_narrow is tb_otl with 8-bit error counters, which
# its tests can drive to all ones.
declare -A bench_testbench=([otl]=otl [otl_narrow]=otl [system]=system)
declare -A bench_defines=([otl]="" [otl_narrow]="+define+BDO_OTL_TB_COUNT_BITS=8" [system]="")
for bench in otl otl_narrow system; do
  testbench=${bench_testbench[$bench]}
  list=dv/tests/$bench.list
  if [[ ! -f dv/$testbench/tb/tb.f || ! -f $list ]]; then
    fail_setup "$bench" "missing dv/$testbench/tb/tb.f or $list"
    continue
  fi
  printf '%s\t%s\t%s\t%s\n' "$bench" "dv/$testbench/tb/tb.f" "tb_$testbench" \
    "${bench_defines[$bench]}" >>"$benches"
  add_tests "$bench" "$bench/" "$list"
done

# SELECTION
if [[ $# -gt 0 ]]; then
  selected=$out/selected.tsv
  : >"$selected"
  for id in "$@"; do
    if ! awk -F'\t' -v id="$id" '$2 == id { print; found = 1 } END { exit !found }' "$tests" >>"$selected"; then
      fail_setup "$id" "no such test"
    fi
  done
  mv "$selected" "$tests"
  for result in "$out"/results/*; do
    [[ -f $result ]] || continue
    id=$(cut -f2 "$result")
    [[ " $* " == *" $id "* ]] || rm "$result"
  done
fi

# BUILD AND RUN
# One pool of JOBS slots takes the builds first and then the tests, longest
# first by the times in scripts/test_seconds.tsv (a test missing there goes
# first). A test waits for its own testbench only, so the long top-level tests
# start while the unit testbenches still compile.
build_bench() {
  local bench tbf top defines cores
  IFS=$'\t' read -r bench tbf top defines <<<"$1"
  [[ $coverage == 1 ]] && defines+=" --coverage-line --coverage-user --coverage-per-instance"
  cores=$(((JOBS + 3) / 4))
  mkdir -p "$out/$bench"
  # shellcheck disable=SC2086
  if verilator --binary --timing --assert -Wno-fatal --x-assign unique --x-initial unique \
    -j "$cores" $defines $build_args -f "$tbf" --top-module "$top" -Mdir "$out/$bench/obj" \
    >"$out/$bench/build.log" 2>&1; then
    ln -s "obj/V$top" "$out/$bench/sim"
  else
    printf 'BUILD ERROR  %s (see %s)\n' "$bench" "$out/$bench/build.log"
  fi
}

run_test() {
  local bench id name seed args start status seconds rc=0 log
  IFS=$'\t' read -r bench id name seed args <<<"$1"
  [[ $coverage == 1 ]] && args+=" +verilator+coverage+file+$out/data/${id//\//.}.dat"
  log=$out/logs/${id//\//.}.log
  until [[ -e $out/$bench/built ]]; do
    sleep 1
  done
  start=$EPOCHREALTIME
  if [[ ! -x $out/$bench/sim ]]; then
    status=BUILD-ERROR
    echo "testbench $bench did not build" >"$log"
  else
    # shellcheck disable=SC2086
    timeout "$TEST_TIMEOUT" "$out/$bench/sim" \
      +test="$name" +seed="$seed" +verilator+rand+reset+2 +verilator+seed+"$seed" $args \
      >"$log" 2>&1 || rc=$?
    if [[ $rc -eq 0 ]] && grep -Eq "(^|[[:space:]])TEST PASSED: ${name}[[:space:]]*$" "$log"; then
      status=PASS
    elif [[ $rc -eq 124 ]]; then
      status=TIMEOUT
    else
      status=FAIL
    fi
  fi
  seconds=$(awk -v a="$start" -v b="$EPOCHREALTIME" 'BEGIN { printf "%.1f", b - a }')
  printf '%s\t%s\t%s\t%s\n' "$status" "$id" "$seconds" "$log" >"$out/results/${id//\//.}"
}

# The marker is written whatever the build did, so no test waits forever
run_job() {
  local kind=${1%%$'\t'*} line=${1#*$'\t'}
  if [[ $kind == build ]]; then
    build_bench "$line"
    touch "$out/${line%%$'\t'*}/built"
  else
    run_test "$line"
  fi
}
export -f build_bench run_test run_job

# Only testbenches with a selected test are built, the one with the most test time first
recorded=scripts/test_seconds.tsv
[[ -f $recorded ]] || recorded=/dev/null
rm -f "$out"/*/built "$out"/*/sim
awk -F'\t' -v OFS='\t' '
  FILENAME == ARGV[1] { seconds[$1] = $2; next }
  FILENAME == ARGV[2] {
    time = ($2 in seconds) ? seconds[$2] : 1e9
    total[$1] += time
    print 1, time, "test", $0
    next
  }
  $1 in total { print 0, total[$1], "build", $0 }
' "$recorded" "$tests" "$benches" | sort -t $'\t' -s -k1,1n -k2,2gr | cut -f3- >"$out/jobs.tsv"
xargs -r -d '\n' -P "$JOBS" -n 1 bash -c 'run_job "$1"' _ <"$out/jobs.tsv" || true

# SUMMARY
declare -A known=()
if [[ -f $known_list ]]; then
  while read -r id; do
    [[ -n $id ]] && known[$id]=1
  done < <(sed 's/#.*//' "$known_list")
fi
passed=0
failed=0
known_failed=0
: >"$out/results.tsv"
for result in "$out"/results/*; do
  [[ -f $result ]] || continue
  IFS=$'\t' read -r status id seconds detail <"$result"
  printf '%s\t%s\t%s\n' "$status" "$id" "$seconds" >>"$out/results.tsv"
  if [[ $status == PASS ]]; then
    passed=$((passed + 1))
    note=""
    [[ -n ${known[$id]:-} ]] && note=" (listed as a known failure, now passes)"
    printf 'PASS  %s %ss%s\n' "$id" "$seconds" "$note"
  elif [[ -n ${known[$id]:-} ]]; then
    known_failed=$((known_failed + 1))
    printf 'FAIL  %s %ss (known failure) %s\n' "$id" "$seconds" "$detail"
  else
    failed=$((failed + 1))
    printf '%s  %s %ss %s\n' "$status" "$id" "$seconds" "$detail"
  fi
done
if [[ $known_failed -gt 0 ]]; then
  echo "$known_failed known failures (listed in $known_list)"
fi
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
