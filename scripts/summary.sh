#!/usr/bin/env bash
# =============================================================================
# summary.sh : count recorded verdicts, fail on any failure
# =============================================================================
set -u
pass=$(find build/results -name '*.pass' 2>/dev/null | wc -l)
fail=$(find build/results -name '*.fail' 2>/dev/null | wc -l)
known=$(find build/results -name '*.known' 2>/dev/null | wc -l)
if [ $((pass + fail + known)) -eq 0 ]; then
  echo "no checks ran"
  echo "0 passed, 1 failed"
  exit 1
fi
find build/results -name '*.fail' -printf '  failed: %f\n' 2>/dev/null | sed 's/\.fail$//'
find build/results -name '*.known' -printf '  known issue: %f\n' 2>/dev/null | sed 's/\.known$//'
if [ -f build/logs/times.tsv ]; then
  awk -F'\t' 'NF >= 6 {cpu += $6; wall += $5} END {printf "checks: %.0f s of wall time, %.0f CPU seconds\n", wall, cpu}' \
    build/logs/times.tsv
fi
echo "$pass passed, $fail failed, $known skipped"
[ "$fail" -eq 0 ]
