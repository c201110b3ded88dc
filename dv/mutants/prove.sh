#!/usr/bin/env bash
# usage: dv/mutants/prove.sh [ID...]
# equivalence check of mutant rows against the unmodified module, by default
# of every row whose status claims equivalence; one line per row: proved
# equivalent, not equivalent or undecided, and only a proof passes
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
template=$root/dv/mutants/prove.eqy
out=${BUILD_DIR:-$root/build}/prove
limit=${PROVE_LIMIT:-1800}
depth=${PROVE_DEPTH:-20}
builds="small large"

# shellcheck source=dv/mutants/apply.sh
. "$root/dv/mutants/apply.sh"

if [ $# -eq 0 ]; then
    set -- $(awk -F'\t' 'NR > 2 && NF == 10 && $10 ~ /^equivalent/ { print $1 }' "$table")
fi
for tool in yosys eqy sby yosys-abc python3; do
    if ! command -v "$tool" >/dev/null; then
        echo "$tool not found, no row can be proved"
        exit 1
    fi
done

# seconds left of the row's limit, at least one
left() {
    local rest=$((deadline - $(date +%s)))
    [ "$rest" -lt 1 ] && rest=1
    echo "$rest"
}

# variants of a module in one build, one per parameter set, from the
# elaborated build top
variants() {
    local dir=$1 build=$2 module=$3 files
    files=$(grep -v '^+' "$dir/gold/mqr_rx_$build.f" | sed "s|^|$dir/gold/|" | tr '\n' ' ')
    cat >"$dir/list_$build.ys" <<EOF
read_verilog -sv -I$dir/gold $files
read_verilog -sv -lib $dir/macros/fake*.v
hierarchy -top mqr_rx_$build
tee -q -o $dir/modules_$build.txt ls
EOF
    yosys -ql "$dir/list_$build.log" "$dir/list_$build.ys" 2>/dev/null || return 1
    awk -v module="$module" '$1 == module || $1 ~ ("\\\\" module "(\\\\|$)") { print $1 }' \
        "$dir/modules_$build.txt"
}

# one variant of the module, from the gold or gate copy, as RTLIL with the
# module renamed; macros stay black boxes
extract() {
    local dir=$1 side=$2 build=$3 variant=$4 work=$5 files
    files=$(grep -v '^+' "$dir/$side/mqr_rx_$build.f" | sed "s|^|$dir/$side/|" | tr '\n' ' ')
    cat >"$work/$side.ys" <<EOF
read_verilog -sv -I$dir/$side $files
read_verilog -sv -lib $dir/macros/fake*.v
hierarchy -top mqr_rx_$build
hierarchy -top $variant
rename -top mqr_prove_target
proc
write_rtlil $work/$side.target.il
write_json $work/$side.target.json
EOF
    yosys -ql "$work/$side.extract.log" "$work/$side.ys" 2>/dev/null
}

# the whole-module stage wraps the module so that reset is asserted in the
# first cycle and outputs are compared from the second on
write_wrapper() {
    python3 - "$1/gold.target.json" "$1/wrapper.v" "$1/ports.txt" <<'PY'
import json, sys
module = json.load(open(sys.argv[1]))["modules"]["mqr_prove_target"]
ports = module["ports"]
if "clk" not in ports or "rst_n" not in ports:
    sys.exit("no clk or rst_n port")
decls, conns, masks = [], [], []
for name, port in ports.items():
    width = len(port["bits"])
    range_text = "[%d:0] " % (width - 1) if width > 1 else ""
    decls.append("    %s wire %s%s" % (port["direction"], range_text, name))
    if name == "rst_n":
        conns.append("      .rst_n(rst_n && started_reg)")
    elif port["direction"] == "output":
        masks.append("  wire %s%s_raw;" % (range_text, name))
        masks.append("  assign %s = started_reg ? %s_raw : {%d{1'b0}};" % (name, name, width))
        conns.append("      .%s(%s_raw)" % (name, name))
    else:
        conns.append("      .%s(%s)" % (name, name))
with open(sys.argv[2], "w") as handle:
    handle.write("module mqr_prove_top (\n%s\n);\n" % ",\n".join(decls))
    handle.write("  reg started_reg = 1'b0;\n")
    handle.write("  always @(posedge clk) started_reg <= 1'b1;\n")
    handle.write("\n".join(masks) + "\n")
    handle.write("  mqr_prove_target u_target (\n%s\n  );\n" % ",\n".join(conns))
    handle.write("endmodule\n")
with open(sys.argv[3], "w") as handle:
    handle.write("\n".join(ports) + "\n")
PY
}

# flattened netlists of one stage: the module alone, or inside the wrapper
build_stage() {
    local work=$1 stage=$2 side
    for side in gold gate; do
        if [ "$stage" = structural ]; then
            cat >"$work/$side.stage.ys" <<EOF
read_rtlil $work/$side.target.il
rename mqr_prove_target mqr_prove_top
flatten
write_rtlil $work/$side.il
EOF
        else
            cat >"$work/$side.stage.ys" <<EOF
read_rtlil $work/$side.target.il
read_verilog -sv $work/wrapper.v
hierarchy -top mqr_prove_top
proc
flatten
write_rtlil $work/$side.il
EOF
        fi
        yosys -ql "$work/$side.stage.log" "$work/$side.stage.ys" >/dev/null 2>&1 || return 1
    done
}

# run eqy on one stage; prints PASS, FAIL, UNKNOWN or ERROR and leaves the
# failing partitions in $work/<stage>.where
run_eqy() {
    local work=$1 stage=$2 match="" rc
    if [ "$stage" = whole ]; then
        # ports only are matched, and the proof runs from the wrapper's reset
        match="[match mqr_prove_top]
$(sed 's/^/final-gold-match /' "$work/ports.txt")
gold-nomatch *"
    fi
    python3 - "$template" "$work/$stage.eqy" "$work" "$depth" "$(left)" "$match" <<'PY'
import sys
text = open(sys.argv[1]).read()
for key, value in zip(["@DIR@", "@DEPTH@", "@TIMEOUT@", "@MATCH@"], sys.argv[3:7]):
    text = text.replace(key, value)
open(sys.argv[2], "w").write(text)
PY
    (cd "$work" && timeout "$(left)" eqy -f -j 2 -d "$work/$stage" "$work/$stage.eqy" \
        >"$work/$stage.log" 2>&1)
    rc=$?
    : >"$work/$stage.where"
    if [ "$rc" = 124 ]; then
        echo UNKNOWN
        return
    fi
    if [ ! -f "$work/$stage/summary_targets.list" ]; then
        echo ERROR
        return
    fi
    local verdict=PASS status target partition
    while read -r target; do
        partition=${target#strategies/}
        partition=${partition%%/*}
        status=$(awk '{ print $1; exit }' "$work/$stage/$target" 2>/dev/null)
        case $status in
        PASS) ;;
        FAIL)
            echo "$partition" >>"$work/$stage.where"
            verdict=FAIL
            ;;
        *)
            echo "$partition" >>"$work/$stage.where"
            [ "$verdict" = PASS ] && verdict=UNKNOWN
            ;;
        esac
    done <"$work/$stage/summary_targets.list"
    if [ "$verdict" = PASS ] && ! grep -q "Successfully proved designs equivalent" "$work/$stage.log"; then
        verdict=ERROR
    fi
    echo "$verdict"
}

# partitions named in a failure, at most three
where_note() {
    local where
    where=$(head -n 3 "$1" | tr '\n' ' ')
    echo "${where% }"
}

# search for a counterexample from reset, every register of gold and gate
# starting at zero (a state the hardware can power up in), so that a trace
# found is a real one
confirm() {
    local work=$1
    cat >"$work/confirm.ys" <<EOF
read_rtlil $work/gold.il
rename mqr_prove_top gold_top
read_rtlil -overwrite $work/gate.il
rename mqr_prove_top gate_top
memory_map
opt_clean
miter -equiv -flatten -make_outputs gold_top gate_top miter
hierarchy -top miter
sat -tempinduct-baseonly -maxsteps $depth -set-init-zero -timeout $(left) -prove trigger 0 -show-ports -dump_vcd $work/confirm.vcd miter
EOF
    timeout "$(left)" yosys -ql "$work/confirm.log" "$work/confirm.ys" >/dev/null 2>&1
    python3 - "$work/confirm.log" <<'PY'
import re, sys
text = open(sys.argv[1]).read()
if "model found for base case: FAIL!" not in text:
    print("none")
    sys.exit()
step = re.findall(r"\[base case (\d+)\]", text)
values = {}
for line in text.splitlines():
    match = re.match(r"\s+(\d+) \\(gold|gate)_(\S+)\s", line)
    if match:
        key = (int(match.group(1)), match.group(3))
        values.setdefault(key, {})[match.group(2)] = line.split()[-1]
differ = sorted((time, name) for (time, name), pair in values.items()
                if pair.get("gold") is not None and pair.get("gold") != pair.get("gate"))
if differ:
    first = differ[0][0]
    names = sorted(name for time, name in differ if time == first)
    print("output %s, step %d after reset" % (" ".join(names[:3]), first - 1))
else:
    print("step %s" % (step[-1] if step else "?"))
PY
}

prove_variant() {
    local dir=$1 build=$2 variant=$3 work=$4 verdict
    mkdir -p "$work"
    if ! extract "$dir" gold "$build" "$variant" "$work" || ! extract "$dir" gate "$build" "$variant" "$work"; then
        echo "undecided: $build build does not elaborate, log $work"
        return
    fi

    if ! build_stage "$work" structural; then
        echo "undecided: module does not build, log $work"
        return
    fi
    verdict=$(run_eqy "$work" structural)
    if [ "$verdict" = PASS ]; then
        echo "proved equivalent"
        return
    fi

    # registers were compared as cut points, which is stronger than needed,
    # so the module is compared again from reset with no internal match
    if ! write_wrapper "$work" 2>"$work/wrapper.err"; then
        echo "undecided: structural $verdict at $(where_note "$work/structural.where"), no reset wrapper ($(cat "$work/wrapper.err"))"
        return
    fi
    if ! build_stage "$work" whole; then
        echo "undecided: wrapped module does not build, log $work"
        return
    fi
    trace=$(confirm "$work")
    if [ -n "$trace" ] && [ "$trace" != none ]; then
        echo "not equivalent at $trace, trace $work/confirm.vcd"
        return
    fi
    verdict=$(run_eqy "$work" whole)
    case $verdict in
    PASS)
        echo "proved equivalent from reset"
        ;;
    FAIL)
        echo "undecided: counterexample at $(where_note "$work/whole.where") deeper than $depth cycles or from unreset registers that differ, log $work/whole.log"
        ;;
    UNKNOWN)
        echo "undecided: no proof within the row's ${limit} s at $(where_note "$work/whole.where"), log $work/whole.log"
        ;;
    *)
        echo "undecided: eqy error, log $work/whole.log"
        ;;
    esac
}

failed=0
for id in "$@"; do
    row=$(awk -F'\t' -v id="$id" '$1 == id && NF == 10' "$table")
    if [ -z "$row" ]; then
        echo "$id: undecided: no such row"
        failed=$((failed + 1))
        continue
    fi
    IFS=$'\t' read -r _ unit file line _ operator old new _ status <<<"$row"
    # a status naming "the ports of mqr_X" is proved at that enclosing module
    module=$(echo "$status" | grep -o 'ports of mqr_[a-z_0-9]*' | head -n 1 | cut -d' ' -f3)
    module=${module:-$(basename "$file" .v)}
    dir=$out/$id
    deadline=$(($(date +%s) + limit))
    rm -rf "$dir"
    mkdir -p "$dir"
    cp -r "$root/rtl" "$dir/gold"
    cp -r "$root/dv/macros" "$dir/macros"
    cp -r "$dir/gold" "$dir/gate"
    if ! note=$(apply_fault "$dir/gate/${file#rtl/}" "$line" "$old" "$new"); then
        echo "$id $unit $file:$line $operator: undecided: line gone"
        failed=$((failed + 1))
        continue
    fi

    results=""
    for build in $builds; do
        list=$(variants "$dir" "$build" "$module") || {
            results+="$build: undecided: build does not elaborate;"
            continue
        }
        index=0
        for variant in $list; do
            index=$((index + 1))
            work=$dir/$build$index
            # a name stands for one parameter set, so a variant is checked once
            seen=$(grep -lxF -- "$variant" "$dir"/*/variant 2>/dev/null | head -n 1)
            if [ -n "$seen" ]; then
                results+="$build${index}: as $(basename "$(dirname "$seen")");"
                continue
            fi
            mkdir -p "$work"
            echo "$variant" >"$work/variant"
            result=$(prove_variant "$dir" "$build" "$variant" "$work")
            echo "$result" >"$work/result"
            results+="$build${index}: $result;"
        done
    done

    if [ -z "$results" ]; then
        verdict="undecided: $module is in neither build"
    elif [[ $results == *"not equivalent"* ]]; then
        verdict="not equivalent"
    elif [[ $results == *undecided* ]]; then
        verdict="undecided"
    else
        verdict="proved equivalent"
    fi
    [ "$verdict" = "proved equivalent" ] || failed=$((failed + 1))
    echo "$id $unit $file:$line $operator: $verdict${note:+ ($note)} (${results%;})"
done

echo "$(($# - failed)) proved, $failed not proved"
[ "$failed" -eq 0 ]
