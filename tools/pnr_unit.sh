#!/usr/bin/env bash
# usage: tools/pnr_unit.sh UNIT OUT_DIR [NAME=VALUE ...]
# synthesis of one unit at the given parameters, then the layout flow under
# laypnr, then eqcheck of the routed netlist against the RTL
set -u
unit=$1
out_dir=$(realpath -m "$2")
shift 2
parameters="$*"

root=$(cd "$(dirname "$0")/.." && pwd)
cores=${PNR_CORES:-4}
platform=$FLOW_HOME/platforms/asap7
macros="fakeram7_2048x39 fakeram7_256x32 fakeram7_128x64 fakeram7_256x256 fakeram_256x128 fakeram_256x64 fakeram7_64x256 fakeregfile_128x64 fakeregfile_32x46"

mkdir -p "$out_dir"
cd "$out_dir" || exit 1
rm -rf synth stages flow check
status=0

# the sources and constraints that this run read
(cd "$root" && sha256sum rtl/*.v rtl/*.vh syn/*) >rtl.sha256

# synthesis
start=$(date +%s)
SYNTH_PARAMETERS="$parameters" SYNTH_STAGES="$out_dir/stages" TMPDIR=/tmp \
  gatesyn "$root/tools/synth.tcl" "$unit" "$out_dir/synth" 2 >synth.log 2>&1
synth_rc=$?
echo "synth_rc $synth_rc seconds $(($(date +%s) - start))" >times.txt

# layout; PNR_TARGET=route_only stops after the final report and leaves out
# the merge of the GDS
start=$(date +%s)
target=finish
if [ "${PNR_TARGET:-}" = route_only ]; then
  target=$out_dir/flow/results/asap7/$unit/base/6_final.v
fi
if [ -f "synth/$unit.v" ]; then
  make -f "$FLOW_HOME/Makefile" "$target" \
    DESIGN_CONFIG="$root/syn/config.mk" \
    WORK_HOME="$out_dir/flow" \
    DESIGN_NAME="$unit" \
    SYNTH_NETLIST_FILES="$out_dir/synth/$unit.v" \
    OPENROAD_EXE="$(command -v laypnr)" \
    POST_FINAL_REPORT_TCL="$root/tools/pnr_signoff.tcl" \
    NUM_CORES="$cores" \
    >flow.log 2>&1
  flow_rc=$?
else
  flow_rc=1
fi
echo "flow_rc $flow_rc seconds $(($(date +%s) - start))" >>times.txt

# equivalence of the routed netlist, inputs one folder below the run folder
start=$(date +%s)
routed=flow/results/asap7/$unit/base/6_final.v
eq_rc=5
if [ -f "$routed" ]; then
  mkdir -p check/in
  cp "$routed" check/in/routed.v
  for lib in "$FLOW_HOME"/platforms/asap7/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*; do
    case $lib in *.gz) zcat "$lib" >"check/in/$(basename "${lib%.gz}")" ;; *) cp "$lib" check/in/ ;; esac
  done
  for macro in $macros; do
    cp "$platform/lib/NLDM/$macro.lib" check/in/
  done
  macro_args=""
  for macro in $macros; do
    macro_args="$macro_args --lib check/in/$macro.lib"
  done
  param_args=""
  for assignment in $parameters; do
    param_args="$param_args -G $assignment"
  done
  # shellcheck disable=SC2086
  gatesyn ref --top "$unit" $param_args -I "$root/rtl" -y "$root/rtl" $macro_args \
    --ignore-assertions --findings check/in/findings.txt -o check/in/ref.v \
    "$root/rtl/$unit.v" >check/ref.log 2>&1
  cp -r stages check/in/stages 2>/dev/null
  {
    echo "input_paths:"
    echo "  - ['in/ref.v', 'in/ref.v.boxes']"
    echo "  - ['in/routed.v', 'in/ref.v.boxes']"
    echo "verilog_design1_top: '$unit'"
    echo "verilog_design2_top: '$unit'"
    printf "liberty_files: ["
    first=1
    for lib in check/in/*.lib; do
      [ $first = 1 ] || printf ", "
      printf "'in/%s'" "$(basename "$lib")"
      first=0
    done
    echo "]"
    echo "mode: replace"
    echo "golden_x: free"
    echo "coarse_cells: true"
    echo "clock: ['clk']"
    echo "hints: ['in/stages']"
    echo "budget_wall_s: ${EQ_BUDGET_S:-1800}"
    echo "report_json: 'report.json'"
    echo "log_file: 'eqcheck.log'"
  } >check/job.yaml
  (cd check && eqcheck --config job.yaml >run.log 2>&1)
  eq_rc=$?
fi
echo "eq_rc $eq_rc seconds $(($(date +%s) - start))" >>times.txt
cat times.txt

[ "$flow_rc" = 0 ] || status=1
[ "$eq_rc" = 0 ] || status=1
exit $status
