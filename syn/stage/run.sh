#!/usr/bin/env bash
# Synthesizes one level stage (jmd_level, full build, stage 15, the one with
# the most levels above) with the ORFS Yosys step and times the netlist with
# OpenSTA at the ASAP7 slow corner, ideal clock, no wire load.
# Usage, from anywhere: syn/stage/run.sh [work folder]
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
work=$(mkdir -p "${1:-$root/build/syn-stage}" && cd "${1:-$root/build/syn-stage}" && pwd)
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow}"
command -v sta > /dev/null || { echo "error: sta not found on PATH" >&2; exit 1; }

export TMPDIR=/tmp
export JMD_ROOT=$root
make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/stage/config.mk" \
  WORK_HOME="$work" NUM_CORES=2 synth > "$work/synth.log" 2>&1 \
  || { tail -n 40 "$work/synth.log"; echo "error: synthesis failed" >&2; exit 1; }

lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
STA_LIBS=""
for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SIMPLE_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib; do
  test -f "$lib_dir/asap7sc7p5t_$group" || { echo "error: missing $group" >&2; exit 1; }
  STA_LIBS="$STA_LIBS $lib_dir/asap7sc7p5t_$group"
done
export STA_LIBS
export STA_NETLIST=$work/results/asap7/jmd_stage/base/1_2_yosys.v
export STA_SDC=$root/syn/stage/stage.sdc
sta -no_init -exit "$root/syn/stage/sta.tcl" > "$work/sta.log" 2>&1 \
  || { tail -n 40 "$work/sta.log"; echo "error: sta failed" >&2; exit 1; }

slack=$(sed -n 's/^worst slack max \(-\?[0-9.]*\)$/\1/p' "$work/sta.log")
cells=$(sed -n 's/^cells: \([0-9]*\)$/\1/p' "$work/sta.log")
registers=$(sed -n 's/^registers: \([0-9]*\)$/\1/p' "$work/sta.log")
if [ -z "$slack" ] || [ -z "$cells" ] || [ -z "$registers" ]; then
  echo "error: sta report incomplete, see $work/sta.log" >&2
  exit 1
fi
echo "stage synthesis: $cells cells ($registers registers), worst setup slack $slack ps at 2500 ps"
awk -v s="$slack" 'BEGIN { exit !(s >= 0) }' || { echo "error: negative setup slack" >&2; exit 1; }
