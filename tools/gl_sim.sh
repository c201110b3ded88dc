#!/usr/bin/env bash
# usage: tools/gl_sim.sh NETLIST OUT_DIR reset
#        tools/gl_sim.sh NETLIST OUT_DIR test NAME SEED BUDGET
# runs a gate netlist of the small build in Poppy from X, with the kit's cell
# models and no timing checks
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
netlist=$(realpath "$1")
out_dir=$(realpath -m "$2")
mode=$3
shift 3
mkdir -p "$out_dir"

cells="$FLOW_HOME/platforms/asap7/verilog/stdcell"
list="$out_dir/gl_$mode.f"
{
  echo "+define+MQR_BUILD_SMALL"
  echo "+incdir+$root/rtl"
  echo "+incdir+$root/dv/tb"
  echo "+incdir+$root/dv/model"
  echo "$netlist"
  # the testbench takes the project's macros from the RTL's definitions
  echo "$root/rtl/mqr_defs.vh"
  ls "$cells"/*RVT*.v "$cells/empty.v"
  echo "-F $root/dv/macros/macros.f"
} >"$list"

case $mode in
reset)
  echo "$root/dv/gl/tb_reset.sv" >>"$list"
  "$root/tools/sim_run.sh" "$out_dir/reset.log" "$list" tb_reset 1 -nospecify "$@" || true
  grep -q "^TEST reset_known PASSED" "$out_dir/reset.log"
  ;;
test)
  name=$1
  seed=$2
  budget=$3
  shift 3
  for file in mqr_tb_pkg.sv mqr_tb_rx_driver.sv mqr_tb_axil.sv mqr_tb_llr_sink.sv mqr_monitors.sv tb_top.sv; do
    echo "$root/dv/tb/$file" >>"$list"
  done
  echo "$root/dv/gl/mqr_gl_llr_trace.sv" >>"$list"
  tx_sources="$root/dv/tx/mqr_tx.c $root/dv/tx/mqr_tx_phy.c $root/dv/tx/mqr_tx_dpi.c"
  model_sources=$(ls "$root"/dv/model/mqr_model_*.c | grep -v selftest)
  # shellcheck disable=SC2086
  "$root/tools/sim_run.sh" "$out_dir/$name.log" "$list" tb "$seed" -nospecify \
    $tx_sources $model_sources "+test=$name" "+seed=$seed" "+budget=$budget" "$@" || true
  grep -q "^TEST $name PASSED" "$out_dir/$name.log"
  ;;
*)
  echo "unknown mode $mode" >&2
  exit 2
  ;;
esac
