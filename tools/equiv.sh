#!/usr/bin/env bash
# Equivalence of a routed netlist with its RTL, unit by unit, with eqcheck.
# Words: top, file list, synthesized netlist, stages folder of its synthesis,
# routed netlist, result folder, then any number of defines. Exits 0 only
# when every job proves equality.
set -euo pipefail

top=$1
file_list=$2
synthesized=$3
stages=$4
routed=$5
out=$6
shift 6
defines=("$@")

lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
macros=(fakeram7_64x256 fakeram7_256x256 fakeram7_2048x39 fakeregfile_64x64 fakeregfile_128x64)
threads=${DMN_EQUIV_THREADS:-4}
budget_s=${DMN_EQUIV_BUDGET_S:-3600}
unit_threads=${DMN_EQUIV_UNIT_THREADS:-2}
unit_budget_s=${DMN_EQUIV_UNIT_BUDGET_S:-1200}
unit_jobs=${DMN_EQUIV_UNIT_JOBS:-2}

# eqcheck refuses inputs in its working folder and paths through links, so
# each job runs in a real folder with its inputs one folder below
rm -rf "$out"
mkdir -p "$out/lib"
out=$(cd "$out" && pwd -P)
libs=()
for lib in "$lib_dir"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_SS_nldm_*.lib.gz; do
  name=$(basename "$lib" .gz)
  gunzip -c "$lib" > "$out/lib/$name"
  libs+=("$out/lib/$name")
done
for lib in "$lib_dir"/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib; do
  cp "$lib" "$out/lib/"
  libs+=("$out/lib/$(basename "$lib")")
done
for macro in "${macros[@]}"; do
  cp "$lib_dir/$macro.lib" "$out/lib/"
  libs+=("$out/lib/$macro.lib")
done

# Physical cells carry no logic
strip_physical() {
  sed -E '/^\s*(TAPCELL|FILLER|DECAP)[A-Za-z0-9_]*\s+[A-Za-z0-9_\\]+\S*\s*\(\s*\)\s*;/d' "$1"
}

# Netlist edits. instances: the instances of the netlist's own modules, as
# parent, module and instance. match: for one parent, each such module and
# the box that the reference puts at the same instance, with the -G options
# that the comments of the boxes file give it. rename: module names by a
# list of old and new. split: each module into a file of its own name.
netlist() {
  python3 - "$@" <<'PYTHON'
import re
import sys

HEADER = re.compile(r"\s*module\s+([^\s(]+)")
INSTANCE = re.compile(r"\s*([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")


def modules(path):
    return [m.group(1) for m in map(HEADER.match, open(path)) if m]


def instances(path, names):
    parent = None
    for line in open(path):
        header = HEADER.match(line)
        if header:
            parent = header.group(1)
            continue
        found = INSTANCE.match(line)
        if found and found.group(1) in names:
            yield parent, found.group(1), found.group(2).lstrip("\\")


action, args = sys.argv[1], sys.argv[2:]
if action == "instances":
    for row in instances(args[0], set(modules(args[0]))):
        print("\t".join(row))
elif action == "match":
    table, reference, boxes, parent = args
    parameters = {}
    for line in open(boxes):
        box = re.match(r"// (\S+): \S+ #\((.*)\)$", line.strip())
        if box:
            pairs = re.findall(r"\.(\w+)\(\d*'([bdhoBDHO])([0-9a-fA-F_]+)\)", box.group(2))
            bases = {"b": 2, "o": 8, "d": 10, "h": 16}
            parameters[box.group(1)] = " ".join(
                f"-G {key}={int(value, bases[base.lower()])}" for key, base, value in pairs)
    placed = {name: module for _, module, name
              in instances(reference, set(modules(boxes)))}
    pairs = {}
    for line in open(table):
        owner, module, name = line.rstrip("\n").split("\t")
        if owner != parent:
            continue
        if name not in placed:
            sys.exit(f"{parent}: no box at {name} in the reference")
        if pairs.setdefault(module, placed[name]) != placed[name]:
            sys.exit(f"{module} stands for {pairs[module]} and {placed[name]}")
    for module, box in pairs.items():
        print(f"{module}\t{box}\t{parameters.get(box, '')}")
elif action == "rename":
    path, table = args
    names = dict(line.rstrip("\n").split("\t")[:2] for line in open(table))
    pattern = re.compile(r"^(\s*(?:module\s+)?)([^\s(]+)")
    for line in open(path):
        found = pattern.match(line)
        if found and found.group(2) in names:
            line = found.group(1) + names[found.group(2)] + line[found.end():]
        sys.stdout.write(line)
elif action == "split":
    path, folder = args
    target = None
    for line in open(path):
        header = HEADER.match(line)
        if header:
            target = open(f"{folder}/{header.group(1)}.v", "w")
        if target:
            target.write(line)
        if re.match(r"\s*endmodule\b", line):
            target.close()
            target = None
else:
    sys.exit(f"unknown action {action}")
PYTHON
}

# $1 job folder, $2 threads, $3 budget; the job's own keys on standard input.
# Prints one verdict line with the checker's time and peak memory, and
# returns its exit code.
run_job() {
  local job=$1 job_threads=$2 job_budget=$3 name usage status=0
  name=${job#"$out"/}
  {
    cat
    echo "liberty_files: [$(printf "'%s', " "${libs[@]}" | sed 's/, $//')]"
    echo "threads: $job_threads"
    echo "budget_wall_s: $job_budget"
    echo "report_json: 'report.json'"
  } > "$job/job.yaml"
  (cd "$job" && eqcheck --config job.yaml > eqcheck.log 2> progress.log) || status=$?
  usage=$(python3 -c 'import json, sys
used = json.load(open(sys.argv[1]))["resources"]
print("%.0f s, %d MB" % (used["wall_s"], used["peak_rss_mb"]))' "$job/report.json" 2> /dev/null) \
    || usage="no report"
  case $status in
    0) echo "equivalence $top, $name: proved ($usage)" ;;
    1) echo "equivalence $top, $name: FAIL, not equivalent ($usage)"
       grep -m 4 'Found difference' "$job/eqcheck.log" || true ;;
    2) echo "equivalence $top, $name: FAIL, no answer ($usage)" ;;
    *) echo "equivalence $top, $name: FAIL, the checker stopped with exit $status" ;;
  esac
  return "$status"
}

# $1 reference file, $2 module, then -G options. The kept units and the
# macros are black boxes, named by their parameters, and the sources are
# read as synthesis reads them, with the kit's clock-gate cell in the wrapper.
write_reference() {
  local reference=$1 module=$2
  shift 2
  local args=(--top "$module" -o "$reference" --findings "${reference%.v}.findings"
    --boxes-by-parameters)
  for lib in "${libs[@]}"; do
    args+=(--lib "$lib")
  done
  for box in "${macros[@]}" "${unit_names[@]}"; do
    args+=(--blackbox "$box")
  done
  args+=(+define+DMN_ASAP7_ICG)
  for define in "${defines[@]}"; do
    args+=("+define+$define")
  done
  gatesyn ref "${args[@]}" "$@" -f "$out/sources.f" > "${reference%.v}.log" 2>&1
}

grep -v -e '^rtl/macros/' "$file_list" | sed -e 's#//.*##' -e '/^\s*$/d' > "$out/sources.f"
strip_physical "$synthesized" > "$out/netlist.v"

# Kept units: every module of the synthesized netlist but the top. Synthesis
# and the references hash the parameters of a module into its name in
# different ways, so each module of the netlist takes the name of the box
# that the reference of its parent puts at the same instance.
mapfile -t unit_names < <(netlist instances "$out/netlist.v" | cut -f 2 | sed -E 's/__[0-9a-f]+$//' \
  | sort -u)
netlist instances "$out/netlist.v" > "$out/instances.tsv"
: > "$out/names.tsv"
declare -A unit_parameters=()
units=()
parents=("$top")
status=0
while ((${#parents[@]})); do
  parent=${parents[0]}
  parents=("${parents[@]:1}")
  if [[ $parent == "$top" ]]; then
    job=$out/top
    mkdir -p "$job/in"
    write_reference "$job/in/ref.v" "$top" || {
      echo "equivalence $top, top: FAIL, no reference (see $job/in/ref.log)"
      exit 1
    }
    netlist_name=$top
  else
    job=$out/units/$parent
    mkdir -p "$job/in"
    read -r -a parameters <<< "${unit_parameters[$parent]}"
    write_reference "$job/in/ref.v" "${parent%%__*}" "${parameters[@]}" || {
      echo "equivalence $top, units/$parent: FAIL, no reference (see $job/in/ref.log)"
      status=1
      continue
    }
    netlist_name=$(awk -F '\t' -v box="$parent" '$2 == box { print $1 }' "$out/names.tsv")
  fi
  if ! netlist match "$out/instances.tsv" "$job/in/ref.v" "$job/in/ref.v.boxes" "$netlist_name" \
    > "$job/names.tsv" 2> "$job/names.log"; then
    echo "equivalence $top, ${job#"$out"/}: FAIL, units not found in the reference" \
      "($(cat "$job/names.log"))"
    status=1
    continue
  fi
  cat "$job/names.tsv" >> "$out/names.tsv"
  while IFS=$'\t' read -r module box options; do
    if [[ -z ${unit_parameters[$box]+set} ]]; then
      unit_parameters[$box]=$options
      units+=("$box")
      parents+=("$box")
    fi
  done < "$job/names.tsv"
done
netlist rename "$out/netlist.v" "$out/names.tsv" > "$out/synthesized.v"
rm "$out/netlist.v"
mkdir -p "$out/modules"
netlist split "$out/synthesized.v" "$out/modules"

# The top, with the kept units as black boxes on both sides. The gated
# clocks leave the power controller's box and the synchronized reset reaches
# the boxes' pins, so this job sees several clocks and needs the control rule
# off. Glitches on clocks and resets in the top's own logic are then not
# looked for; inside each unit the rule stays on.
cp "$out/modules/$top.v" "$out/top/in/net.v"
cp -r "$stages" "$out/top/in/stages"
run_job "$out/top" "$threads" "$budget_s" <<EOF || status=1
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
reset: {rst_n: 0}
reset_cycles: 3
control_rule: off
hints: ['in/stages']
EOF

# Each unit alone against the RTL of its module and parameters, the units
# inside it black boxes. Synthesis writes no stages of kept modules, so
# these jobs run without hints. A unit that takes a gated clock beside clk
# (the stream front end's fill_clk) needs the control rule off, as the top
# does.
has_port() {
  grep -Eq "^\s*input\s+(\[[^]]*\]\s*)?$2\s*;" "$1"
}
clock_ports() {
  sed -n -E 's/^\s*input\s+(clk|[A-Za-z0-9_]+_clk)\s*;.*/\1/p' "$1"
}
unit_job() {
  local module=$1 job=$out/units/$1
  cp "$out/modules/$module.v" "$job/in/net.v"
  {
    echo "input_paths:"
    echo "  - ['in/ref.v', 'in/ref.v.boxes']"
    echo "  - ['in/net.v', 'in/ref.v.boxes']"
    echo "verilog_design1_top: '${module%%__*}'"
    echo "verilog_design2_top: '$module'"
    echo "mode: replace"
    echo "golden_x: free"
    echo "coarse_cells: true"
    mapfile -t clocks < <(clock_ports "$job/in/net.v")
    if ((${#clocks[@]})); then
      echo "clock: [$(printf "'%s', " "${clocks[@]}" | sed 's/, $//')]"
    fi
    if ((${#clocks[@]} > 1)); then
      echo "control_rule: off"
    fi
    if has_port "$job/in/net.v" rst_n; then
      echo "reset: {rst_n: 0}"
      echo "reset_cycles: 3"
    fi
  } | run_job "$job" "$unit_threads" "$unit_budget_s"
}
running=0
for module in "${units[@]}"; do
  [[ -f $out/units/$module/in/ref.v ]] || continue
  unit_job "$module" > "$out/units/$module/verdict" &
  running=$((running + 1))
  if ((running >= unit_jobs)); then
    wait -n || true
    running=$((running - 1))
  fi
done
wait || true
for module in "${units[@]}"; do
  if [[ -f $out/units/$module/verdict ]]; then
    cat "$out/units/$module/verdict"
    grep -q ': proved (' "$out/units/$module/verdict" || status=1
  fi
done

# Synthesized against routed netlist, register by register. The layout keeps
# the names of the registers and only flattens, buffers, resizes and clones
# logic and adds physical cells, so the registers pair one to one.
layout_job=$out/synth_routed
mkdir -p "$layout_job/in"
cp "$out/synthesized.v" "$layout_job/in/synthesized.v"
strip_physical "$routed" > "$layout_job/in/routed.v"
run_job "$layout_job" "$threads" "$budget_s" <<EOF || status=1
input_paths: ['in/synthesized.v', 'in/routed.v']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
clock: ['clk']
EOF

exit "$status"
