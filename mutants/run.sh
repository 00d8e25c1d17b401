#!/usr/bin/env bash
# usage: mutants/run.sh [-b build_dir] [-j jobs] [-t seconds] [-T table]... [id...]
#   runs every row of the tables (mutants/mutants.tsv unless -T names others), or the named rows, on
#   one mutant schema build per testbench
set -uo pipefail
cd "$(dirname "$0")/.."

TABLES=()
BUILD=build/mutants
LIMIT=600
WAIVERS_ALLOWED=2
JOBS=${JOBS:-2}

while getopts "b:j:t:T:" option; do
  case $option in
    b) BUILD=$OPTARG ;;
    j) JOBS=$OPTARG ;;
    t) LIMIT=$OPTARG ;;
    T) TABLES+=("$OPTARG") ;;
    *) echo "usage: $0 [-b build_dir] [-j jobs] [-t seconds] [-T table]... [id...]" >&2; exit 2 ;;
  esac
done
shift $((OPTIND - 1))
((${#TABLES[@]} > 0)) || TABLES=(mutants/mutants.tsv)

for table in "${TABLES[@]}"; do
  [[ -f $table ]] || { echo "mutants: $table missing" >&2; exit 1; }
done
mkdir -p "$BUILD"
BUILD=$(cd "$BUILD" && pwd)
tree=$BUILD/schema
FAILED='^(MODEL ERROR|TB ERROR|L2 MODEL ERROR|HOME ERROR)|FAIL|Assertion failed|%Error|%Fatal'
results=$BUILD/results.tsv
start=$(date +%s)

# The tables share their columns, and their ids differ in prefix, so their rows are run as one.
TABLE=$BUILD/table.tsv
{
  grep -v '^#' "${TABLES[0]}" | head -1
  for table in "${TABLES[@]}"; do
    grep -v '^#' "$table" | tail -n +2
  done
} > "$TABLE"

rows() {
  grep -v '^#' "$TABLE" | tail -n +2 | awk -F'\t' -v want=" $* " 'want == "  " || index(want, " " $1 " ")'
}

# testbench, seed and test of a row's make command
parse() {
  local command=$1
  if [[ $command =~ ^make\ unit\ UNIT=([a-z_]+)\ SEED=([0-9]+)$ ]]; then
    echo "unit_${BASH_REMATCH[1]} ${BASH_REMATCH[2]} unit_${BASH_REMATCH[1]}"
  elif [[ $command =~ ^make\ top\ VARIANT=([a-z]+)\ TEST=([a-z_0-9]+)\ SEED=([0-9]+)$ ]]; then
    echo "top_${BASH_REMATCH[1]} ${BASH_REMATCH[3]} ${BASH_REMATCH[2]}"
  elif [[ $command =~ ^make\ test\ BLOCK=l2\ TEST=([a-z_0-9]+)\ SEED=([0-9]+)$ ]]; then
    echo "l2 ${BASH_REMATCH[2]} ${BASH_REMATCH[1]}"
  else
    return 1
  fi
}

# build of one testbench from the schema copy
build_bench() {
  local bench=$1 dir=$BUILD/$1
  case $bench in
    unit_*) make -C "$tree" --no-print-directory -f "dv/unit/${bench#unit_}/unit.mk" BUILD="$dir" JOBS="$JOBS" build ;;
    top_*) make -C "$tree" --no-print-directory -f dv/tb/tb.mk VARIANT="${bench#top_}" BUILD="$dir" JOBS="$JOBS" build ;;
    # a test name other than all builds the 64-set testbench alone
    l2) make -C "$tree" --no-print-directory -f dv/l2/tb/tb.mk TEST=l2_random BUILD="$dir" JOBS="$JOBS" build ;;
  esac
}

# one run of a testbench with its plusargs; prints PASS, KILLED, TIMEOUT or ERROR
run_bench() {
  local bench=$1 seed=$2 test=$3 log=$4
  shift 4
  local dir=$BUILD/$bench binaries=() pass binary pid waited verdict
  case $bench in
    unit_hazard) binaries=("$dir/tb_rhn_hazard"); pass='^PASS: rhn_hazard unit test'; test=all ;;
    unit_sf) binaries=("$dir/small/Vtb_rhn_sf" "$dir/full/Vtb_rhn_sf"); pass='^PASS: rhn_sf unit test'; test=all ;;
    top_*) binaries=("$dir/obj/Vrhn_tb"); pass="^TEST $test SEED $seed PASSED" ;;
    l2) binaries=("$dir/sets64/Vrhn_l2_tb"); pass="^PASS $test\$" ;;
  esac
  : > "$log"
  for binary in "${binaries[@]}"; do
    : > "$log.part"
    (cd "$tree" && exec "$binary" +SEED="$seed" +TEST="$test" "$@") > "$log.part" 2>&1 &
    pid=$!
    waited=0
    verdict=

    # The testbench never forgives a failed check, so the run stops at the first one.
    while kill -0 "$pid" 2> /dev/null; do
      if grep -qE "$FAILED" "$log.part"; then
        verdict=KILLED
      elif ((waited >= LIMIT)); then
        verdict=TIMEOUT
      fi
      if [[ -n $verdict ]]; then
        kill "$pid" 2> /dev/null
        break
      fi
      sleep 1
      waited=$((waited + 1))
    done
    wait "$pid" 2> /dev/null
    cat "$log.part" >> "$log"
    rm -f "$log.part"
    if [[ -z $verdict ]] && ! grep -q "$pass" "$log"; then
      verdict=$(grep -qE "$FAILED" "$log" && echo KILLED || echo ERROR)
    fi
    if [[ -n $verdict ]]; then
      echo "$verdict"
      return
    fi
  done
  echo PASS
}

# one job of the pool: base run, or a mutant on its test and then on the test its status names
job() {
  local kind=$1 id=$2 bench=$3 seed=$4 test=$5 further=${6:--} begin verdict seconds detail log
  begin=$(date +%s)
  if [[ $kind == base ]]; then
    log=$BUILD/logs/base.$bench.$test.$seed.log
    verdict=$(run_bench "$bench" "$seed" "$test" "$log")
    detail=$log
  else
    log=$BUILD/logs/$id.log
    verdict=$(run_bench "$bench" "$seed" "$test" "$log" +MUTANT="$id")
    if [[ $verdict == PASS && $further != - ]]; then
      test=$test,$further
      log=$BUILD/logs/$id.$further.log
      verdict=$(run_bench "$bench" "$seed" "$further" "$log" +MUTANT="$id")
    fi
    detail=$(grep -m1 -E "$FAILED" "$log" | cut -c1-150)
  fi
  seconds=$(($(date +%s) - begin))
  printf '%s\t%s\t%s\t%s\t%s\n' "$id" "$test" "$verdict" "$seconds" "$detail"
}
export -f run_bench job
export BUILD tree LIMIT FAILED

pool() {
  xargs -P "$JOBS" -L 1 bash -c 'job "$@"' job
}

[[ -n $(rows "$@") ]] || { echo "mutants: no rows to run" >&2; exit 1; }
mkdir -p "$BUILD/logs"

# rows, each with its testbench; a status "test: command" names a further test on the same testbench
: > "$BUILD/rows.tsv"
while IFS=$'\t' read -r id unit file line old new operator class test status; do
  if ! parsed=$(parse "$test"); then
    echo "mutants: $id has a test the runner cannot run: $test" >&2
    exit 1
  fi
  read -r bench seed name <<< "$parsed"
  further=-
  if [[ $status == test:* ]]; then
    if ! parsed=$(parse "$(echo "${status#test:}" | sed 's/^ *//')") || [[ ${parsed%% *} != "$bench" ]]; then
      echo "mutants: $id names a further test the runner cannot run on $bench: $status" >&2
      exit 1
    fi
    read -r _ _ further <<< "$parsed"
  fi
  printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$bench" "$seed" "$name" "$status" "$further" >> "$BUILD/rows.tsv"
done < <(rows "$@")

# schema copy of the tree, every row selectable by +MUTANT; unchanged files keep their time stamps
mkdir -p "$tree"
rsync -a --delete Makefile dv "$tree"/
mutants/schema.py "$TABLE" rtl "$BUILD/rtl.new" $(cut -f1 "$BUILD/rows.tsv") > "$BUILD/schema.log"
schema_rc=$?
rsync -r --checksum --delete "$BUILD/rtl.new/" "$tree/rtl/"
rm -rf "$BUILD/rtl.new"
if [[ $schema_rc != 0 && $schema_rc != 3 ]]; then
  cat "$BUILD/schema.log"
  echo "mutants: schema copy failed" >&2
  exit 1
fi
grep ' GONE ' "$BUILD/schema.log" | sed 's/^/line gone  /'

# one build per testbench, side by side, because the unit builds are short beside the top-level one
benches=($(cut -f2 "$BUILD/rows.tsv" | sort -u))
builds=()
for bench in "${benches[@]}"; do
  (
    begin=$(date +%s)
    build_bench "$bench" > "$BUILD/logs/build.$bench.log" 2>&1 || exit 1
    echo "build   $bench  $(($(date +%s) - begin)) s"
  ) &
  builds+=($!)
done
failed=0
for index in "${!benches[@]}"; do
  if ! wait "${builds[$index]}"; then
    tail -20 "$BUILD/logs/build.${benches[$index]}.log"
    echo "mutants: schema build of ${benches[$index]} failed, which is no kill" >&2
    failed=1
  fi
done
((failed == 0)) || exit 1

# every named test must pass with no mutant selected
failed=0
while IFS=$'\t' read -r _ test verdict seconds log; do
  echo "base    $test  $verdict  $seconds s"
  [[ $verdict == PASS ]] || { echo "mutants: $test fails with no mutant selected, see $log" >&2; failed=1; }
done < <(awk -F'\t' '{ print $2, $3, $4; if ($6 != "-") print $2, $3, $6 }' "$BUILD/rows.tsv" | sort -u |
  awk '{ print "base", "-", $1, $2, $3 }' | pool)
((failed == 0)) || exit 1

# mutants in parallel, gone rows reported without a run
awk -F'\t' '{ print "mutant", $1, $2, $3, $4, $6 }' "$BUILD/rows.tsv" |
  grep -v -w -F -f <(awk '$2 == "GONE" { print $1 }' "$BUILD/schema.log"; echo '#none#') | pool > "$BUILD/runs.tsv"
awk '$2 == "GONE" { printf "%s\t-\tGONE\t0\t%s\n", $1, $0 }' "$BUILD/schema.log" >> "$BUILD/runs.tsv"

# table and verdict
survivors=0
waived=0
declare -A waived_in
broken=0
printf 'id\ttest\tresult\tseconds\tdetail\n' > "$results"
printf '%-5s  %-38s %-20s %7s\n' id test result time
while IFS=$'\t' read -r id bench seed name status further; do
  IFS=$'\t' read -r _ test verdict seconds detail < <(awk -F'\t' -v id="$id" '$1 == id' "$BUILD/runs.tsv")
  case ${verdict:-ERROR} in
    KILLED) result=KILLED ;;
    PASS | TIMEOUT)
      result=$([[ $verdict == PASS ]] && echo SURVIVED || echo TIMEOUT)
      if [[ $verdict == PASS && $status == equivalent:* ]]; then
        result=$result/equivalent
      elif [[ $verdict == PASS && $status == waived:* ]]; then
        result=$result/waived
        waived=$((waived + 1))
        waived_in[${id%%[0-9]*}]=$((${waived_in[${id%%[0-9]*}]:-0} + 1))
      elif [[ $verdict == PASS ]]; then
        survivors=$((survivors + 1))
      else
        broken=$((broken + 1))
      fi
      ;;
    *) result=${verdict:-ERROR}; broken=$((broken + 1)) ;;
  esac
  printf '%s\t%s\t%s\t%s\t%s\n' "$id" "${test:-$name}" "$result" "${seconds:-0}" "${detail:-}" >> "$results"
  printf '%-5s  %-38s %-20s %5s s\n' "$id" "${test:-$name}" "$result" "${seconds:-0}"
done < "$BUILD/rows.tsv"

echo "mutants: $(($(date +%s) - start)) s with $JOBS jobs, $survivors unwaived survivors, $waived waived, $broken not run to a verdict"
echo "mutants: results in $results, logs in $BUILD/logs"
if ((broken > 0)); then
  echo "mutants: a row that timed out, crashed or whose line is gone fails the run" >&2
fi
# each table may waive its own two rows
over=0
for prefix in "${!waived_in[@]}"; do
  if ((${waived_in[$prefix]} > WAIVERS_ALLOWED)); then
    echo "mutants: ${waived_in[$prefix]} waived rows with prefix $prefix, more than $WAIVERS_ALLOWED" >&2
    over=1
  fi
done
if ((survivors > 0 || over > 0 || broken > 0)); then
  exit 1
fi
