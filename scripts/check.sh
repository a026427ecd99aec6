#!/usr/bin/env bash
# =============================================================================
# check.sh : run one check, log it and record its verdict
# =============================================================================
# usage: scripts/check.sh NAME [--sim] -- COMMAND...
# A simulation check passes only when it exits 0 and its last line is PASS.
# A failing check that the known-issues list names is recorded as known.
# Start and end times, wall and CPU seconds (user and system time of the
# command and its children) go to build/logs/times.tsv, one line per check.
set -u
name=$1; shift
sim=0
if [ "$1" = "--sim" ]; then sim=1; shift; fi
[ "$1" = "--" ] && shift

mkdir -p build/logs build/results
log=build/logs/$name.log
rm -f build/results/"$name".*

cpu_file=build/logs/$name.cpu
start=$(date +%s.%N)
TIMEFORMAT='%3U %3S'
{ time "$@" >"$log" 2>&1; } 2>"$cpu_file"
rc=$?
end=$(date +%s.%N)
cpu=$(awk 'NF == 2 {printf "%.1f", $1 + $2}' "$cpu_file")
rm -f "$cpu_file"
verdict=pass
if [ $rc -ne 0 ]; then
  verdict=fail
elif [ $sim -eq 1 ] && [ "$(grep -v '^\s*$' "$log" | grep -v '^- ' | tail -n 1 | tr -d '[:space:]')" != "PASS" ]; then
  verdict=fail
fi

if [ $verdict = fail ] && grep -q "\`\`$name\`\`" doc/known_issues.rst 2>/dev/null; then
  verdict=known
fi

touch build/results/"$name".$verdict
awk -v name="$name" -v start="$start" -v end="$end" -v verdict="$verdict" -v cpu="${cpu:-0}" \
  'BEGIN {printf "%s\t%.1f\t%.1f\t%s\t%.1f\t%.1f\n", name, start, end, verdict, end - start, cpu}' \
  >>build/logs/times.tsv
printf '%-40s %s\n' "$name" "$verdict"
[ $verdict = fail ] && tail -n 20 "$log" | sed 's/^/    /'
exit 0
