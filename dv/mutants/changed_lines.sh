#!/usr/bin/env bash
# Print path:line for every RTL line that was added or changed since commit $1 (new-side numbers).
set -euo pipefail
cd "$(dirname "$0")/../.."
git diff -U0 "$1" HEAD -- rtl | awk '
  /^\+\+\+ / { path = substr($2, 3); next }
  /^@@ / { split($3, range, ","); line = substr(range[1], 2); next }
  /^\+/ { print path ":" line; line++ }'
