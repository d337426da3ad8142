#!/usr/bin/env bash
# Runs one design through the OpenROAD flow with syn/config.mk.
# usage, from the repository root:
#   syn/flow.sh synth|sta|layout|whole WORK DESIGN LIST.f [PARAMS] [BLACKBOXES]
#   syn/flow.sh wire WORK DESIGN LIST.f LAYOUT
set -euo pipefail

mode=$1
work=$2
design=$3
list=$4
params=${5:-}
blackboxes=${6:-}

syn_dir=$(pwd)/syn
cores=${SYN_CORES:-2}

fail() {
  echo "error: $design: $*" >&2
  exit 1
}

# Tools
[[ -n ${FLOW_HOME:-} && -f $FLOW_HOME/Makefile ]] || fail "FLOW_HOME must name the OpenROAD flow"
for tool in yosys openroad sta; do
  command -v $tool > /dev/null || fail "$tool not found on PATH"
done

# Sources
# The flow does not track the config or the SDC, so every run starts afresh.
mkdir -p "$work"
work=$(cd "$work" && pwd)
if [[ $mode == synth || $mode == layout ]]; then
  rm -rf "$work"/{logs,objects,reports,results} "$work"/*.log
fi
files=$("$syn_dir/flist.sh" files "$list") || fail "sources incomplete"
defines=$("$syn_dir/flist.sh" defines "$list")

flow() {
  env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL TMPDIR=/tmp \
    make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$syn_dir/config.mk" \
    WORK_HOME="$work" NUM_CORES="$cores" \
    JMD_DESIGN="$design" JMD_FILES="$(echo $files)" JMD_DEFINES="$(echo $defines)" \
    JMD_PARAMS="$params" JMD_BLACKBOXES="$blackboxes" JMD_SYN_DIR="$syn_dir" "$@"
}

# Slow-corner timing of the netlist. The glue netlist gives its units'
# parameters, which OpenSTA cannot read, so they are dropped and the units
# are linked as black boxes.
netlist=$work/results/asap7/$design/base/1_2_yosys.v
timing() {
  local libs sta_netlist=$netlist
  libs=$(flow print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')
  [[ -n $libs ]] || fail "no slow corner libraries"
  [[ -f $netlist ]] || fail "$netlist missing"
  if [[ -n $blackboxes ]]; then
    sta_netlist=$work/glue.v
    perl -0pe 's/#\(\s*(?:\.\w+\([^()]*\)\s*,?\s*)*\)//g' "$netlist" > "$sta_netlist"
  fi
  JMD_LIBS="$libs" JMD_NETLIST=$sta_netlist JMD_DESIGN=$design JMD_SDC=$syn_dir/constraint.sdc \
    sta -no_init -no_splash -exit "$syn_dir/synth_sta.tcl" > "$work/sta.log" 2>&1 \
    || fail "OpenSTA failed, see $work/sta.log"
}

# Both corners on a stitched netlist, WORK/DESIGN.v. syn/top_sta.tcl gives
# the verdict, and the run also fails on a missing or unreadable result line.
whole_timing() {
  local wc_libs bc_libs lib check line slack status=0
  local whole_netlist=$work/$design.v log=$work/top_sta.log
  wc_libs=$(flow print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')
  bc_libs=$(flow print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p')
  [[ -n $wc_libs && -n $bc_libs ]] || fail "no corner libraries"
  for lib in $wc_libs $bc_libs; do
    [[ -f $lib ]] || fail "$lib missing"
  done
  [[ -f $whole_netlist ]] || fail "$whole_netlist missing"
  JMD_WC_LIBS="$wc_libs" JMD_BC_LIBS="$bc_libs" JMD_NETLIST=$whole_netlist JMD_DESIGN=$design \
    JMD_SDC=$syn_dir/constraint.sdc \
    sta -no_init -no_splash -exit "$syn_dir/top_sta.tcl" > "$log" 2>&1 \
    || fail "OpenSTA failed, see $log"
  for check in "wire margin" "further crossing" "hold budget" "setup all" "setup crossing" \
    "hold all" "hold crossing"; do
    line=$(grep -m 1 "^$check: " "$log") || { echo "error: no $check line in $log" >&2; status=1; continue; }
    echo "$line"
    slack=${line#"$check: "}
    slack=${slack%% *}
    # A netlist of one part has no crossing path
    if [[ $check == *crossing && $slack == none ]]; then
      continue
    fi
    if [[ ! $slack =~ ^-?[0-9]+\.[0-9]+$ ]]; then
      echo "error: no figure in the $check line" >&2
      status=1
    fi
  done
  for check in "setup all charged" "hold crossing failures" "hold failures left to the layouts"; do
    grep -q "^$check: " "$log" || { echo "error: no $check line in $log" >&2; status=1; }
  done
  grep -E "^(setup (all|crossing|through [0-9]+) charged|hold crossing failures|hold earliest launch|hold failures left to the layouts): " "$log" || true
  line=$(grep -m 1 "^result: " "$log") || { echo "error: no result line in $log" >&2; status=1; }
  echo "$line"
  [[ $line == "result: pass" ]] || status=1
  [[ $status == 0 ]] || fail "timing not met or not complete, see $log"
}

case $mode in
  synth)
    flow "$netlist" > "$work/flow.log" 2>&1 || fail "synthesis failed, see $work/flow.log"
    timing
    ;;

  sta)
    timing
    ;;

  whole)
    whole_timing
    ;;

  layout)
    flow finish > "$work/flow.log" 2>&1 || fail "flow failed, see $work/flow.log"
    flow run RUN_SCRIPT="$syn_dir/layout_check.tcl" RUN_LOG_NAME_STEM=check \
      > "$work/check.log" 2>&1 || fail "layout check failed, see $work/check.log"
    ;;

  # Wire delay on the port paths of the finished layout in folder LAYOUT,
  # which is only read. The log and the flow's own files go to WORK.
  wire)
    layout=$params
    rm -f "$work/wire.log"
    [[ -n $layout && -f $layout/check.log ]] || fail "no finished layout in '$layout'"
    results=$(cd "$layout" && pwd)/results/asap7/$design/base
    for file in 6_final.odb 6_final.sdc 6_final.spef; do
      [[ -f $results/$file ]] || fail "$results/$file missing"
    done
    flow run RUN_SCRIPT="$syn_dir/wire_share.tcl" RUN_LOG_NAME_STEM=wire RESULTS_DIR="$results" \
      > "$work/wire.log" 2>&1 || fail "wire share failed, see $work/wire.log"
    ! grep -q "STA-1555" "$work/wire.log" || fail "a library of the bare scene is missing, see $work/wire.log"
    ;;

  *)
    fail "unknown mode $mode"
    ;;
esac
