#!/usr/bin/env bash
# Runs one design through the OpenROAD flow with syn/config.mk.
# usage, from the repository root:
#   syn/flow.sh synth|sta|layout|connect WORK DESIGN LIST.f [PARAMS] [BLACKBOXES]
#   syn/flow.sh routed WORK DESIGN LIST.f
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
if [[ $mode == synth || $mode == layout || $mode == connect ]]; then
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

# Both corners on the stitched routed netlist WORK/DESIGN.v, whose parts and
# their parasitics WORK/DESIGN.parts lists. syn/top_sta.tcl gives the
# verdict. The run also fails on a missing result line and on any warning
# that does not come from reading the libraries (a line of a Liberty file, or
# an arc that one corner lacks), such as a SPEF line that names no net or
# pin of the netlist.
routed_timing() {
  local wc_libs bc_libs lib check line warnings status=0
  local netlist=$work/$design.v parts=$work/$design.parts log=$work/top_sta.log
  wc_libs=$(flow print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')
  bc_libs=$(flow print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p')
  [[ -n $wc_libs && -n $bc_libs ]] || fail "no corner libraries"
  for lib in $wc_libs $bc_libs; do
    [[ -f $lib ]] || fail "$lib missing"
  done
  [[ -f $netlist ]] || fail "$netlist missing"
  [[ -f $parts ]] || fail "$parts missing"
  JMD_WC_LIBS="$wc_libs" JMD_BC_LIBS="$bc_libs" JMD_NETLIST=$netlist JMD_PARTS=$parts \
    JMD_DESIGN=$design JMD_SDC=$syn_dir/constraint.sdc \
    sta -no_init -no_splash -exit "$syn_dir/top_sta.tcl" > "$log" 2>&1 \
    || fail "OpenSTA failed, see $log"
  warnings=$(grep -E "^(Warning|Error)" "$log" | grep -v -E "\.lib(\.gz)? line [0-9]+|^Warning 1111: cell " || true)
  if [[ -n $warnings ]]; then
    printf '%s\n' "$warnings" | sed -n 1,5p >&2
    echo "error: $(printf '%s\n' "$warnings" | wc -l) warnings in $log" >&2
    status=1
  fi
  for check in "parts" "part instances" "wire between parts" "boundary nets" \
    "setup all" "setup crossing" "hold all" "hold crossing" \
    "setup failing endpoints" "hold failing endpoints"; do
    line=$(grep -m 1 "^$check: " "$log") || { echo "error: no $check line in $log" >&2; status=1; continue; }
    echo "$line"
  done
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

  # Synthesis alone, for a unit that only connects its children. Without a
  # flip-flop the SDC has no reference for its port delays, so it is not timed.
  connect)
    flow "$netlist" > "$work/flow.log" 2>&1 || fail "synthesis failed, see $work/flow.log"
    ;;

  routed)
    routed_timing
    ;;

  layout)
    flow finish > "$work/flow.log" 2>&1 || fail "flow failed, see $work/flow.log"
    flow run RUN_SCRIPT="$syn_dir/layout_check.tcl" RUN_LOG_NAME_STEM=check \
      > "$work/check.log" 2>&1 || fail "layout check failed, see $work/check.log"
    ;;

  *)
    fail "unknown mode $mode"
    ;;
esac
