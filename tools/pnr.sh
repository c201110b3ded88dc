#!/usr/bin/env bash
# usage: tools/pnr.sh OUT_DIR [UNIT ...]
# checks the port budgets of the SDC against the top, runs tools/pnr_unit.sh on
# the units of syn/pnr_units.txt (or those named), PNR_JOBS at a time, then
# tools/pnr_report.py over all of them
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
out_dir=$(realpath -m "$1")
shift
jobs=${PNR_JOBS:-2}
mkdir -p "$out_dir"

python3 "$root/syn/pnr_budget_check.py" >"$out_dir/budget_check.txt" 2>&1 || {
  cat "$out_dir/budget_check.txt"
  exit 1
}

selected=" $* "
units=()
while read -r unit parameters; do
  case $unit in "" | "#"*) continue ;; esac
  if [ "$selected" = "  " ] || [[ $selected == *" $unit "* ]]; then
    units+=("$unit")
    echo "$unit $parameters" >"$out_dir/$unit.parameters"
  fi
done <"$root/syn/pnr_units.txt"

# no folder of an earlier run is left to be read
for unit in "${units[@]}"; do
  rm -rf "${out_dir:?}/$unit" "$out_dir/$unit.out"
done

printf '%s\n' "${units[@]}" | xargs -P "$jobs" -I {} sh -c \
  '"$1/tools/pnr_unit.sh" "$2" "$3/$2" $(cut -d" " -f2- "$3/$2.parameters") >"$3/$2.out" 2>&1' \
  sh "$root" {} "$out_dir"
runs=$?

# the run fails where a unit failed or was never started
python3 "$root/tools/pnr_report.py" "$out_dir" "${units[@]}"
report=$?
[ "$runs" = 0 ] && [ "$report" = 0 ]
