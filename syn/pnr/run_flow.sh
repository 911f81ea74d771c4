#!/usr/bin/env bash
# Runs a command under a resident-memory limit and a time limit, and records what it used.
set -uo pipefail

if [ $# -lt 4 ]; then
  echo "usage: $0 LOG MEMORY_GIB MINUTES COMMAND..." >&2
  exit 2
fi
log=$1 limit_gib=$2 minutes=$3
shift 3
usage=${log%.log}.usage
limit_kb=$((limit_gib * 1024 * 1024))
deadline=$((SECONDS + minutes * 60))

# The command gets a process group of its own, so that the watchdog can sum and end all of it.
setsid "$@" >"$log" 2>&1 &
leader=$!
start=$SECONDS
peak_kb=0
verdict=finished

while kill -0 "$leader" 2>/dev/null; do
  rss_kb=$(ps -o rss= -g "$leader" 2>/dev/null | awk '{s += $1} END {print s + 0}')
  [ "$rss_kb" -gt "$peak_kb" ] && peak_kb=$rss_kb
  if [ "$rss_kb" -gt "$limit_kb" ]; then
    verdict="stopped at $((rss_kb / 1024)) MiB resident, over the limit of $limit_gib GiB"
  elif [ $SECONDS -gt $deadline ]; then
    verdict="stopped after $minutes minutes"
  fi
  if [ "$verdict" != finished ]; then
    kill -TERM -- "-$leader" 2>/dev/null
    sleep 10
    kill -KILL -- "-$leader" 2>/dev/null
    break
  fi
  sleep 5
done
wait "$leader"
status=$?

{
  echo "command $*"
  echo "seconds $((SECONDS - start))"
  echo "peak_resident_mib $((peak_kb / 1024))"
  echo "exit_status $status"
  echo "verdict $verdict"
} | tee "$usage"

[ "$verdict" = finished ] || exit 1
exit $status
