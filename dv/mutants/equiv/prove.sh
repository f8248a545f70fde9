#!/usr/bin/env bash
# Prove one mutant row equivalent to the design: the row's fault goes into a copy of its file
# under the build folder, and the row's own folder holds the file list, script and blacklist.
set -uo pipefail
cd "$(dirname "$0")/../../.."
row=$1
table=${TABLE:-dv/mutants/mutants.tsv}
here=dv/mutants/equiv/$row
work=${BUILD:-build}/mutants/equiv/$row
limit=${TIMEOUT:-3600}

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

# A row whose fault only shows under inputs that the rest of the design never gives has a
# property proof instead: proof.sby proves those inputs unreachable in the unchanged design
if [[ -f $here/proof.sby ]]; then
  sed "s|^|$PWD/|" "$here/files.f" > "$work/files.f"
  cp "$here/proof.sby" "$work/"
  start=$(date +%s)
  rc=0
  ( cd "$work" && timeout "$limit" sby -f proof.sby > sby.log 2>&1 ) || rc=$?
  seconds=$(($(date +%s) - start))
  tasks=$(grep -c "DONE (PASS, rc=0)" "$work/sby.log")
  expected=$(sed -n '/^\[tasks\]/,/^\[/p' "$here/proof.sby" | grep -cE '^[A-Za-z0-9_]+$')
  if [[ $rc -eq 0 && $tasks -ge 1 && $tasks -eq $expected ]]; then
    echo "$row: proved equivalent, property proved by k-induction in $tasks tasks, $seconds s"
    exit 0
  fi
  if [[ $rc -eq 124 ]]; then
    echo "$row: NOT proved, time-out after $seconds s (see $work/sby.log)"
  else
    echo "$row: NOT proved, $tasks of $expected tasks passed (see $work/sby.log)"
  fi
  exit 1
fi

if ! grep -qxF "$file" "$here/files.f"; then
  echo "$row: $file is not in $here/files.f"
  exit 1
fi
sed "s|^|$PWD/|" "$here/files.f" > "$work/gold.f"
if [[ -n ${PKG:-} ]]; then
  # A package copy with smaller sizes, as the formal proofs of the same unit use
  sed -i "s|^$PWD/rtl/pkg/wk_pkg.sv\$|$PKG|" "$work/gold.f"
  grep -qxF "$PKG" "$work/gold.f" || { echo "$row: no package line to replace"; exit 1; }
fi
case $mutant in
  /*) mutant_path=$mutant ;;
  *) mutant_path=$PWD/$mutant ;;
esac
sed "s|^$PWD/$file\$|$mutant_path|" "$work/gold.f" > "$work/gate.f"
grep -qxF "$mutant_path" "$work/gate.f" || { echo "$row: no line of $file to replace"; exit 1; }
cp "$here/equiv.ys" "$here/blacklist" "$work/"

start=$(date +%s)
rc=0
( cd "$work" && timeout "$limit" yosys -q -l equiv.log equiv.ys > /dev/null 2>&1 ) || rc=$?
seconds=$(($(date +%s) - start))

# Pass only on a clean exit whose summary counts every cell proven
summary=$(grep -E "Of those cells [0-9]+ are proven and [0-9]+ are unproven" "$work/equiv.log" | tail -1)
cells=$(grep -oE "Found [0-9]+ \\\$equiv cells" "$work/equiv.log" | tail -1 | grep -oE "[0-9]+")
if [[ $rc -eq 0 ]] && grep -q "are proven and 0 are unproven" <<< "$summary"; then
  echo "$row: proved equivalent, $cells matched signal bits, $seconds s"
  exit 0
fi
if [[ $rc -eq 124 ]]; then
  echo "$row: NOT proved, time-out after $seconds s (see $work/equiv.log)"
else
  echo "$row: NOT proved, ${summary:-no summary} (see $work/equiv.log)"
fi
exit 1
