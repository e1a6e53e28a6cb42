#!/usr/bin/env bash
# Runs each mutant of the table against its catching test in a scratch copy of rtl/.
# Usage: run.sh [-o OUT] [-t TABLE] [-u] [UNIT ...]   (-u writes the outcome into the status column)
# MUTANT_JOBS mutants (4 by default) are built and run at a time.
set -euo pipefail

out=build/mutants
table=dv/mutants/mutants.tsv
update=0
while getopts "o:t:u" option; do
  case $option in
    o) out=$OPTARG ;;
    t) table=$OPTARG ;;
    u) update=1 ;;
    *) exit 2 ;;
  esac
done
shift $((OPTIND - 1))
units=" $* "
root=$(pwd)
mkdir -p "$out"
out=$(cd "$out" && pwd)
export TEST_TIMEOUT=${TEST_TIMEOUT:-600}
mutant_jobs=${MUTANT_JOBS:-4}

# Every mutant rebuilds a whole testbench. ccache reuses a compiled file only
# while the members of the root class stay the same, because every model file
# includes its header, so most top-level mutants compile in full. The builds
# skip C++ optimization, which halves a top-level build and takes a unit
# testbench from minutes to about one, while the catching tests still run in
# seconds. The clean run uses the same build, so a test that fails only there
# is never counted as a kill.
build_args="-CFLAGS -O0"
if command -v ccache >/dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$root/build/ccache}
  export CCACHE_BASEDIR=$root
  export CCACHE_NOHASHDIR=1
fi

# ROWS OF THE SELECTED UNITS
rows=$out/rows.tsv
awk -F'\t' -v units="$units" '
  /^#/ || NF == 0 { next }
  !header++ { next }
  units ~ /^ *$/ || index(units, " " $2 " ") { print }
' "$table" >"$rows"
if [[ ! -s $rows ]]; then
  echo "no mutants for units:${units% }"
  echo "0 passed, 1 failed"
  exit 1
fi

# CLEAN RUN OF EVERY CATCHING TEST
# A test that already fails on the unchanged RTL would kill every mutant, so
# its mutants are reported instead.
mapfile -t tests < <(cut -f8 "$rows" | grep -v '^-\?$' | sort -u)
declare -A clean=()
if [[ ${#tests[@]} -gt 0 ]]; then
  scripts/run_tests.sh -a "$build_args" -o "$out/clean" "${tests[@]}" >/dev/null || true
  while IFS=$'\t' read -r status id _; do
    clean[$id]=$status
  done <"$out/clean/results.tsv"
fi

# MUTANTS
# A mutant keeps its logs only, because 66 testbench builds would otherwise
# fill tens of gigabytes.
outcome=$out/outcome.tsv
rm -rf "$out/outcome"
mkdir -p "$out/outcome"
run_mutant() {
  local row=$1 id file line old new test status scratch result entry
  readarray -d $'\t' -t field < <(printf '%s' "$row")
  id=${field[0]} file=${field[3]} line=${field[4]} old=${field[5]} new=${field[6]}
  test=${field[7]} status=${field[8]}
  scratch=$out/$id
  if [[ $status == equivalent* ]]; then
    mkdir -p "$scratch"
    if "$root/dv/mutants/eqy/prove.sh" "$id" "$out/eqy" >"$scratch/eqy.log" 2>&1; then
      result=equivalent
    else
      result="not proved equivalent"
    fi
    rm -rf "${out:?}/eqy/$id/$id"
  elif [[ $status == waived* ]]; then
    result=waived
  elif [[ -z $test || $test == - ]]; then
    result="no catching test"
  elif [[ $clean_status != *" $test=PASS "* ]]; then
    result="test fails without the mutant"
  else
    rm -rf "$scratch"
    mkdir -p "$scratch/tree"
    for entry in "$root"/*; do
      [[ $(basename "$entry") == @(rtl|build) ]] || ln -s "$entry" "$scratch/tree/"
    done
    cp -rL "$root/rtl" "$scratch/tree/rtl"
    if ! OLD=$old NEW=$new LINE=$line perl -i -ne '
        if ($. == $ENV{LINE}) {
          my $at = index($_, $ENV{OLD});
          my $count = () = /\Q$ENV{OLD}\E/g;
          if ($count != 1) { $failed = 1 } else { substr($_, $at, length $ENV{OLD}) = $ENV{NEW} }
        }
        print;
        END { exit($failed ? 1 : 0) }' "$scratch/tree/$file"; then
      result="line gone"
    else
      JOBS=$mutant_cores "$root/scripts/run_tests.sh" -a "$build_args" -r "$scratch/tree" -o "$scratch/test" "$test" \
        >"$scratch/run.log" 2>&1 || true
      case $(awk -F'\t' -v id="$test" '$2 == id { print $1 }' "$scratch/test/results.tsv") in
        FAIL) result=killed ;;
        PASS) result=survived ;;
        TIMEOUT) result=timeout ;;
        BUILD-ERROR) result="build error" ;;
        *) result="not run" ;;
      esac
      rm -rf "$scratch/tree" "$scratch"/test/*/obj
    fi
  fi
  printf '%s\t%s\n' "$id" "$result" >"$out/outcome/$id"
  printf '%-6s %-14s %-40s %s\n' "$id" "${field[1]}" "$test" "$result"
}
clean_status=" "
for test in "${!clean[@]}"; do
  clean_status+="$test=${clean[$test]} "
done
export root out clean_status build_args
export MUTANT_TABLE=$table
export mutant_cores=$(nproc)
export -f run_mutant
xargs -r -d '\n' -P "$mutant_jobs" -n 1 bash -c 'run_mutant "$1"' _ <"$rows" || true
: >"$outcome"
while IFS=$'\t' read -r id _; do
  if [[ -f $out/outcome/$id ]]; then
    cat "$out/outcome/$id" >>"$outcome"
  else
    printf '%s\t%s\n' "$id" "not run" >>"$outcome"
  fi
done <"$rows"

# SUMMARY
if [[ $update -eq 1 ]]; then
  awk -F'\t' -v OFS='\t' 'NR == FNR { result[$1] = $2; next }
    !/^#/ && ($1 in result) && result[$1] !~ /^(waived|equivalent)$/ { $9 = result[$1] } { print }' \
    "$outcome" "$table" >"$out/table.tsv"
  cp "$out/table.tsv" "$table"
fi
grep -q $'\tline gone$\|\tbuild error$' "$outcome" &&
  echo "rows marked line gone or build error leave the table"
# An equivalent mutant (proved by its dv/mutants/eqy proof) and a waived one
# are neither passed nor failed
waived=$(grep -c $'\twaived$' "$outcome" || true)
equivalent=$(grep -c $'\tequivalent$' "$outcome" || true)
[[ $waived -eq 0 ]] || echo "$waived waived"
[[ $equivalent -eq 0 ]] || echo "$equivalent proved equivalent"
passed=$(grep -c $'\tkilled$' "$outcome" || true)
failed=$(($(wc -l <"$outcome") - passed - waived - equivalent))
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
