#!/usr/bin/env bash
# Mutation testing of olive_sync: applies one fault of mutants.tsv to a copy of rtl/, builds and
# runs its bench on its seed with the flags of make test (run), or prints the verdicts (summary).
#   run_mutants.sh run ID BUILD      one mutant, writes BUILD/mutants/ID.run
#   run_mutants.sh judge ID BUILD    the verdict against the unmutated run, BUILD/mutants/ID.result
#   run_mutants.sh summary BUILD     one line per mutant, the FIGURE line; fails on any survivor
# Environment from the Makefile: VERILATOR_SIM_FLAGS, SEED_NAMES, MUTANT_TIMEOUT (seconds).
set -u
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
table=$here/mutants.tsv
waiver_limit=2

# Fields of one table row: id file line old new control test seed expected note
row_of() {
  awk -F'\t' -v id="$1" '!/^#/ && $1 == id' "$table"
}

seed_value() {
  local named
  for named in ${SEED_NAMES:-amber:1 basalt:2 cobalt:3}; do
    [ "${named%%:*}" = "$1" ] && { echo "${named##*:}"; return 0; }
  done
  return 1
}

# Writes the verdict line of the mutant's run and stops
verdict() {
  echo "$1 $id $tb seed $seed_name: $2" >"$run_result"
  exit 0
}

run_one() {
  id=$1
  build=$2
  local row file line old new control expected
  row=$(row_of "$id")
  [ -n "$row" ] || { echo "FAIL: mutant $id not in $table"; exit 1; }
  IFS=$'\t' read -r _ file line old new control tb seed_name expected _ <<<"$row"
  mkdir -p "$build/mutants"
  # Absolute: the bench runs in the copy and writes its traces to +outdir
  out=$(cd "$build/mutants" && pwd)/$id
  run_result=$build/mutants/$id.run
  rm -rf "$out" "$run_result"
  mkdir -p "$out/src"
  log=$out/run.log
  seed=$(seed_value "$seed_name") || verdict BUILD-ERROR "unknown seed name $seed_name"

  # The copy: rtl/ mutated, tests/ shared read-only through a link
  cp -r "$root/rtl" "$out/src/rtl"
  ln -s "$root/tests" "$out/src/tests"
  python3 - "$out/src/rtl/olive_sync/$file" "$line" "$old" "$new" <<'EOF' || verdict BUILD-ERROR "old text not found once on $file:$line"
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
if lines[line - 1].count(old) != 1:
    sys.exit(1)
lines[line - 1] = lines[line - 1].replace(old, new)
open(path, "w").write("\n".join(lines))
EOF
  diff "$root/rtl/olive_sync/$file" "$out/src/rtl/olive_sync/$file" >"$out/mutant.diff"

  dir=$(cd "$root" && dirname "$(ls tests/olive_sync/*/"$tb".sv)")
  # shellcheck disable=SC2086  # the flags are a word list
  if ! (cd "$out/src" && verilator $VERILATOR_SIM_FLAGS --top-module "$tb" -Mdir ../obj \
    -o "../V$tb" -f "$dir/$tb.f" "$dir/$tb.sv") >"$out/build.log" 2>&1; then
    verdict BUILD-ERROR "see $out/build.log"
  fi

  (cd "$out/src" && timeout "${MUTANT_TIMEOUT:-600}" "../V$tb" +verilator+rand+reset+2 \
    +verilator+seed+"$seed" +seed="$seed" +outdir="$out") >"$log" 2>&1
  rc=$?
  [ $rc -eq 124 ] && verdict TIMEOUT "no verdict within ${MUTANT_TIMEOUT:-600} s (not a kill)"
  result_line=$(grep -E "^RESULT $tb cases=[0-9]+ errors=[0-9]+" "$log" | tail -1)
  sigrok=ok
  if grep -qx "# sigrok" "$root/$dir/$tb.f" && [ -n "$result_line" ]; then
    python3 "$root/tests/olive_sync/top/sigrok_check.py" "$out/$tb.vcd" "$out/$tb.frames" \
      >>"$log" 2>&1 || sigrok=failed
  fi
  if [ $rc -eq 0 ] && [ $sigrok = ok ] && echo "$result_line" | grep -qE "cases=[1-9][0-9]* errors=0$"; then
    verdict SURVIVED "${result_line#RESULT $tb }"
  fi
  # A kill needs a reason: the watchdog, an RTL assertion, or a check of the bench
  local first
  first=$(grep -m1 -iE "%(Error|Fatal): .*watchdog" "$log")
  [ -n "$first" ] && verdict KILLED "watchdog: ${first:0:140}"
  first=$(grep -E "%Error: olive_sync_[a-z0-9_]+\.sv:[0-9]+: Assertion failed" "$log" |
    grep -v -m1 "olive_sync_tb_")
  [ -n "$first" ] && verdict KILLED "assertion: ${first:0:160}"
  if echo "$result_line" | grep -qE "errors=[1-9]"; then
    verdict KILLED "check: ${result_line#RESULT $tb }"
  fi
  first=$(grep -m1 -E "%(Error|Fatal): (tb_|olive_sync_tb_)[a-z0-9_]+\.sv:" "$log")
  [ -n "$first" ] && verdict KILLED "check: ${first:0:140}"
  [ $sigrok = failed ] && verdict KILLED "check: sigrok decode of the bus disagrees"
  verdict NO-VERDICT "exit code $rc without a check, assertion or watchdog message (not a kill)"
}

# The unmutated bench must pass on the same seed, or a failure of the mutant proves nothing
judge() {
  local id=$1 build=$2 tb seed_name base line
  tb=$(row_of "$id" | cut -f7)
  seed_name=$(row_of "$id" | cut -f8)
  base=$build/test/$tb/$seed_name.result
  line="NOT-RUN $id $tb seed $seed_name: no run result"
  [ -f "$build/mutants/$id.run" ] && line=$(cat "$build/mutants/$id.run")
  if [ ! -f "$base" ] || ! grep -q "^PASS " "$base"; then
    line="BASELINE-FAIL $id $tb seed $seed_name: the unmutated bench does not pass ($base)"
  fi
  echo "$line" >"$build/mutants/$id.result"
  echo "$line"
}

summary() {
  build=$1
  local ids id expected note line status killed=0 survived=0 equivalent=0 waived=0 other=0
  ids=$(awk -F'\t' '!/^#/ && $1 != "id" {print $1}' "$table")
  total=$(echo "$ids" | wc -w)
  for id in $ids; do
    expected=$(row_of "$id" | cut -f9)
    note=$(row_of "$id" | cut -f10)
    if [ -f "$build/mutants/$id.result" ]; then
      line=$(cat "$build/mutants/$id.result")
    else
      line="NOT-RUN $id"
    fi
    status=${line%% *}
    case "$status:$expected" in
      KILLED:*) killed=$((killed + 1)); echo "$line" ;;
      SURVIVED:EQUIVALENT)
        if bash "$here/prove_equivalent.sh" "$id" "$build" >"$build/mutants/$id.eqy.log" 2>&1; then
          equivalent=$((equivalent + 1)); echo "EQUIVALENT ${line#SURVIVED } (eqy: $note)"
        else
          other=$((other + 1)); echo "SURVIVED ${line#SURVIVED } (eqy proof failed, see $build/mutants/$id.eqy.log)"
        fi ;;
      SURVIVED:WAIVED) waived=$((waived + 1)); echo "WAIVED ${line#SURVIVED } ($note)" ;;
      SURVIVED:*) survived=$((survived + 1)); echo "$line" ;;
      *) other=$((other + 1)); echo "$line" ;;
    esac
  done
  echo "FIGURE mutants killed=$killed of $total survived=$survived equivalent=$equivalent" \
    "waived=$waived not_decided=$other (build errors, time-outs, baseline failures, no verdict)"
  [ $waived -le $waiver_limit ] || { echo "FAIL: $waived waivers, at most $waiver_limit"; exit 1; }
  [ $((killed + equivalent + waived)) -eq "$total" ] || { echo "FAIL: mutants not killed"; exit 1; }
  echo "mutants: all $total killed, proved equivalent or waived"
}

case "${1:-}" in
  run) run_one "$2" "$3" ;;
  judge) judge "$2" "$3" ;;
  summary) summary "$2" ;;
  *) echo "usage: $0 run ID BUILD | judge ID BUILD | summary BUILD"; exit 2 ;;
esac
