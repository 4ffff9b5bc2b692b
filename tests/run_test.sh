#!/usr/bin/env bash
# Runs one testbench on one named seed and writes <build>/<tb>/<seed>.result: PASS, FAIL or KNOWN.
set -u
tb=$1 seed_name=$2 seed=$3 build=$4
dir=$(dirname "$(ls tests/*/*/"$tb".sv)")
out=$build/$tb/$seed_name
mkdir -p "$out"
log=$out/run.log
timeout 900 "$build/$tb/V$tb" +verilator+rand+reset+2 +verilator+seed+"$seed" +seed="$seed" \
  +outdir="$out" >"$log" 2>&1
rc=$?
verdict=PASS
reason=""
result_line=$(grep -E "^RESULT $tb cases=[0-9]+ errors=[0-9]+" "$log" | tail -1)
if [ $rc -ne 0 ]; then verdict=FAIL; reason="exit code $rc"; fi
if [ -z "$result_line" ]; then verdict=FAIL; reason="${reason:+$reason, }no RESULT line"; fi
if ! echo "$result_line" | grep -qE "cases=[1-9][0-9]* errors=0$"; then
  verdict=FAIL; reason="${reason:+$reason, }$result_line"
fi
# A bench's own block may bring its sigrok check; olive_sync's is the default
checker=$dir/sigrok_check.py
[ -f "$checker" ] || checker=tests/olive_sync/top/sigrok_check.py
if grep -qx "# sigrok" "$dir/$tb.f"; then
  if ! python3 "$checker" "$out/$tb.vcd" "$out/$tb.frames" >>"$log" 2>&1; then
    verdict=FAIL; reason="${reason:+$reason, }sigrok check failed"
  fi
fi
grep -E "^(FIGURE|SIGROK)" "$log" | sed "s/^/  [$tb $seed_name] /"
if [ $verdict = FAIL ] && grep -qE "^- Failing test \`$tb\` seed $seed_name:" README.md; then
  verdict=KNOWN
fi
echo "$verdict $tb seed $seed_name($seed) ${result_line#RESULT $tb } ${reason:+($reason)} log $log" \
  >"$build/$tb/$seed_name.result"
