#!/usr/bin/env bash
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table=$here/mutants.tsv
units_file=$here/ci_units.txt
waivers=$here/waivers.tsv
equivalent=$here/equivalent.tsv
out=${MUTANT_BUILD:-$root/${BUILD:-build}/mutants}
limit=${MUTANT_TIMEOUT:-900}
build_limit=${MUTANT_BUILD_TIMEOUT:-3600}
jobs=${JOBS:-$(nproc)}
build_jobs=${MUTANT_BUILD_JOBS:-2}
seed=${SEED:-11}
base=$out/base
export MUTANT_BUILD=$out

# One object cache for the test build, the baseline and every mutant copy,
# so that a mutant recompiles only the C++ that its line changes
export CCACHE_DIR=${CCACHE_DIR:-$root/${BUILD:-build}/ccache}
unset MAKEFLAGS MFLAGS MAKELEVEL BUILD VERILATOR

# Paths inside a copy, as dv/tests.mk and dv/aligner/aligner.mk name them
# with BUILD=build
HARNESS=build/tk_harness
RUNS=build/harness/runs
ALIGNER=build/aligner/Vtb_aligner
UOP_CACHE=build/uop_cache/32x8/Vtb_uop_cache

# Check lines: a harness or model mismatch (including the cycle watchdog) and
# an RTL or Verilator assertion
HARNESS_CHECK='^FAIL [^ ]+ cycle [0-9]+ commit [0-9]+: '
ALIGNER_CHECK='^FAIL [^ ]+ cycle [0-9]+: '
ASSERTION='%Error: .*Assertion failed in '

field() {
  awk -F'\t' -v id="$1" -v column="$2" '$1 == id { print $column }' "$table"
}

# Every test column names one test: a top-level run of dv/tests.mk
# (kernel-crc32, test-fence_i), one aligner test (aligner:NAME) or one test
# of the micro-op cache testbench at its shipped size (uop_cache:NAME).
kind() {
  case $1 in
    aligner:?*) echo aligner ;;
    uop_cache:?*) echo uop_cache ;;
    test-top | test-aligner | test-uop-cache | test | '') echo suite ;;
    *) echo top ;;
  esac
}

# Testbench that a row's test, or suite, runs on
bench() {
  case $1 in
    aligner:* | test-aligner) echo aligner ;;
    uop_cache:* | test-uop-cache) echo uop_cache ;;
    *) echo top ;;
  esac
}

copy_tree() {
  rm -rf "$2"
  mkdir -p "$2"
  tar -C "$1" --exclude=./build --exclude=./.git -cf - . | tar -C "$2" -xf -
}

# A mutant's copy starts from the baseline copy, with the programs and commit
# logs that the baseline built, since neither depends on the RTL.
copy_base() {
  copy_tree "$base" "$1"
  mkdir -p "$1/build/harness"
  [[ ! -d $base/build/sw ]] || cp -a "$base/build/sw" "$1/build/"
  [[ ! -d $base/build/harness/cases ]] || cp -a "$base/build/harness/cases" "$1/build/harness/"
}

# Finding a row's line again
source "$here/place.sh"

apply() {
  NEW="$3" awk -v at="$2" 'FNR == at { match($0, /^[ ]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"] } { print }' \
    "$1" >"$1.mutant"
  mv "$1.mutant" "$1"
}

# OUTCOMES
# Each prints a status and the line that decided it. Only a check line is a
# kill; an exit code alone says nothing about why the test stopped.
judge_top() {
  local log=$1 code=$2 line
  if [[ $code == 0 ]]; then
    echo "survived	passed"
  elif line=$(grep -m1 -E "$HARNESS_CHECK" "$log"); then
    echo "killed	$line"
  elif line=$(grep -m1 -E "$ASSERTION" "$log"); then
    echo "killed	$line"
  elif [[ $code == 124 ]]; then
    echo "timeout	the run's own time limit"
  else
    echo "error	exit $code: $(grep -v '^FAIL .* with no result$' "$log" | tail -1)"
  fi
}

# The aligner testbench has no option to run one test, so it runs whole and
# the row is judged by its own test. An assertion stops the testbench, and
# is charged to the test that was running, which is the first one of the
# baseline's order without a result line.
judge_aligner() {
  local log=$1 code=$2 name=$3 line running
  if line=$(grep -m1 -E "^$name +(pass|FAIL)( |$)" "$log"); then
    if [[ $line =~ ^$name\ +pass ]]; then
      echo "survived	passed"
    else
      echo "killed	$(grep -m1 -E "^FAIL $name[ :]" "$log" || echo "$line")"
    fi
    return
  fi
  running=$(awk 'NR == FNR { seen[$1] = 1; next } !seen[$1] { print $1; exit }' "$log" "$base/aligner.order")
  if [[ $code == 124 ]]; then
    echo "timeout	no result after $limit s"
  elif [[ $running != "$name" ]]; then
    echo "error	the testbench stopped in $running, before $name ran"
  elif line=$(grep -m1 -E "$ASSERTION" "$log"); then
    echo "killed	$line"
  else
    echo "error	exit $code: $(tail -1 "$log")"
  fi
}

# The micro-op cache testbench runs the tests whose names hold NAME, and the
# row is judged by the result line of NAME itself. A result of FAIL with no
# check line of its own is an error, such as the testbench's cycle limit.
judge_uop_cache() {
  local log=$1 code=$2 name=$3 line
  if line=$(grep -m1 -E "^$name +(pass|FAIL)( |$)" "$log"); then
    if [[ $line =~ ^$name\ +pass ]]; then
      echo "survived	passed"
    elif line=$(grep -m1 -E "^FAIL $name cycle [0-9]+: " "$log"); then
      echo "killed	$line"
    else
      echo "error	$name failed with no check line"
    fi
  elif line=$(grep -m1 -E "$ASSERTION" "$log"); then
    echo "killed	$line"
  elif [[ $code == 124 ]]; then
    echo "timeout	no result after $limit s"
  else
    echo "error	exit $code: $(tail -1 "$log")"
  fi
}

# Runs one test in a copy whose build is done, and judges it
run_test() {
  local dir=$1 test=$2 log code=0
  case $(kind "$test") in
    top)
      rm -f "$dir/$RUNS/$test.status"
      timeout "$limit" make -C "$dir" --no-print-directory "$RUNS/$test.status" SEED="$seed" JOBS=1 \
        >"$dir/run.log" 2>&1 || code=$?
      if [[ ! -f $dir/$RUNS/$test.status ]]; then
        ((code == 124)) && echo "timeout	no result after $limit s" ||
          echo "error	make gave no status: $(tail -1 "$dir/run.log")"
        return
      fi
      judge_top "$dir/$RUNS/$test.log" "$(cat "$dir/$RUNS/$test.status")"
      ;;
    aligner)
      log=$dir/build/aligner/run.log
      timeout "$limit" "$dir/$ALIGNER" --seed "$seed" >"$log" 2>&1 || code=$?
      judge_aligner "$log" "$code" "${test#aligner:}"
      ;;
    uop_cache)
      log=$dir/build/uop_cache/run.log
      timeout "$limit" "$dir/$UOP_CACHE" --seed "$seed" --only "${test#uop_cache:}" >"$log" 2>&1 || code=$?
      judge_uop_cache "$log" "$code" "${test#uop_cache:}"
      ;;
    *)
      echo "error	$test names a suite, not one test"
      ;;
  esac
}

# What a test needs built in copy $2: the aligner testbench, or the
# prerequisites of the run's status file as make lists them (the harness,
# its program and commit log)
build_target() {
  case $(kind "$1"),$(bench "$1") in
    top,*)
      { make -C "$2" --no-print-directory -pq "$RUNS/$1.status" 2>/dev/null || true; } |
        awk -v rule="$RUNS/$1.status:" '$1 == rule { $1 = ""; print; exit }'
      ;;
    *,top) echo "$HARNESS" ;;
    *,aligner) echo "$ALIGNER" ;;
    *,uop_cache) echo "$UOP_CACHE" ;;
  esac
}

# ONE MUTANT
# Prepares the copy, applies the row and builds it. A build that fails is
# recorded as nobuild, never as a kill.
prepare() {
  local id=$1 dir=$2 file line old new test at target code=0
  file=$(field "$id" 3)
  line=$(field "$id" 4)
  old=$(field "$id" 6)
  new=$(field "$id" 7)
  test=$(field "$id" 8)
  copy_base "$dir"
  at=$(locate "$dir/$file" "$old" "$line" $(drawn_place "$id" "$file" "$line" "$old"))
  echo "$at" >"$dir.line"
  if ((at == 0)); then
    echo "gone	the drawn line is not in $file"
    return 1
  fi
  apply "$dir/$file" "$at" "$new"
  target=$(build_target "$test" "$dir")
  [[ -n $target ]] || { echo "error	make has no rule for $test"; return 1; }
  timeout "$build_limit" make -C "$dir" --no-print-directory $target JOBS="$build_jobs" >"$dir/build.log" 2>&1 || code=$?
  if ((code == 124)); then
    echo "timeout	the build took more than $build_limit s"
    return 1
  elif ((code)); then
    echo "nobuild	$(grep -m1 -E '%Error|error:' "$dir/build.log" || tail -1 "$dir/build.log")"
    return 1
  fi
}

if [[ ${1:-} == --one ]]; then
  id=$2
  dir=$out/$id
  if ! verdict=$(prepare "$id" "$dir"); then
    :
  else
    verdict=$(run_test "$dir" "$(field "$id" 8)")
  fi
  printf '%s\n' "$verdict" >"$dir.status"

  # A judged copy keeps its logs but not its objects, which take about
  # 350 MB a row
  [[ ! -d $dir/build ]] ||
    find "$dir/build" -type f \( -name '*.o' -o -name '*.a' -o -name '*.gch' -o -name '*.cpp' \) -delete
  printf '%s\t%s\t%s:%s\t%s\t%s\t%s\n' "$id" "$(field "$id" 2)" "$(field "$id" 3)" "$(cat "$dir.line")" \
    "$(field "$id" 8)" "${verdict%%	*}" "${verdict#*	}"
  exit 0
fi

# SURVEY
# Runs every top-level run, or the whole aligner testbench, on one mutant and
# lists the tests that kill it. Used to name a row's test, never to count it.
if [[ ${1:-} == --survey-one ]]; then
  id=$2
  dir=$out/survey/$id
  test=$(field "$id" 8)
  mkdir -p "$out/survey"
  if ! verdict=$(prepare "$id" "$dir"); then
    printf '%s\t-\t%s\n' "$id" "$verdict" >"$dir.tsv"
    exit 0
  fi
  : >"$dir.tsv"
  if [[ $(bench "$test") == aligner ]]; then
    timeout "$limit" "$dir/$ALIGNER" --seed "$seed" >"$dir/build/aligner/run.log" 2>&1 || true
    for name in $(cat "$base/aligner.order"); do
      printf '%s\taligner:%s\t%s\n' "$id" "$name" "$(judge_aligner "$dir/build/aligner/run.log" 1 "$name")" >>"$dir.tsv"
    done
  elif [[ $(bench "$test") == uop_cache ]]; then
    timeout "$limit" "$dir/$UOP_CACHE" --seed "$seed" >"$dir/build/uop_cache/run.log" 2>&1 || true
    for name in $(cat "$base/uop_cache.order"); do
      printf '%s\tuop_cache:%s\t%s\n' "$id" "$name" "$(judge_uop_cache "$dir/build/uop_cache/run.log" 1 "$name")" >>"$dir.tsv"
    done
  else
    make -C "$dir" --no-print-directory -k harness-runs SEED="$seed" JOBS=1 >"$dir/runs.log" 2>&1 || true
    for status in "$dir/$RUNS"/*.status; do
      run=$(basename "$status" .status)
      printf '%s\t%s\t%s\n' "$id" "$run" "$(judge_top "$dir/$RUNS/$run.log" "$(cat "$status")")" >>"$dir.tsv"
    done
  fi
  printf '%s: %s\n' "$id" "$(awk -F'\t' '$3 == "killed" { printf "%s ", $2 }' "$dir.tsv")"
  exit 0
fi

survey=0
if [[ ${1:-} == --survey ]]; then
  survey=1
  shift
fi

# SELECTION
[[ -f $table ]] || { echo "mutants: $table is missing" >&2; exit 1; }
if [[ ${1:-} == --ci ]]; then
  units=$(grep -v '^$' "$units_file" || true)
  if [[ -z $units ]]; then
    echo "mutants: no unit is listed in $(basename "$units_file"), so none joins CI yet"
    exit 0
  fi
  ids=$(awk -F'\t' 'NR == FNR { want[$1] = 1; next } FNR > 1 && want[$2] { print $1 }' <(echo "$units") "$table")
  for unit in $units; do
    awk -F'\t' -v u="$unit" '$2 == u { found = 1 } END { exit !found }' "$table" ||
      { echo "mutants: $unit has no row in the table" >&2; exit 1; }
  done
elif (($#)); then
  ids="$*"
else
  ids=$(awk -F'\t' 'FNR > 1 { print $1 }' "$table")
fi
[[ -n $ids ]] || { echo "mutants: no row selected" >&2; exit 1; }
for id in $ids; do
  [[ -n $(field "$id" 1) ]] || { echo "mutants: no row $id" >&2; exit 1; }
done
tests=$(for id in $ids; do field "$id" 8; done | sort -u)

# BASELINE
# Every named test must pass on the unchanged design, or a kill means
# nothing. Its own output gives the aligner testbench's order of tests.
started=$(date +%s)
if ((!survey)); then
  for test in $tests; do
    [[ $(kind "$test") != suite ]] || { echo "mutants: $test names a suite, not one test" >&2; exit 1; }
  done
fi
mkdir -p "$out"
copy_tree "$root" "$base"
targets=$(for test in $tests; do build_target "$test" "$base"; done | tr ' ' '\n' | sort -u)
[[ -n $targets ]] || { echo "mutants: make has no rule for the named tests" >&2; exit 1; }
if ! make -C "$base" --no-print-directory -j"$jobs" $targets JOBS="$jobs" >"$out/base-build.log" 2>&1; then
  echo "mutants: the unchanged design does not build, see $out/base-build.log" >&2
  exit 1
fi
: >"$base/aligner.order"
if [[ $targets == *"$ALIGNER"* ]]; then
  "$base/$ALIGNER" --seed "$seed" >"$base/build/aligner/run.log" 2>&1 || true
  awk '$2 == "pass" || $2 == "FAIL" { print $1 }' "$base/build/aligner/run.log" >"$base/aligner.order"
fi
: >"$base/uop_cache.order"
if ((survey)) && [[ $targets == *"$UOP_CACHE"* ]]; then
  "$base/$UOP_CACHE" --seed "$seed" >"$base/build/uop_cache/run.log" 2>&1 || true
  awk '$2 == "pass" || $2 == "FAIL" { print $1 }' "$base/build/uop_cache/run.log" >"$base/uop_cache.order"
fi

bad=0
if ((survey)); then
  if [[ $targets == *"$HARNESS"* ]]; then
    make -C "$base" --no-print-directory -k -j"$jobs" harness-runs SEED="$seed" JOBS=1 >"$out/base-runs.log" 2>&1 || true
    for status in "$base/$RUNS"/*.status; do
      [[ $(cat "$status") == 0 ]] || { echo "mutants: $(basename "$status" .status) fails without a mutant" >&2; bad=1; }
    done
  fi
  if [[ $targets == *"$ALIGNER"* ]] && grep -q FAIL "$base/build/aligner/run.log"; then
    echo "mutants: the aligner testbench fails without a mutant" >&2
    bad=1
  fi
  if [[ $targets == *"$UOP_CACHE"* ]] && grep -q FAIL "$base/build/uop_cache/run.log"; then
    echo "mutants: the micro-op cache testbench fails without a mutant" >&2
    bad=1
  fi
  ((!bad)) || exit 1
  echo "mutants: baseline passes ($(($(date +%s) - started)) s)"
fi

# The baseline's named top-level runs go on beside the rows, and every one
# must pass before any row is counted.
base_runs=
if ((!survey)); then
  top_runs=$(for test in $tests; do [[ $(kind "$test") == top ]] && echo "$RUNS/$test.status"; done || true)
  if [[ -n $top_runs ]]; then
    make -C "$base" --no-print-directory -k -j"$jobs" $top_runs SEED="$seed" JOBS=1 >"$out/base-runs.log" 2>&1 &
    base_runs=$!
  fi
fi

judge_base() {
  local test verdict bad=0
  for test in $tests; do
    case $(kind "$test") in
      top)
        if [[ -f $base/$RUNS/$test.status ]]; then
          verdict=$(judge_top "$base/$RUNS/$test.log" "$(cat "$base/$RUNS/$test.status")")
        else
          verdict="error	no status, see $out/base-runs.log"
        fi
        ;;
      aligner)
        verdict=$(judge_aligner "$base/build/aligner/run.log" 0 "${test#aligner:}")
        ;;
      uop_cache)
        verdict=$(run_test "$base" "$test")
        ;;
    esac
    if [[ ${verdict%%	*} != survived ]]; then
      echo "mutants: $test fails without a mutant: ${verdict#*	}" >&2
      bad=1
    fi
  done
  return $bad
}

if ((survey)); then
  printf '%s\n' $ids | xargs -P "$jobs" -I{} "$0" --survey-one {}
  for id in $ids; do cat "$out/survey/$id.tsv"; done >"$out/survey.tsv"
  echo "mutants: survey in $out/survey.tsv ($(($(date +%s) - started)) s)"
  exit 0
fi

# MUTANTS
for id in $ids; do rm -f "$out/$id.status" "$out/$id.line"; done
# Rows on the top-level harness start first, because their builds take
# longest, and the unit testbench rows fill the last free slots.
order=()
for id in $ids; do
  if [[ $(bench "$(field "$id" 8)") == top ]]; then order+=("$id"); fi
done
for id in $ids; do
  if [[ $(bench "$(field "$id" 8)") != top ]]; then order+=("$id"); fi
done
printf '%s\n' "${order[@]}" | xargs -P "$jobs" -I{} "$0" --one {} | sort >"$out/results.tsv"
[[ -z $base_runs ]] || wait "$base_runs" || true
judge_base || exit 1
echo "mutants: baseline passes"
cat "$out/results.tsv"

# SUMMARY
# A survivor listed in equivalent.tsv counts as proved when the proof's
# inputs (the module's file, the packages, the mutated line, the eqy script
# and the tool versions) are those recorded with its last proof, and is
# proved again here otherwise.
listed() {
  [[ -f $1 ]] && awk -F'\t' -v id="$2" '$1 == id && $2 != "" { found = 1 } END { exit !found }' "$1"
}
verdict_of() {
  cat "$out/$1.status" 2>/dev/null || echo "error	no status"
}

# The proofs run in parallel, each with its own log
for id in $ids; do
  rm -f "$out/$id.proof"
  if [[ $(verdict_of "$id") == survived* ]] && listed "$equivalent" "$id"; then
    echo "$id"
  fi
done | xargs -r -P "$jobs" -I{} bash -c '"$1" --check "$2" >"$3/$2.equiv" 2>&1; echo $? >"$3/$2.proof"' _ "$here/equiv.sh" {} "$out"

killed=0 proved=0 waived=0 failed=0
for id in $ids; do
  verdict=$(verdict_of "$id")
  status=${verdict%%	*}
  if [[ $status == killed ]]; then
    killed=$((killed + 1))
  elif [[ $status == survived ]] && listed "$equivalent" "$id"; then
    cat "$out/$id.equiv"
    if [[ $(cat "$out/$id.proof") == 0 ]]; then
      proved=$((proved + 1))
    else
      failed=$((failed + 1))
    fi
  elif [[ $status == survived ]] && listed "$waivers" "$id"; then
    waived=$((waived + 1))
  else
    echo "mutants: $id $status: ${verdict#*	}"
    failed=$((failed + 1))
  fi
done
if [[ -f $waivers ]] && (($(grep -c . "$waivers") > 2)); then
  echo "mutants: more than two waivers" >&2
  failed=$((failed + 1))
fi
echo "mutants: $killed killed, $proved proved equal, $waived waived, $failed neither ($(($(date +%s) - started)) s)"
((failed == 0))
