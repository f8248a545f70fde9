#!/usr/bin/env bash
# Apply each mutant row to a copy of the tree and run its test; a failing test kills it.
# These are deliberate test bugs: they are only ever applied to a copy under the build folder.
set -uo pipefail
cd "$(dirname "$0")/../.."
table=${TABLE:-dv/mutants/mutants.tsv}
only=${ONLY:-}
work=${BUILD:-build}/mutants
mkdir -p "$work"
killed=0
survived=0
broken=0
while IFS=$'\t' read -r id unit file line kind old new test; do
  [[ $id == id ]] && continue
  [[ -n $only && " $only " != *" $id "* ]] && continue
  tree="$work/$id"
  rm -rf "$tree"
  mkdir -p "$tree"
  git ls-files -z | xargs -0 cp --parents -t "$tree"
  current=$(sed -n "${line}p" "$tree/$file" | sed 's/^[[:space:]]*//;s/[[:space:]]*$//')
  if [[ $current != "$old" ]]; then
    # The line moved: follow the drawn text when it occurs exactly once in the file
    matches=$(awk -v text="$old" '{ t = $0; gsub(/^[ \t]+|[ \t]+$/, "", t); if (t == text) print NR }' "$tree/$file")
    if [[ $(wc -w <<< "$matches") -ne 1 ]]; then
      echo "$id: line $file:$line no longer holds the drawn text"
      broken=$((broken + 1))
      continue
    fi
    line=$matches
  fi
  OLD="$old" NEW="$new" LINE="$line" python3 -c '
import os, sys
path = sys.argv[1]
lines = open(path).read().split("\n")
n = int(os.environ["LINE"]) - 1
lines[n] = lines[n].replace(os.environ["OLD"], os.environ["NEW"], 1)
open(path, "w").write("\n".join(lines))' "$tree/$file"
  # A test target with several runs may stop at its first failing run (WK_STOP_ON_FAIL)
  TIMEFORMAT="%R %U %S"
  { time WK_STOP_ON_FAIL=1 timeout 1800 make -C "$tree" BUILD=build "$test" \
      > "$tree/test.log" 2>&1; } 2> "$tree/time.txt"
  rc=$?
  read -r wall user kernel < "$tree/time.txt"

  # Keep the run logs that a bench writes into its build folder (test-dma, test-enc), because
  # test-dma reports its failed checks only there. Build logs stay out: their warnings quote
  # source lines that can hold the words searched for below.
  mkdir -p "$tree/runs"
  if [[ -d $tree/build ]]; then
    (cd "$tree/build" && find . -name '*.log' ! -name build.log -print0 |
      xargs -0 -r cp --parents -t ../runs)
  fi

  spent=$(awk -v wall="$wall" -v user="$user" -v kernel="$kernel" \
    'BEGIN { printf "%.0f s, %.0f CPU-s", wall, user + kernel }')
  if [[ $rc -eq 0 ]]; then
    echo "$id: SURVIVED ($test, $spent)"
    survived=$((survived + 1))
  elif [[ $rc -eq 124 ]]; then
    echo "$id: time-out after 1800 s, no verdict (see $tree/test.log)"
    broken=$((broken + 1))
  elif grep -rqE "passed, [1-9][0-9]* failed|Assertion failed|%Fatal|watchdog|FAIL|^ERROR: |^wk_model: error" \
      "$tree/test.log" "$tree/runs"; then
    # A failed check (ERROR) or a model that stops on an input it rejects ends a run before
    # its count. A count of passed checks with none failed is no evidence, because a bench
    # that builds one width at a time can pass the first and then fail to build the next.
    echo "$id: killed by $test ($spent)"
    killed=$((killed + 1))
  elif grep -qE "^TIME-OUT " "$tree/test.log"; then
    # A run hit its own wall-clock limit with no check failed
    echo "$id: time-out of a run of $test, no verdict (see $tree/test.log)"
    broken=$((broken + 1))
  else
    echo "$id: does not build (see $tree/test.log)"
    broken=$((broken + 1))
  fi
  # The copy's build folder (about half a gigabyte) goes once the row has its verdict; its
  # test and run logs stay. Kept, the whole table would need some 25 GB of disk.
  rm -rf "$tree/build"
done < "$table"
echo "$killed killed, $survived survived, $broken not built"
[[ $survived -eq 0 && $broken -eq 0 ]]
