#!/usr/bin/env bash
# Layout figures of one unit against the targets: syn/layout_summary.sh REPORTS_DIR UNIT
set -u
dir=$1
unit=$2
summary=$dir/gx_summary.txt
failed=0

fail() {
  echo "FAIL $unit: $*"
  failed=1
}

value() {
  awk -v name="$1" '$1 == name { print $2; found = 1 } END { exit !found }' "$summary"
}

for file in gx_summary.txt gx_power.rpt gx_clear_arcs.rpt 5_route_drc.rpt; do
  [[ -e $dir/$file ]] || fail "report $file is missing"
done
[[ $failed -eq 0 ]] || exit 1

declare -A figure
for name in setup_wns_wc setup_tns_wc setup_wns_bc hold_wns_bc hold_wns_wc cells registers \
  macros area_um2 utilisation unplaced unrouted antenna_violations port_delays_set run_time_s; do
  if ! figure[$name]=$(value "$name") || [[ ! ${figure[$name]} =~ ^-?[0-9.e+-]+$ ]]; then
    fail "no figure $name"
    figure[$name]=NaN
  fi
done

# Worst path from rst_n through a clear or preset arc. Every path of the
# router and the local link ends in the mesh domain and is not timed.
figure[clear_arc_wns_wc]=$(value clear_arc_wns_wc)
case $unit in
  router | local_link) expected='^none$' ;;
  *) expected='^-?[0-9.e+-]+$' ;;
esac
[[ ${figure[clear_arc_wns_wc]} =~ $expected ]] ||
  fail "clear arc slack is '${figure[clear_arc_wns_wc]}', see gx_clear_arcs.rpt"

# Peak memory of synthesis and of the worst layout stage, where measured
figure[peak_mb]=$(awk '$1 ~ /_peak_mb$/ && $2 > peak { peak = $2 } END { print peak + 0 }' "$summary")
[[ ${figure[peak_mb]} == 0 ]] && figure[peak_mb]=unknown

# Each violation of the detailed router starts with its type
figure[drc]=$(grep -c 'violation type' "$dir/5_route_drc.rpt")
figure[power_w]=$(awk '$1 == "Total" && NF >= 5 { print $5; exit }' "$dir/gx_power.rpt")
[[ -n ${figure[power_w]} ]] || fail "no total in gx_power.rpt"

below_zero() {
  awk -v value="$1" 'BEGIN { exit !(value < 0) }'
}
for name in setup_wns_wc setup_wns_bc hold_wns_bc hold_wns_wc; do
  below_zero "${figure[$name]}" && fail "$name is ${figure[$name]} ps"
done
[[ ${figure[port_delays_set]} == 1 ]] || fail "ports without a minimum and a maximum delay, see gx_port_delays.rpt"
for name in unplaced unrouted antenna_violations drc; do
  [[ ${figure[$name]} == 0 ]] || fail "$name is ${figure[$name]}"
done

printf '%-12s %10s %10s %9s %8s %9s %9s %5s %6s %4s %4s %8s %6s %7s\n' unit setup_wns setup_tns \
  hold_wns cells registers area_um2 util macros drc ant power_w time_s peak_mb
printf '%-12s %10.1f %10.1f %9.1f %8s %9s %9s %5s %6s %4s %4s %8s %6s %7s\n' "$unit" \
  "${figure[setup_wns_wc]}" "${figure[setup_tns_wc]}" "${figure[hold_wns_bc]}" "${figure[cells]}" \
  "${figure[registers]}" "${figure[area_um2]}" "${figure[utilisation]}" "${figure[macros]}" \
  "${figure[drc]}" "${figure[antenna_violations]}" "${figure[power_w]}" "${figure[run_time_s]}" \
  "${figure[peak_mb]}"
echo "worst setup slack from rst_n through a clear or preset arc (ps): ${figure[clear_arc_wns_wc]}"
exit $failed
