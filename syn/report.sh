#!/usr/bin/env bash
# Prints one line per run folder from the logs of syn/flow.sh, and fails on a
# missing log or figure, or on a figure that misses its target.
# usage: syn/report.sh synth|layout WORK...
set -euo pipefail

mode=$1
shift
status=0

# Figure "name" from a "name: value" line of a log
figure() {
  local value
  value=$(sed -n "s/^$2: //p" "$1" | tail -n 1)
  [[ -n $value ]] || { echo "error: no '$2' in $1" >&2; exit 1; }
  echo "$value"
}

negative() {
  awk "BEGIN { exit !(($1) < 0) }"
}

case $mode in
  synth)
    printf '%-16s %8s %6s %10s %8s  %s\n' run cells macros area_um2 slack_ps "worst path"
    for work in "$@"; do
      log=$work/sta.log
      [[ -f $log ]] || { echo "error: $log missing" >&2; exit 1; }
      cells=$(figure "$log" cells)
      macros=$(figure "$log" macros)
      area=$(figure "$log" area)
      worst=$(figure "$log" "worst path")
      slack=${worst%% *}
      [[ $slack =~ ^-?[0-9.]+$ ]] || { echo "error: no slack in $log" >&2; exit 1; }
      printf '%-16s %8s %6s %10s %8s  %s\n' "$(basename "$work")" "$cells" "$macros" "$area" \
        "$slack" "${worst#* }"
      if negative "$slack"; then status=1; fi
    done
    ;;

  layout)
    printf '%-20s %7s %10s %6s %9s %9s %9s %9s %5s %9s\n' run cells area_um2 util% \
      WC_setup WC_hold BC_setup BC_hold drc unrouted
    for work in "$@"; do
      log=$work/check.log
      [[ -f $log ]] || { echo "error: $log missing" >&2; exit 1; }
      design=$(figure "$log" design)
      metrics=$work/logs/asap7/$design/base/5_2_route.json
      [[ -f $metrics ]] || { echo "error: $metrics missing" >&2; exit 1; }
      drc=$(python3 -c 'import json, sys; print(json.load(open(sys.argv[1]))["detailedroute__route__drc_errors"])' \
        "$metrics") || { echo "error: no DRC count in $metrics" >&2; exit 1; }
      cells=$(figure "$log" cells)
      area=$(figure "$log" area)
      utilization=$(figure "$log" utilization)
      unrouted=$(figure "$log" "unrouted nets")
      slacks=()
      for check in "WC setup" "WC hold" "BC setup" "BC hold"; do
        slack=$(figure "$log" "$check slack")
        slacks+=("$slack")
      done
      printf '%-20s %7s %10s %6s %9s %9s %9s %9s %5s %9s\n' "$(basename "$work")" \
        "$cells" "$area" "$utilization" "${slacks[@]}" "$drc" "$unrouted"
      for slack in "${slacks[@]}"; do
        if negative "$slack"; then status=1; fi
      done
      [[ $drc -eq 0 && $unrouted -eq 0 ]] || status=1
    done
    ;;

  *)
    echo "error: unknown mode $mode" >&2
    exit 1
    ;;
esac

exit $status
