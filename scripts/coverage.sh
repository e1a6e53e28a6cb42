#!/usr/bin/env bash
# Merges the coverage data of every test and checks it against the goals and the test plan.
# Usage: coverage.sh [-o OUT] [-d RUN]
# Without -d, every test is built with coverage counters and run into OUT/run.
# With -d, the data of an earlier "run_tests.sh -c -o RUN" of every test is used.
set -euo pipefail

out=build/coverage
run=""
while getopts "o:d:" option; do
  case $option in
    o) out=$OPTARG ;;
    d) run=$OPTARG ;;
    *) exit 2 ;;
  esac
done

mkdir -p "$out"
out=$(cd "$out" && pwd)
rm -f "$out/merged.dat" "$out/summary.txt" "$out/uncovered.txt"

# RUN
# A failing test still leaves the other tests' data, so the report runs anyway
# and counts the failure. The wall-clock limit is wide, because the counters
# slow the longest tests to many minutes and every testbench has its own cycle
# watchdog.
if [[ -z $run ]]; then
  run=$out/run
  export TEST_TIMEOUT=${TEST_TIMEOUT:-1800}
  scripts/run_tests.sh -c -o "$run" | tail -n 5 || true
fi
if [[ ! -s $run/results.tsv || ! -s $run/tests.tsv ]]; then
  echo "FAILED: no test results in $run"
  exit 1
fi

# The run must hold every listed test, not a selection
listed=$(sed 's/#.*//' dv/unit/*/tests.list dv/formal/*/tests.list dv/tests/top.list dv/tests/otl.list dv/tests/otl_narrow.list dv/tests/system.list | awk 'NF' | wc -l)
if [[ $(wc -l <"$run/tests.tsv") -ne $listed ]]; then
  echo "FAILED: $run ran $(wc -l <"$run/tests.tsv") tests, the lists hold $listed"
  exit 1
fi

# MERGE AND REPORT
# Only passing tests are merged. Their data files must all be there, and a
# merge error fails the target.
data=()
while IFS=$'\t' read -r status id _; do
  [[ $status == PASS ]] && data+=("$run/data/${id//\//.}.dat")
done <"$run/results.tsv"
if [[ ${#data[@]} -eq 0 ]]; then
  echo "FAILED: no test of $run passed"
  exit 1
fi
missing=0
for file in "${data[@]}"; do
  [[ -s $file ]] || { echo "FAILED: coverage data $file is missing"; missing=1; }
done
[[ $missing == 0 ]] || exit 1
verilator_coverage --write "$out/merged.dat" "${data[@]}" >"$out/merge.log" 2>&1 || {
  cat "$out/merge.log"
  echo "FAILED: verilator_coverage could not merge the data"
  exit 1
}
python3 dv/coverage/report.py --data "$out/merged.dat" --inputs "${data[@]}" \
  --results "$run/results.tsv" --tests "$run/tests.tsv" \
  --known-failures dv/tests/known_failures.txt --exclusions dv/coverage/exclusions.tsv \
  --cover-points dv/coverage/cover_points.txt --uncovered "$out/uncovered.txt" |
  tee "$out/summary.txt"
