#!/usr/bin/env bash
# usage: dv/gl/gl_verilator.sh NETLIST OUT_DIR NAME SEED BUDGET [plusargs...]
# one top-level test on a gate netlist of the small build under Verilator,
# from a random start state, with the testbench's port checks only; the
# accepted LLR beats go to OUT_DIR/NAME.llr
set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
netlist=$(realpath "$1")
out_dir=$(realpath -m "$2")
name=$3
seed=$4
budget=$5
shift 5
model=$out_dir/model
mkdir -p "$model/c"

# cell models
# The sequential cell file is replaced by the platform's dff.v, because
# Verilator has no sequential UDPs. The netlist uses only the DFFHQN flops
# that dff.v defines, and a missing cell stops the build.
cells="$FLOW_HOME/platforms/asap7/verilog/stdcell"
list=$model/gl_verilator.f
{
  echo "+define+MQR_BUILD_SMALL"
  echo "+incdir+$root/rtl"
  echo "+incdir+$root/dv/tb"
  echo "+incdir+$root/dv/model"
  echo "$root/rtl/mqr_defs.vh"
  for file in mqr_tb_pkg.sv mqr_tb_rx_driver.sv mqr_tb_axil.sv mqr_tb_llr_sink.sv mqr_monitors.sv tb_top.sv; do
    echo "$root/dv/tb/$file"
  done
  echo "$root/dv/gl/mqr_gl_llr_trace.sv"
  echo "$netlist"
  echo "-F $root/dv/macros/macros.f"
  ls "$cells"/*RVT*.v | grep -v _SEQ_
  echo "$cells/dff.v"
  echo "$cells/empty.v"
} >"$list"

# DPI sources, compiled as C99
cflags=("-I$root/dv/model" "-I$root/dv/tx")
objects=()
for source in "$root"/dv/tx/mqr_tx.c "$root"/dv/tx/mqr_tx_phy.c "$root"/dv/tx/mqr_tx_dpi.c \
  $(ls "$root"/dv/model/mqr_model_*.c | grep -v selftest); do
  object=$model/c/$(basename "$source" .c).o
  gcc -O2 "${cflags[@]}" -c "$source" -o "$object"
  objects+=("$object")
done

# build
start=$SECONDS
if ! verilator --binary --timing --top-module tb -Mdir "$model" --timescale 1ns/1ps \
  -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN --x-assign unique --x-initial unique -fno-dedup \
  --output-split 20000 --output-split-cfuncs 2000 --output-groups 0 \
  --build-jobs "${VERILATOR_JOBS:-2}" --MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O2" \
  -CFLAGS "${cflags[*]}" -LDFLAGS -lm -F "$list" "${objects[@]}" >"$model/build.log" 2>&1; then
  echo "verilator build failed, see $model/build.log" >&2
  exit 1
fi
echo "build: $((SECONDS - start)) s" >"$out_dir/$name.time"

# run
start=$SECONDS
status=0
"$model/Vtb" "+test=$name" "+seed=$seed" "+budget=$budget" "+llr_trace=$out_dir/$name.llr" "$@" +verilator+rand+reset+2 "+verilator+seed+$seed" \
  +verilator+error+limit+1000000 >"$out_dir/$name.log" 2>&1 || status=$?
echo "run: $((SECONDS - start)) s, exit $status" >>"$out_dir/$name.time"
cat "$out_dir/$name.time"
if grep -q "%Error" "$out_dir/$name.log"; then
  status=1
fi
grep -q "^TEST $name PASSED" "$out_dir/$name.log" && [ "$status" -eq 0 ]
