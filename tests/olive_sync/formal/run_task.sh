#!/usr/bin/env bash
# Proves one property, a task of olive_sync.sby, and writes <out>/<task>.result: PASS or FAIL, the
# property, the engine, the depth and the time. Only sby's PASS of a prove-mode task passes.
set -u
task=$1 out=$2
here=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$out"
work=$(cd "$out" && pwd)/$task
rm -rf "$work"
start=$(date +%s)
(cd "$here" && timeout 900 sby -f -d "$work" olive_sync.sby "$task") >"$out/$task.log" 2>&1
secs=$(($(date +%s) - start))
log=$work/logfile.txt
shown_log=$out/$task/logfile.txt
status=$(cut -d' ' -f1 "$work/status" 2>/dev/null)
mode=$(sed -n 's/^mode *//p' "$work/config.sby" 2>/dev/null)
engine=$(sed -n '/^\[engines\]/{n;p;q}' "$work/config.sby" 2>/dev/null)
depth=$(sed -n 's/^depth *//p' "$work/config.sby" 2>/dev/null)
case "$engine" in
  smtbmc*) proof="k-induction depth ${depth:-20}"; proved="successful proof by k-induction" ;;
  "abc pdr") proof="pdr, unbounded"; proved="(abc pdr) returned PASS" ;;
  *) proof="unknown engine"; proved="no proof line for this engine" ;;
esac
verdict=FAIL reason=""
if [ "$status" = PASS ] && [ "$mode" = prove ] && grep -qF "$proved" "$log" 2>/dev/null; then
  verdict=PASS
else
  reason=" (status ${status:-missing}, mode ${mode:-missing}"
  failed=$(grep -o "failed assertion [^ ]*" "$log" 2>/dev/null | head -1 | sed 's/\._witness_.*//')
  reason="$reason${failed:+, $failed})"
  [ -n "$failed" ] || reason="$reason)"
fi
echo "$verdict $task engine $engine, $proof, ${secs} s$reason log $shown_log" >"$out/$task.result"
