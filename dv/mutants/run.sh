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
  WK_STOP_ON_FAIL=1 timeout 1800 make -C "$tree" BUILD=build "$test" > "$tree/test.log" 2>&1
  rc=$?
  if [[ $rc -eq 0 ]]; then
    echo "$id: SURVIVED ($test)"
    survived=$((survived + 1))
  elif [[ $rc -eq 124 ]]; then
    echo "$id: time-out after 1800 s, no verdict (see $tree/test.log)"
    broken=$((broken + 1))
  elif ! grep -qE "passed, [0-9]+ failed|Assertion failed|%Fatal|watchdog|FAIL|^ERROR: |^wk_model: error" "$tree/test.log"; then
    # No test ran to a verdict: the copy did not build. A failed check (ERROR) or a model
    # that stops on an input it rejects ends a run before its count of passed checks.
    echo "$id: does not build (see $tree/test.log)"
    broken=$((broken + 1))
  else
    echo "$id: killed by $test"
    killed=$((killed + 1))
  fi
  # The copy's build folder (about half a gigabyte) goes once the row has its verdict; its
  # test log stays. Kept, the whole table would need some 25 GB of disk.
  rm -rf "$tree/build"
done < "$table"
echo "$killed killed, $survived survived, $broken not built"
[[ $survived -eq 0 && $broken -eq 0 ]]
