#!/usr/bin/env bash
# Sign-off table of the layout pieces: pnr_check.sh WORK_HOME PIECE...
# Exits non-zero when a piece misses a figure or a report it needs is missing.
set -u

work=$1
shift
status=0
columns="%-20s %7s %9s %14s %14s %14s %14s %5s %8s %s\n"

printf "$columns" piece cells area_um2 "WC setup ws/tns" "WC hold ws/tns" \
  "BC setup ws/tns" "BC hold ws/tns" drc unrouted result

for unit in "$@"; do
  summary=$work/reports/asap7/$unit/base/6_bv_summary.rpt
  route_log=$work/logs/asap7/$unit/base/5_2_route.log
  problems=()

  # Summary written by syn/corner_report.tcl
  # A piece that stopped after global routing shows its figures from there.
  declare -A fig=()
  if [[ ! -s $summary && -s ${summary/6_bv/5_1_bv} ]]; then
    summary=${summary/6_bv/5_1_bv}
    problems+=("stopped after global route")
  fi
  if [[ -s $summary ]]; then
    while read -r key value; do
      fig[$key]=$value
    done < "$summary"
  else
    problems+=("no $summary")
  fi

  keys="cells area_um2"
  [[ $summary == *5_1_bv* ]] || keys+=" unrouted"
  for corner in WC BC; do
    for check in setup hold; do
      keys+=" ${corner}_${check}_ws ${corner}_${check}_tns"
    done
  done
  for key in $keys; do
    if [[ ! ${fig[$key]:-} =~ ^-?[0-9]+(\.[0-9]+)?$ ]]; then
      [[ -s $summary ]] && problems+=("$key unreadable")
      fig[$key]=?
    fi
  done

  # Router violations after the last iteration
  drc=?
  if [[ $summary == *5_1_bv* ]]; then
    drc=-
  elif [[ -s $route_log ]]; then
    # The router ends the line with a period
    drc=$(grep -E "Number of violations = [0-9]+" "$route_log" | tail -1 |
      sed -nE 's/.*Number of violations = ([0-9]+)\.?\s*$/\1/p')
    [[ -n $drc ]] || { drc=?; problems+=("no violation count in $route_log"); }
  else
    problems+=("no $route_log")
  fi

  # Limits
  for corner in WC BC; do
    for check in setup hold; do
      for measure in ws tns; do
        value=${fig[${corner}_${check}_${measure}]}
        if [[ $value != "?" ]] && awk -v v="$value" 'BEGIN { exit !(v < 0) }'; then
          problems+=("$corner $check $measure $value")
        fi
      done
    done
  done
  [[ $drc == [?-] || $drc -eq 0 ]] || problems+=("$drc router violations")
  fig[unrouted]=${fig[unrouted]:--}
  [[ ${fig[unrouted]} == [?-] || ${fig[unrouted]} -eq 0 ]] || problems+=("${fig[unrouted]} unrouted nets")

  if ((${#problems[@]})); then
    result="FAIL: $(IFS=,; echo "${problems[*]}")"
    status=1
  else
    result=pass
  fi
  printf "$columns" "$unit" "${fig[cells]}" "${fig[area_um2]}" \
    "${fig[WC_setup_ws]}/${fig[WC_setup_tns]}" "${fig[WC_hold_ws]}/${fig[WC_hold_tns]}" \
    "${fig[BC_setup_ws]}/${fig[BC_setup_tns]}" "${fig[BC_hold_ws]}/${fig[BC_hold_tns]}" \
    "$drc" "${fig[unrouted]}" "$result"
  unset fig
done

exit $status
