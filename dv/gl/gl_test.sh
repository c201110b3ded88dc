#!/usr/bin/env bash
# usage: dv/gl/gl_test.sh NETLIST OUT_DIR NAME SEED BUDGET
# one top-level test on the RTL of the small build and on its gate netlist,
# each with its own verdict, then the accepted LLR beats of both compared
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
netlist=$(realpath "$1")
out_dir=$(realpath -m "$2")
name=$3
seed=$4
budget=$5
mkdir -p "$out_dir/rtl" "$out_dir/netlist"
sim_tb=${SIM_TB:-$root/tools/sim_tb.sh}
gl_sim=${GL_SIM:-$root/tools/gl_sim.sh}
model_sources=$(ls "$root"/dv/model/mqr_model_*.c | grep -v selftest)
status=0

# RTL, with the unit monitors
start=$SECONDS
# shellcheck disable=SC2086
"$sim_tb" "$out_dir/rtl/$name.log" "$root/dv/tb/tb_small.f" "$seed" \
  "$root/dv/tx/mqr_tx.c" "$root/dv/tx/mqr_tx_phy.c" "$root/dv/tx/mqr_tx_dpi.c" $model_sources \
  "$root/dv/gl/mqr_gl_llr_trace.sv" "+test=$name" "+seed=$seed" "+budget=$budget" \
  "+llr_trace=$out_dir/rtl/$name.llr" || status=1
grep -q "^TEST $name PASSED" "$out_dir/rtl/$name.log" || status=1
echo "rtl: $((SECONDS - start)) s, status $status" >"$out_dir/$name.time"

# netlist, from X
start=$SECONDS
netlist_status=0
"$gl_sim" "$netlist" "$out_dir/netlist" test "$name" "$seed" "$budget" \
  "+llr_trace=$out_dir/netlist/$name.llr" || netlist_status=1
echo "netlist: $((SECONDS - start)) s, status $netlist_status" >>"$out_dir/$name.time"
[ "$netlist_status" = 0 ] || status=1

# the same beats in the same order, and at least one
if [ -s "$out_dir/rtl/$name.llr" ] && cmp -s "$out_dir/rtl/$name.llr" "$out_dir/netlist/$name.llr"; then
  echo "llr: $(wc -l <"$out_dir/rtl/$name.llr") beats equal" >>"$out_dir/$name.time"
else
  echo "llr: beats differ or missing" >>"$out_dir/$name.time"
  status=1
fi
cat "$out_dir/$name.time"
exit $status
