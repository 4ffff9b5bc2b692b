#!/usr/bin/env bash
# Sign-off of a finished OpenROAD flow run on sky130hd, from the flow's final results only:
# OpenSTA times the routed netlist with its extracted parasitics and propagated clocks (as the
# flow's final report does) at both corners, for the worst setup slack at the slow corner and
# the worst hold slack at the fast corner, since the flow's final report gives only the worst
# over both corners; the detailed router's own metrics give the DRC count and the final antenna
# check. A missing file, a failed OpenSTA run or a figure that does not parse fails, as do a
# negative slack, a DRC and an antenna violation. The work folder is only read.
set -u
work=$1 out=$2 design=$3 top=$4 sdc=$5 slow_lib=$6 fast_lib=$7
results=$work/results/sky130hd/$design/base
route_metrics=$work/logs/sky130hd/$design/base/5_2_route.json
reports=$work/reports/sky130hd/$design/base
status=0

for file in "$results/6_final.v" "$results/6_final.spef" "$route_metrics" "$sdc" "$slow_lib" \
  "$fast_lib"; do
  [ -s "$file" ] || { echo "FAIL: $file missing or empty"; exit 1; }
done
mkdir -p "$out"

cat > "$out/sta_corners.tcl" <<EOF
define_corners slow fast
read_liberty -corner slow $slow_lib
read_liberty -corner fast $fast_lib
read_verilog $results/6_final.v
link_design $top
read_sdc $sdc
set_propagated_clock [all_clocks]
read_spef $results/6_final.spef
report_parasitic_annotation
report_checks -path_delay max -scenes slow -format slack_only -digits 3 > $out/setup_slow.rpt
report_checks -path_delay min -scenes fast -format slack_only -digits 3 > $out/hold_fast.rpt
report_checks -path_delay max -scenes slow -format full_clock_expanded -digits 3 \
  > $out/setup_slow_path.rpt
report_checks -path_delay min -scenes fast -format full_clock_expanded -digits 3 \
  > $out/hold_fast_path.rpt
EOF
rm -f "$out/setup_slow.rpt" "$out/hold_fast.rpt" "$out/setup_slow_path.rpt" \
  "$out/hold_fast_path.rpt"
sta -no_splash -exit "$out/sta_corners.tcl" > "$out/sta_corners.log" 2>&1 ||
  { tail -20 "$out/sta_corners.log"; echo "FAIL: OpenSTA (log $out/sta_corners.log)"; status=1; }
grep -E "unannotated drivers" "$out/sta_corners.log" | sed 's/^/sta parasitics: /'

# The least slack over the path groups of a slack_only table; nothing when a row does not parse
worst_slack() {
  awk '/^-+$/ { table = 1; next }
    /^$/ { table = 0; next }
    table { if (NF == 2 && $2 ~ /^-?[0-9]+\.[0-9]+$/) {
        rows++; if (rows == 1 || $2 + 0 < least) least = $2 + 0 } else bad = 1 }
    END { if (rows && !bad) printf "%.3f\n", least }' "$1" 2>/dev/null
}

judge_slack() {
  local name=$1 report=$2 slack
  slack=$(worst_slack "$report")
  if [ -z "$slack" ]; then
    echo "FAIL: $name: no parsable slack in $report"; status=1; return
  fi
  echo "FIGURE pnr $name=$slack ns target>=0 from OpenSTA on 6_final.v and 6_final.spef," \
    "report $report"
  awk -v s="$slack" 'BEGIN { exit !(s >= 0) }' || { echo "FAIL: $name $slack ns"; status=1; }
}
judge_slack setup_slack_slow "$out/setup_slow.rpt"
judge_slack hold_slack_fast "$out/hold_fast.rpt"

# jq keeps the last of a repeated key: the router's and the antenna check's final figures
judge_count() {
  local name=$1 metric=$2 details=$3 count
  count=$(jq -r --arg key "$metric" '.[$key] | numbers' "$route_metrics" 2>/dev/null) || count=
  if ! [[ "$count" =~ ^[0-9]+$ ]]; then
    echo "FAIL: $name: no parsable $metric in $route_metrics"; status=1; return
  fi
  echo "FIGURE pnr $name=$count target=0 from $metric in $route_metrics, details $details"
  [ "$count" -eq 0 ] || { echo "FAIL: $name $count"; status=1; }
}
judge_count drc_errors detailedroute__route__drc_errors "$reports/5_route_drc.rpt"
judge_count antenna_violating_nets detailedroute__antenna__violating__nets \
  "$reports/drt_antennas.log"
judge_count antenna_violating_pins detailedroute__antenna__violating__pins \
  "$reports/drt_antennas.log"

if [ $status -eq 0 ]; then
  echo "pnr_check: PASS $work (setup at slow, hold at fast, 0 DRC, 0 antenna violations)"
else
  echo "FAIL: pnr_check $work"
fi
exit $status
