#!/usr/bin/env bash
# Apply each mutant of mutants.tsv to a copy of rtl/ and run its bench.
# Usage: dv/mutants/run.sh [-j JOBS] [--joined] [--no-waived] [--timeout SECONDS] [ID ...]
# With --joined only the units listed in dv/mutants/joined are run. A row
# listed in dv/mutants/equivalent is proved equivalent instead of simulated.
# With --no-waived the rows of dv/mutants/waived are left out. A simulated
# row counts as killed only by a check of the bench on a line of the CI list
# in its build. A crash, a run with no result and a time-out decide nothing.
set -euo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
joined_only=0
waived_rows=1
jobs=$(nproc)
timeout=600
ids=()
while [ $# -gt 0 ]; do
  case $1 in
    --joined) joined_only=1 ;;
    --no-waived) waived_rows=0 ;;
    -j)
      jobs=${2:?mutants: -j needs a count}
      shift
      ;;
    --timeout)
      timeout=${2:?mutants: --timeout needs seconds}
      shift
      ;;
    *) ids+=("$1") ;;
  esac
  shift
done
[ -f "$table" ] || { echo "mutants: $table missing"; exit 1; }
out=build/mutants
mkdir -p "$out"

# CI LIST
# A killing test must also run on the design itself in make test, or a
# design bug of the kind that the row plants would pass there.
python3 - >"$out/ci_lines" <<'PY' || exit 1
import os, sys
sys.path.insert(0, "scripts")
from testlist import read_tests
problems = []
for bench in sorted(os.listdir("dv/tb")):
    if os.path.isfile(f"dv/tb/{bench}/tests"):
        for test in read_tests(bench, problems):
            if test["ci"]:
                print(f"{bench}/{test['build']}/{test['name']}")
if problems:
    sys.exit("mutants: " + "\n".join(problems))
PY

run_one() {
  local id=$1 unit=$2 file=$3 line=$4 old=$5 new=$6 bench=$7
  local folder=$out/$id start=$SECONDS verdict
  rm -rf "$folder"
  mkdir -p "$folder"
  verdict=$(judge "$id" "$unit" "$file" "$line" "$old" "$new" "$bench")
  # times counts this shell and every child it waited for, which is the row.
  times >"$folder/times"
  echo "$verdict ($((SECONDS - start)) s, $(awk '{ for (i = 1; i <= 2; i++) { split($i, part, "m"); sum += part[1] * 60 + part[2] } }
    END { printf "%.0f", sum }' "$folder/times") s CPU)"
}

judge() {
  local id=$1 unit=$2 file=$3 line=$4 old=$5 new=$6 bench=$7
  local folder=$out/$id
  # A line that moved is found again by its text, if it is unique.
  if [ "$(sed -n "${line}p" "$file")" != "$old" ]; then
    local found
    found=$(grep -n -x -F -- "$old" "$file" | cut -d: -f1)
    if [ "$(wc -w <<<"$found")" != 1 ]; then
      echo "GONE     $id $file:$line"
      return
    fi
    line=$found
  fi
  cp -r rtl "$folder/rtl"
  OLD="$old" NEW="$new" LINE="$line" python3 - "$folder/$file" <<'PY'
import os, sys
path = sys.argv[1]
lines = open(path).read().split("\n")
number = int(os.environ["LINE"]) - 1
assert lines[number] == os.environ["OLD"]
lines[number] = os.environ["NEW"]
open(path, "w").write("\n".join(lines))
PY
  for list in large small; do
    sed -E "s#^(\+incdir\+)?rtl/#\1$folder/rtl/#" "rtl/amu_$list.f" > "$folder/amu_$list.f"
  done

  # TEST COLUMN
  # bench, bench/name[,name] or bench/build/name[,name]. The build is large
  # unless named.
  local build=large only=
  if [[ $bench == */*/* ]]; then
    build=${bench#*/}
    only=${build#*/}
    build=${build%%/*}
    bench=${bench%%/*}
  elif [[ $bench == */* ]]; then
    only=${bench#*/}
    bench=${bench%%/*}
  fi
  case $build in
    large | small) ;;
    *) echo "BADROW   $id names build $build"; return ;;
  esac

  # slang elaborates the whole design in about a second, where Verilator took
  # half a minute of CPU a row. Warnings are no build error. The copy is
  # elaborated in the build that its tests run in. A copy that slang takes
  # and the simulator refuses shows as a build error of the test below.
  if ! slang --quiet -f "$folder/amu_$build.f" -f dv/models/macros.f --top amu_top \
    >"$folder/build.log" 2>&1; then
    echo "NOBUILD  $id $file:$line ($build build)"
    return
  fi

  local name result module
  module=$(awk -F'\t' -v id="$id" '$1 == id { print $2, $3 }' dv/mutants/equivalent 2>/dev/null)
  if [ -n "$module" ]; then
    # shellcheck disable=SC2086
    dv/mutants/prove.sh "$id" $module | tail -n 1
    return
  fi

  # top/accuracy writes its dump under build/test and fails at cycle 0 where
  # the folder is missing, as on a clean tree, which would count as a kill.
  # The mutant's dump replaces the last one there, and make accuracy runs
  # its tests again before it reads the dumps.
  mkdir -p "build/test/$bench/$build"

  # Only the verdict line of the test itself decides, and only FAIL, which
  # the runner gives for a line of the bench's own checks, kills. A problem
  # in a tests list is no kill.
  local output detail
  while read -r name _; do
    output=$(tools/run_tests.py -j 1 --timeout "$timeout" --first-error --rtl-dir "$folder" \
      --out "$folder/test" --only "$name" --builds "$build" "$bench" || true)
    result=$(grep -E "^[A-Z]+ +$bench/$build/$name " <<<"$output" | head -n 1 || true)
    detail=${result#*CPU, }
    detail=${detail%%)*}
    case $result in
      TIMEOUT*) echo "TIMEOUT  $id $bench/$build/$name (wall clock, no kill)"; return ;;
      CRASH* | NORESULT*)
        printf '%-8s %s %s (%s, no kill)\n' "${result%% *}" "$id" "$bench/$build/$name" "$detail"
        return
        ;;
      FAIL*"build error"*) echo "NOBUILD  $id $bench/$build/$name (the simulator refused the copy)"; return ;;
      FAIL*)
        if grep -qxF "$bench/$build/$name" "$out/ci_lines"; then
          echo "KILLED   $id by $bench/$build/$name"
        else
          echo "NOTCI    $id by $bench/$build/$name, which is not in the CI list"
        fi
        return
        ;;
      "")
        if grep -q '^run_tests: no test listed' <<<"$output"; then
          echo "NOTEST   $id $bench/$build/$name is not in dv/tb/$bench/tests"
        else
          echo "NORESULT $id $bench/$build/$name (the runner gave no verdict line)"
        fi
        return
        ;;
    esac
  done < <(if [ -n "$only" ]; then
    tr ',' '\n' <<<"$only"
  else
    sed -e 's/#.*//' -e '/^[[:space:]]*$/d' -e '/xfail:/d' "dv/tb/$bench/tests" \
      | awk -v build="$build" '$2 == build || $2 == "both"'
  fi)
  echo "SURVIVED $id $unit $file:$line"
}
export -f run_one judge
export out timeout

# ROW ORDER
# The rows that run longest start first: a waived row runs all of its tests,
# a proof takes minutes, and the top-level tests are the slowest.
rows=$(tail -n +2 "$table")
ranked=$(while IFS=$'\t' read -r id unit file line class operator old new test; do
  if [ ${#ids[@]} -gt 0 ] && [[ ! " ${ids[*]} " =~ " $id " ]]; then continue; fi
  if [ $joined_only = 1 ] && ! grep -qx "$unit" dv/mutants/joined 2>/dev/null; then continue; fi
  if [ $waived_rows = 0 ] && grep -q "^$id[[:space:]]" dv/mutants/waived 2>/dev/null; then
    printf 'left %s\n' "$id"
    continue
  fi
  rank=3
  [[ $test == top* ]] && rank=2
  if grep -q "^$id[[:space:]]" dv/mutants/waived dv/mutants/equivalent 2>/dev/null; then
    rank=1
  fi
  printf '%s %s\n' "$rank" "$id"
done <<<"$rows")
selected=$(grep -v '^left ' <<<"$ranked" | sort -s -n -k1,1 | cut -d' ' -f2)
left_waived=$(grep -c '^left ' <<<"$ranked" || true)

results=$(for id in $selected; do
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  IFS=$'\t' read -r _ unit file line _ _ old new test <<<"$row"
  printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$unit" "$file" "$line" "$old" "$new" "$test"
done | xargs -0 -n 7 -P "$jobs" bash -c 'run_one "$@"' _)
echo "$results" | sort -k2
killed=$(grep -c '^KILLED' <<<"$results" || true)
proved=$(grep -c '^EQUIV' <<<"$results" || true)
others=$(grep -v -c -e '^KILLED' -e '^EQUIV' -e '^$' <<<"$results" || true)
undecided=$(grep -c -E '^(CRASH|NORESULT|TIMEOUT|NOBUILD) ' <<<"$results" || true)
waived=0
while read -r id; do
  [ -n "$id" ] || continue
  if grep -q "^SURVIVED $id " <<<"$results" && grep -q "^$id	" dv/mutants/waived 2>/dev/null; then
    waived=$((waived + 1))
  fi
done < <(grep -o '^SURVIVED m[0-9]*' <<<"$results" | cut -d' ' -f2)
failed=$((others - waived))
echo "mutants: $killed killed, $proved proved equivalent, $waived waived," \
  "$((failed - undecided)) not killed, $undecided undecided (crash, no result, time-out or no build)"
if [ "$left_waived" -gt 0 ]; then
  echo "mutants: $left_waived waived rows not run, left to make test-full"
fi
[ "$failed" -eq 0 ] && [ -n "$selected" ]
