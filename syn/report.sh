#!/usr/bin/env bash
# Prints one line per run folder from the logs of syn/flow.sh, and fails on a
# missing log or figure, or on a figure that misses its target.
# usage: syn/report.sh synth|layout|wire WORK...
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

  # Wire delay in ps of each kind of port path, one row per part and kind:
  # net and full wire of the worst path, the most net and the most full wire
  # on the worst path of any port, and the paths whose full wire is negative.
  # The largest of each kind over the parts follows.
  wire)
    kinds=(input output through)
    declare -A label=([input]="input to register" [output]="register to output" [through]="input to output")
    printf '%-20s %-8s %6s %10s %11s %9s %10s %8s\n' run kind paths worst_net worst_full \
      most_net most_full negative
    declare -A largest_net largest_full
    measured=()
    negatives=0
    for work in "$@"; do
      log=$work/wire.log
      [[ -f $log ]] || { echo "error: $log missing" >&2; status=1; continue; }
      part=${work##*/wire-}
      for kind in "${kinds[@]}"; do
        paths=$(figure "$log" "$kind paths")
        [[ $paths =~ ^[0-9]+$ ]] || { echo "error: no $kind path count in $log" >&2; exit 1; }
        if [[ $paths == 0 ]]; then
          printf '%-20s %-8s %6s %10s %11s %9s %10s %8s\n' "$part" "$kind" 0 - - - - -
          continue
        fi
        negative=$(figure "$log" "$kind negative")
        [[ $negative =~ ^[0-9]+$ ]] || { echo "error: no $kind negative count in $log" >&2; exit 1; }
        row=()
        for line in worst "most net" "most full"; do
          entry=$(figure "$log" "$kind $line")
          [[ $entry =~ ^(-?[0-9]+\.[0-9])\ net\ (-?[0-9]+\.[0-9])\ full\  ]] \
            || { echo "error: no wire figures for $kind $line in $log" >&2; exit 1; }
          row+=("${BASH_REMATCH[1]}" "${BASH_REMATCH[2]}")
          case $line in
            "most net")
              net=${BASH_REMATCH[1]}
              if [[ -z ${largest_net[$kind]:-} ]] || awk "BEGIN { exit !($net > ${largest_net[$kind]%% *}) }"; then
                largest_net[$kind]="$net $part ${entry#* full * slack }"
              fi
              ;;
            "most full")
              full=${BASH_REMATCH[2]}
              if [[ -z ${largest_full[$kind]:-} ]] || awk "BEGIN { exit !($full > ${largest_full[$kind]%% *}) }"; then
                largest_full[$kind]="$full $part ${entry#* full * slack }"
              fi
              ;;
          esac
        done
        printf '%-20s %-8s %6s %10s %11s %9s %10s %8s\n' "$part" "$kind" "$paths" "${row[0]}" \
          "${row[1]}" "${row[2]}" "${row[5]}" "$negative"
        if [[ $negative != 0 ]]; then
          echo "warning: $part has $negative $kind paths whose full wire is negative, see $log" >&2
          negatives=$((negatives + negative))
        fi
      done
      measured+=("$part")
    done
    echo "parts measured: ${#measured[@]} of $#, ${measured[*]:-none}"
    for kind in "${kinds[@]}"; do
      echo "largest ${label[$kind]} net wire: ${largest_net[$kind]:-none}"
      echo "largest ${label[$kind]} full wire: ${largest_full[$kind]:-none}"
    done
    echo "paths with negative full wire: $negatives"
    ;;

  *)
    echo "error: unknown mode $mode" >&2
    exit 1
    ;;
esac

exit $status
