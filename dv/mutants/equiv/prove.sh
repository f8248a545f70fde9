#!/usr/bin/env bash
# Prove one mutant row equivalent to the design: the row's fault goes into a copy of its file
# under the build folder, and the row's own folder holds the file list and the proof.
set -uo pipefail
self=$(realpath "$0")
cd "$(dirname "$0")/../../.."
row=$1
table=${TABLE:-dv/mutants/mutants.tsv}
here=dv/mutants/equiv/$row
work=${BUILD:-build}/mutants/equiv/$row
limit=${TIMEOUT:-3600}

# A part (PART=1, row given as ROW/part) proves a fact about the design alone that the row's
# own proof leaves open. It reads no fault: a miter holds two copies of the design, and an
# equiv.ys reads gold.f for both sides.
if [[ -n ${PART:-} ]]; then
  rm -rf "$work"
  mkdir -p "$work"
  [[ -f $here/files.f ]] || { echo "$row: no files.f in $here"; exit 1; }
else
entry=$(awk -F'\t' -v id="$row" '$1 == id' "$table")
if [[ -z $entry ]]; then
  echo "$row: no row in $table"
  exit 1
fi
IFS=$'\t' read -r _ _ file line _ old new _ <<< "$entry"

rm -rf "$work"
mkdir -p "$work/gate"
mutant="$work/gate/$(basename "$file")"
cp "$file" "$mutant"

# Apply the fault exactly as the mutant runner does, and fail if the line has moved
current=$(sed -n "${line}p" "$mutant" | sed 's/^[[:space:]]*//;s/[[:space:]]*$//')
if [[ $current != "$old" ]]; then
  echo "$row: $file:$line no longer holds the drawn text"
  exit 1
fi
OLD="$old" NEW="$new" LINE="$line" python3 -c '
import os, sys
path = sys.argv[1]
lines = open(path).read().split("\n")
n = int(os.environ["LINE"]) - 1
lines[n] = lines[n].replace(os.environ["OLD"], os.environ["NEW"], 1)
open(path, "w").write("\n".join(lines))' "$mutant"
if cmp -s "$file" "$mutant"; then
  echo "$row: the fault changed nothing in the copy"
  exit 1
fi
case $mutant in
  /*) mutant_path=$mutant ;;
  *) mutant_path=$PWD/$mutant ;;
esac
fi

# Anything short of a full proof is reported as partial and fails: a signal left unmatched,
# or a step that the folder's by_hand file says was read by hand
partial=()
if [[ -s $here/by_hand ]]; then
  partial+=("$(grep -c . "$here/by_hand") step(s) argued by hand")
fi
if [[ -f $here/blacklist ]] && grep -q '[^[:space:]]' "$here/blacklist"; then
  partial+=("$(grep -c '[^[:space:]]' "$here/blacklist") signal(s) left unmatched")
fi
# The parts listed in the row's parts file must all be proved too. They run beside the row's
# own proof, each leaving its result line next to its folder, and stop with the script.
if [[ -z ${PART:-} && -f $here/parts ]]; then
  stop_tree() {
    local child
    for child in $(pgrep -P "$1"); do
      stop_tree "$child"
    done
    kill "$1" 2> /dev/null
  }
  trap 'for job in $(jobs -p); do stop_tree "$job"; done' EXIT
  for part in $(cat "$here/parts"); do
    PART=1 TIMEOUT=$limit "$self" "$row/$part" > "$work/$part.txt" 2>&1 &
  done
fi
verdict() {
  local result=$1 part line failed=0
  if [[ -z ${PART:-} && -f $here/parts ]]; then
    wait
    for part in $(cat "$here/parts"); do
      line=$(tail -1 "$work/$part.txt")
      echo "$line"
      case $line in
        "$row/$part: proved"*) ;;
        *) failed=$((failed + 1)) ;;
      esac
    done
    result="$result, $(grep -c . "$here/parts") part(s) run, $failed not proved"
    [[ $failed -eq 0 ]] || partial+=("$failed part(s) not proved")
  fi
  if [[ ${#partial[@]} -gt 0 ]]; then
    local reasons
    reasons=$(IFS=','; echo "${partial[*]}" | sed 's/,/, /g')
    echo "$row: NOT proved, partial proof ($reasons), the tool part $result"
    exit 1
  fi
  if [[ -n ${PART:-} ]]; then
    echo "$row: proved, $result"
  else
    echo "$row: proved equivalent, $result"
  fi
  exit 0
}

sed "s|^|$PWD/|" "$here/files.f" > "$work/gold.f"

# A miter holds the design and the mutant side by side. The mutant's modules (listed in
# mutant_modules) take the suffix _mutant, in the faulty copy and in copies of the gold
# files that define them, so the miter can instantiate both.
if [[ -f $here/miter.sby ]]; then
  modules=
  [[ -n ${PART:-} ]] || modules=$(tr -s '[:space:]' ' ' < "$here/mutant_modules")
  [[ -n ${PART:-} ]] || grep -qxF "$file" "$here/files.f" || { echo "$row: $file is not in $here/files.f"; exit 1; }
  : > "$work/mutant.f"
  [[ -n ${PART:-} ]] || {
  for source in $(cat "$here/files.f"); do
    from=$source
    copy=$work/gate/$(basename "$source")
    if [[ $source == "$file" ]]; then
      from=$mutant
    fi
    defines=0
    for module in $modules; do
      grep -qE "^[[:space:]]*module[[:space:]]+$module\b" "$from" && defines=1
    done
    [[ $defines -eq 1 ]] || continue
    [[ $source == "$file" ]] || cp "$source" "$copy"
    for module in $modules; do
      sed -i -E "s/\b$module\b/${module}_mutant/g" "$copy"
    done
    case $copy in
      /*) echo "$copy" ;;
      *) echo "$PWD/$copy" ;;
    esac >> "$work/mutant.f"
  done
  grep -qxF "$mutant_path" "$work/mutant.f" || { echo "$row: $file defines none of mutant_modules"; exit 1; }
  }
  cp "$work/gold.f" "$work/files.f"
  cp "$here/miter.sby" "$work/"
  # Tasks prove the miter, or cover that the fault's case is reached; a bounded check is none
  modes=$(grep -E '^([A-Za-z0-9_ ]+:)?[[:space:]]*mode[[:space:]]' "$here/miter.sby" | awk '{print $NF}')
  if ! grep -qx prove <<< "$modes" || grep -qvxE 'prove|cover' <<< "$modes"; then
    echo "$row: NOT proved, miter.sby must run in prove mode (and may add cover tasks)"
    exit 1
  fi

  start=$(date +%s)
  rc=0
  # The tasks of a miter run side by side
  ( cd "$work" && timeout "$limit" sby -f -j "${PROOF_JOBS:-3}" miter.sby > sby.log 2>&1 ) || rc=$?
  seconds=$(($(date +%s) - start))
  tasks=$(grep -c "DONE (PASS, rc=0)" "$work/sby.log")
  expected=$(sed -n '/^\[tasks\]/,/^\[/p' "$here/miter.sby" | grep -cE '^[A-Za-z0-9_]+$')
  [[ $expected -eq 0 ]] && expected=1
  # The miter must instantiate the mutant's modules, which only the faulty copies define
  read_mutant=$expected
  for module in $modules; do
    if ! cat "$work/files.f" "$work/mutant.f" | xargs grep -qE "^[[:space:]]*${module}_mutant\b"; then
      read_mutant=0
    fi
  done
  if [[ $rc -eq 0 && $tasks -ge 1 && $tasks -eq $expected && $read_mutant -eq $expected ]]; then
    verdict "miter proved, $tasks of $expected SymbiYosys tasks passed, $seconds s"
  fi
  if [[ $rc -eq 124 ]]; then
    echo "$row: NOT proved, time-out after $seconds s (see $work/sby.log)"
  elif [[ $rc -ne 0 || $tasks -ne $expected ]]; then
    echo "$row: NOT proved, $tasks of $expected tasks passed (see $work/sby.log)"
  else
    echo "$row: NOT proved, $read_mutant of $expected tasks instantiate the mutant (see $work/sby.log)"
  fi
  exit 1
fi

# A part may also be a check.ys, a Yosys script that asserts a structural fact of the design
# (select -assert-*) and passes on a clean exit
if [[ -n ${PART:-} && -f $here/check.ys ]]; then
  cp "$here/check.ys" "$work/"
  start=$(date +%s)
  rc=0
  ( cd "$work" && timeout "$limit" yosys -q -l check.log check.ys > /dev/null 2>&1 ) || rc=$?
  seconds=$(($(date +%s) - start))
  asserts=$(grep -cE '^[[:space:]]*select[[:space:]].*-assert' "$here/check.ys")
  if [[ $rc -eq 0 && $asserts -gt 0 ]]; then
    verdict "$asserts structural assertion(s) held, $seconds s"
  fi
  echo "$row: NOT proved, check.ys failed with exit code $rc (see $work/check.log)"
  exit 1
fi

if [[ ! -f $here/equiv.ys ]]; then
  echo "$row: NOT proved, no equiv.ys or miter.sby in $here"
  exit 1
fi
if [[ -n ${PART:-} ]]; then
  : > "$work/gate.f"
else
if ! grep -qxF "$PWD/$file" "$work/gold.f"; then
  echo "$row: $file is not in $here/files.f"
  exit 1
fi
sed "s|^$PWD/$file\$|$mutant_path|" "$work/gold.f" > "$work/gate.f"
grep -qxF "$mutant_path" "$work/gate.f" || { echo "$row: no line of $file to replace"; exit 1; }
fi
cp "$here/equiv.ys" "$work/"
if [[ -f $here/blacklist ]]; then
  cp "$here/blacklist" "$work/"
else
  : > "$work/blacklist"
fi

start=$(date +%s)
rc=0
( cd "$work" && timeout "$limit" yosys -q -l equiv.log equiv.ys > /dev/null 2>&1 ) || rc=$?
seconds=$(($(date +%s) - start))

# Pass only on a clean exit whose summary counts every cell proven
summary=$(grep -E "Of those cells [0-9]+ are proven and [0-9]+ are unproven" "$work/equiv.log" | tail -1)
cells=$(grep -oE "Found [0-9]+ \\\$equiv cells" "$work/equiv.log" | tail -1 | grep -oE "[0-9]+")
if [[ $rc -eq 0 ]] && grep -q "are proven and 0 are unproven" <<< "$summary"; then
  verdict "$cells of $cells matched signal bits proved, $seconds s"
fi
if [[ $rc -eq 124 ]]; then
  echo "$row: NOT proved, time-out after $seconds s (see $work/equiv.log)"
else
  echo "$row: NOT proved, ${summary:-no summary} (see $work/equiv.log)"
fi
exit 1
