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
induct_depth=${PROVE_INDUCT_DEPTH:-2}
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

# k-induction over a miter of the two flattened modules, from a shared reset
# cycle and a shared power-up state. Every register is cut and must agree in
# both copies, except the bits that the row's rule file names, which must
# agree whenever the rule's condition holds. Both copies read the original's
# registers, apart from those named in the rule file, so that the logic they
# share merges; this is sound because the registers are proved to agree.
# Macros are cut too, so both copies read the same data and their ports must
# agree, the write data of a single-port macro only in a write cycle. Prints
# PASS, FAIL, UNKNOWN or ERROR.
run_induction() {
    local dir=$1 work=$2 rules=$3 side rc
    for side in gold gate; do
        cat >"$work/$side.induct.ys" <<EOF
read_rtlil $work/$side.target.il
read_verilog -sv -lib $dir/macros/fake*.v
hierarchy -top mqr_prove_target
flatten
memory_map
opt_clean
write_json $work/$side.ports.json
expose -evert t:fake*
expose -cut -dff w:*
rename mqr_prove_target ${side}_top
write_rtlil $work/$side.exposed.il
write_json $work/$side.exposed.json
EOF
        if ! yosys -ql "$work/$side.induct.log" "$work/$side.induct.ys" >/dev/null 2>&1; then
            echo ERROR
            return
        fi
    done
    if ! python3 - "$work" "$rules" 2>"$work/induct.err" <<'PY'; then
import json, re, sys
work, rules_path = sys.argv[1:3]
def module(name, side, top):
    return json.load(open("%s/%s.%s.json" % (work, side, name)))["modules"][top]["ports"]
ports = module("ports", "gold", "mqr_prove_target")
full = module("exposed", "gold", "gold_top")
if sorted(full) != sorted(module("exposed", "gate", "gate_top")):
    sys.exit("exposed registers differ between the copies")
if "clk" not in full or "rst_n" not in full:
    sys.exit("no clk or rst_n port")
rules = []
for line in open(rules_path):
    if line.strip() and not line.startswith("#"):
        rules.append(line.rstrip("\n").split("\t"))
def matches(name):
    found = []
    for register, bits, condition in rules:
        if name == register or name.endswith("." + register):
            found.append((name[:len(name) - len(register)], bits, condition))
    return found
def rule_of(name):
    found = [rule for rule in matches(name) if rule[1] != "inv"]
    return found[-1] if found else None
def original(scope, condition):
    return re.sub(r"\{(\w+)\}", lambda match: "gold_" + ident[scope + match.group(1)], condition)
names = sorted(full)
ident = dict((name, "p%d" % index) for index, name in enumerate(names))
def decl(name):
    width = len(full[name]["bits"])
    return "[%d:0] " % (width - 1) if width > 1 else ""
outputs = [name for name in names if full[name]["direction"] == "output"]
registers = [name for name in outputs if name not in ports and name + ".i" in full]
inputs = [name for name in names if full[name]["direction"] == "input" and name[:-2] not in registers]
text = ["module mqr_induct_top ("]
text.append(",\n".join("    input wire %s%s" % (decl(name), ident[name]) for name in inputs))
text.append(");")
text.append("  reg started = 1'b0;")
text.append("  always @(posedge %s) started <= 1'b1;" % ident["clk"])
for side in ("gold", "gate"):
    for name in outputs:
        text.append("  wire %s%s_%s;" % (decl(name), side, ident[name]))
    connections = []
    for name in names:
        if name == "rst_n":
            signal = "%s && started" % ident[name]
        elif name in inputs:
            signal = ident[name]
        elif full[name]["direction"] == "input":
            # a register is read from the original copy unless its rule lets it differ
            register = name[:-2]
            signal = "%s_%s" % (side if rule_of(register) else "gold", ident[register])
        else:
            signal = "%s_%s" % (side, ident[name])
        connections.append("      .\\%s (%s)" % (name, signal))
    text.append("  %s_top u_%s (\n%s\n  );" % (side, side, ",\n".join(connections)))
text.append("  always @* begin")
relaxed = 0
def written(name):
    # a single-port macro reads its write data only in a write cycle
    scope = name[:-len("wd_in")]
    enables = [scope + "ce_in", scope + "we_in"]
    if not name.endswith(".wd_in") or not all(enable in outputs for enable in enables):
        return "1'b1"
    return " && ".join("gold_" + ident[enable] for enable in enables)
for name in outputs:
    pair = "gold_%s == gate_%s" % (ident[name], ident[name])
    if name not in registers:
        text.append("    if (started && %s) assert (%s);" % (written(name), pair))
        continue
    text.append("    if (!started) assume (%s);" % pair)
    for scope, bits, condition in matches(name):
        if bits == "inv":
            text.append("    if (started) assert (%s);" % original(scope, condition))
    width = len(full[name]["bits"])
    low, high, condition = 0, width - 1, "1'b1"
    rule = rule_of(name)
    if rule:
        scope, bits, condition = rule
        condition = original(scope, condition)
        if bits != "*":
            high, low = [int(bit) for bit in bits.split(":")]
        relaxed += 1
    for part_low, part_high in ((0, low - 1), (high + 1, width - 1)):
        if part_low <= part_high:
            part = "[%d:%d]" % (part_high, part_low)
            text.append("    if (started) assert (gold_%s%s == gate_%s%s);" % (ident[name], part, ident[name], part))
    part = "[%d:%d]" % (high, low) if width > 1 else ""
    text.append("    if (started && (%s)) assert (gold_%s%s == gate_%s%s);" % (condition, ident[name], part, ident[name], part))
text.append("  end")
text.append("endmodule")
if relaxed == 0:
    sys.exit("no register of the rule file was found")
open(work + "/induct_top.v", "w").write("\n".join(text) + "\n")
PY
        echo ERROR
        return
    fi
    cat >"$work/induct.sby" <<EOF
[options]
mode prove
depth $induct_depth

[engines]
smtbmc boolector

[script]
read_rtlil gold.exposed.il
read_rtlil gate.exposed.il
read_verilog -formal induct_top.v
hierarchy -top mqr_induct_top
flatten
prep -top mqr_induct_top

[files]
$work/gold.exposed.il
$work/gate.exposed.il
$work/induct_top.v
EOF
    (cd "$work" && TMPDIR=/tmp timeout "$(left)" sby -f -d "$work/induct" "$work/induct.sby" >"$work/induct.log" 2>&1)
    rc=$?
    if [ "$rc" = 124 ]; then
        echo UNKNOWN
    elif grep -q "DONE (PASS, rc=0)" "$work/induct.log"; then
        echo PASS
    elif grep -q "failed assertion" "$work/induct.log"; then
        echo FAIL
    else
        echo ERROR
    fi
}

prove_variant() {
    local dir=$1 build=$2 variant=$3 work=$4 verdict
    mkdir -p "$work"
    if ! extract "$dir" gold "$build" "$variant" "$work" || ! extract "$dir" gate "$build" "$variant" "$work"; then
        echo "undecided: $build build does not elaborate, log $work"
        return
    fi

    # a row with a rule file is proved by induction from reset alone
    if [ -f "$rules" ]; then
        case $(run_induction "$dir" "$work" "$rules") in
        PASS)
            echo "proved equivalent from reset by ${induct_depth}-induction"
            ;;
        FAIL)
            echo "undecided: the base case or the induction step fails, log $work/induct.log"
            ;;
        UNKNOWN)
            echo "undecided: no proof within the row's ${limit} s, log $work/induct.log"
            ;;
        *)
            echo "undecided: induction error, log $work/induct.log or $work/induct.err"
            ;;
        esac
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
    rules=$root/dv/mutants/$id.rules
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
