#!/usr/bin/env bash
# Equivalence of a routed netlist with its RTL, unit by unit, with eqcheck.
# Words: top, file list, constraints, synthesized netlist, stages folder of
# its synthesis, routed netlist, result folder, then any number of defines.
# Exits 0 only when every job proves equality.
set -euo pipefail

top=$1
file_list=$2
constraints=$3
synthesized=$4
stages=$5
routed=$6
out=$7
shift 7
defines=("$@")
tools=$(cd "$(dirname "$0")" && pwd -P)

lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
macros=(fakeram7_64x256 fakeram7_256x256 fakeram7_2048x39 fakeregfile_64x64 fakeregfile_128x64)
threads=${DMN_EQUIV_THREADS:-4}
budget_s=${DMN_EQUIV_BUDGET_S:-3600}
unit_threads=${DMN_EQUIV_UNIT_THREADS:-2}
unit_budget_s=${DMN_EQUIV_UNIT_BUDGET_S:-1200}
unit_jobs=${DMN_EQUIV_UNIT_JOBS:-2}
placed_units=(${DMN_EQUIV_PLACED_UNITS-dmn_scalar dmn_row_bcast})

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
# subtree: one module and every module below it. places: a wrapper that puts
# a unit at the places that the borders file of synthesis gives it.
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
elif action == "subtree":
    path, top = args
    texts, order = {}, []
    name = None
    for line in open(path):
        header = HEADER.match(line)
        if header:
            name = header.group(1)
            order.append(name)
            texts[name] = []
        if name:
            texts[name].append(line)
        if re.match(r"\s*endmodule\b", line):
            name = None
    wanted, queue = {top}, [top]
    while queue:
        for line in texts[queue.pop()]:
            found = INSTANCE.match(line)
            if found and found.group(1) in texts and found.group(1) not in wanted:
                wanted.add(found.group(1))
                queue.append(found.group(1))
    for name in order:
        if name in wanted:
            sys.stdout.write("".join(texts[name]))
elif action == "places":
    borders, module, rtl_module, options, ports_from, wrapper, shared = args
    places, current = [], None
    for line in open(borders):
        words = line.split()
        if words[:1] == ["module"]:
            current = words[1]
        elif words[:1] == ["place"] and current == module:
            places.append((words[1], words[2]))
    if not places:
        sys.exit(f"no places of {module} in {borders}")
    parents = sorted({parent for parent, _ in places})
    if len(parents) != 1:
        sys.exit(f"{module} has places in {', '.join(parents)}")
    # One generate loop at most, over indexes from 0, and the same path around it
    shapes = {re.sub(r"\[\d+\]", "[]", path) for _, path in places}
    indexes = sorted(int(i) for _, path in places for i in re.findall(r"\[(\d+)\]", path))
    shape = shapes.pop()
    *scopes, instance = shape.split(".")
    if shapes or shape.count("[]") > 1 or instance.endswith("[]") \
            or indexes != list(range(len(indexes))) or len(places) != max(len(indexes), 1):
        sys.exit(f"places of {module} that the wrapper cannot build: "
                 + " ".join(path for _, path in places))
    count = len(places)
    ports = []
    declaration = re.compile(r"\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s*)?([A-Za-z_]\w*)\s*;")
    for line in open(ports_from):
        found = declaration.match(line)
        if found:
            direction, high, low, name = found.groups()
            width = abs(int(high) - int(low)) + 1 if high else 1
            ports.append((direction, width, name))
    shared = set(shared.split())
    lines = [f"module {parents[0]} ("]
    for number, (direction, width, name) in enumerate(ports):
        size = "" if name in shared else f"[{count - 1}:0]"
        size += f"[{width - 1}:0]" if width > 1 else ""
        end = "," if number < len(ports) - 1 else ""
        lines.append(f"  {direction} logic {size} {name}{end}")
    lines.append(");")
    parameters = ", ".join(f".{key}({value})" for key, value in
                           (option.split("=", 1) for option in options.split() if option != "-G"))
    depth = 1
    index = "0"
    for scope in scopes:
        if scope.endswith("[]"):
            lines.append(f"{'  ' * depth}for (genvar place = 0; place < {count}; place++) "
                         f"begin : {scope[:-2]}")
            index = "place"
        else:
            lines.append(f"{'  ' * depth}if (1) begin : {scope}")
        depth += 1
    lines.append(f"{'  ' * depth}{rtl_module} {'#(' + parameters + ') ' if parameters else ''}"
                 f"{instance} (")
    connections = [f".{name}({name})" if name in shared else f".{name}({name}[{index}])"
                   for _, _, name in ports]
    lines.append(",\n".join(f"{'  ' * (depth + 1)}{item}" for item in connections))
    lines.append(f"{'  ' * depth});")
    for depth in range(depth - 1, 0, -1):
        lines.append(f"{'  ' * depth}end")
    lines.append("endmodule")
    open(wrapper, "w").write("\n".join(lines) + "\n")
    print(parents[0])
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

# $1 reference file, $2 module, $3 file list, then -G options. The units of
# reference_boxes and the macros are black boxes, named by their parameters,
# and the sources are read as synthesis reads them, with the kit's
# clock-gate cell in the wrapper.
write_reference() {
  local reference=$1 module=$2 sources=$3
  shift 3
  local args=(--top "$module" -o "$reference" --findings "${reference%.v}.findings"
    --boxes-by-parameters)
  for lib in "${libs[@]}"; do
    args+=(--lib "$lib")
  done
  for box in "${macros[@]}" "${reference_boxes[@]}"; do
    args+=(--blackbox "$box")
  done
  args+=(+define+DMN_ASAP7_ICG)
  for define in "${defines[@]}"; do
    args+=("+define+$define")
  done
  gatesyn ref "${args[@]}" "$@" -f "$sources" > "${reference%.v}.log" 2>&1
}

grep -v -e '^rtl/macros/' "$file_list" | sed -e 's#//.*##' -e '/^\s*$/d' > "$out/sources.f"
strip_physical "$synthesized" > "$out/netlist.v"

# Kept units: every module of the synthesized netlist but the top. Synthesis
# and the references hash the parameters of a module into its name in
# different ways, so each module of the netlist takes the name of the box
# that the reference of its parent puts at the same instance.
mapfile -t unit_names < <(netlist instances "$out/netlist.v" | cut -f 2 | sed -E 's/__[0-9a-f]+$//' \
  | sort -u)
reference_boxes=("${unit_names[@]}")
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
    write_reference "$job/in/ref.v" "$top" "$out/sources.f" || {
      echo "equivalence $top, top: FAIL, no reference (see $job/in/ref.log)"
      exit 1
    }
    netlist_name=$top
  else
    job=$out/units/$parent
    mkdir -p "$job/in"
    read -r -a parameters <<< "${unit_parameters[$parent]}"
    write_reference "$job/in/ref.v" "${parent%%__*}" "$out/sources.f" "${parameters[@]}" || {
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
# these jobs run without hints, but for the placed units below. A unit that
# takes a gated clock beside clk (the stream front end's fill_clk) needs the
# control rule off, as the top does.
has_port() {
  grep -Eq "^\s*input\s+(\[[^]]*\]\s*)?$2\s*;" "$1"
}
clock_ports() {
  sed -n -E 's/^\s*input\s+(clk|[A-Za-z0-9_]+_clk)\s*;.*/\1/p' "$1"
}
# $1 top of the reference, $2 top of the netlist, $3 the file of the
# netlist's top module
unit_keys() {
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$1'"
  echo "verilog_design2_top: '$2'"
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: true"
  mapfile -t clocks < <(clock_ports "$3")
  if ((${#clocks[@]})); then
    echo "clock: [$(printf "'%s', " "${clocks[@]}" | sed 's/, $//')]"
  fi
  if ((${#clocks[@]} > 1)); then
    echo "control_rule: off"
  fi
  if has_port "$3" rst_n; then
    echo "reset: {rst_n: 0}"
    echo "reset_cycles: 3"
  fi
}
unit_job() {
  local module=$1 job=$out/units/$1
  cp "$out/modules/$module.v" "$job/in/net.v"
  unit_keys "${module%%__*}" "$module" "$job/in/net.v" | run_job "$job" "$unit_threads" "$unit_budget_s"
}

# The units of DMN_EQUIV_PLACED_UNITS (the scalar element and the row
# broadcast) get no answer without hints, or not within the budget every
# time. Each is synthesized again under a wrapper that takes the name of its
# kept parent and puts it at the instance paths of the layout's build, with
# the times at its ports from that build's borders file, so that it comes out
# close to the kept module. The job then proves the wrapper with the layout's
# own modules in it against the same wrapper over the RTL, with the stages of
# the new build as hints. The units inside it are in both designs, not boxes.
placed_job() {
  local box=$1 job=$out/units/$1 build=$out/units/$1/build module parent parent_file
  local reference_boxes=()
  module=$(awk -F '\t' -v box="$box" '$2 == box { print $1; exit }' "$out/names.tsv")
  mkdir -p "$build"
  local shared
  shared="$(clock_ports "$out/modules/$box.v" | tr '\n' ' ')rst_n"
  if ! parent=$(netlist places "$borders" "$module" "${box%%__*}" "${unit_parameters[$box]}" \
    "$out/modules/$box.v" "$build/wrapper.sv" "$shared" 2> "$build/places.log"); then
    echo "equivalence $top, units/$box: FAIL, no wrapper ($(cat "$build/places.log"))"
    return 1
  fi
  parent_file=$(grep -v '^+' "$out/sources.f" | xargs grep -l -E "^\s*module\s+$parent\b" | head -n 1)
  { grep -v -x -F "$parent_file" "$out/sources.f"; echo "$build/wrapper.sv"; } > "$build/sources.f"

  # Only the unit and the units below it are kept, since synthesis refuses
  # to keep a module that the wrapper lacks
  netlist subtree "$synthesized" "$module" > "$build/kept.v"
  local keep
  keep=$(sed -n -E 's/^module ([^ (]+).*/\1/p' "$build/kept.v" | sed -E 's/__[0-9a-f]+$//' | sort -u)
  if ! DMN_SYNTH_STAGES=1 DMN_SYNTH_BORDERS=$borders DMN_KEEP_UNITS="${keep//$'\n'/ }" \
    gatesyn "$tools/synth.tcl" "$parent" "$build/sources.f" "$constraints" "$build" \
    "${defines[@]}" > "$build/synth.log" 2>&1; then
    echo "equivalence $top, units/$box: FAIL, the wrapper did not build (see $build/synth.log)"
    return 1
  fi
  netlist subtree "$build/$parent.v" "$module" > "$build/built.v"
  if cmp -s "$build/kept.v" "$build/built.v"; then
    echo "equivalence $top, units/$box: built again in its places, the same netlist as the kept module"
  else
    echo "equivalence $top, units/$box: built again in its places, a netlist unlike the kept module"
  fi

  mkdir -p "$build/modules"
  netlist split "$build/$parent.v" "$build/modules"
  cat "$build/modules/$parent.v" "$build/kept.v" > "$job/in/net.v"
  rm -rf "$job/in/stages"
  cp -r "$build/stages" "$job/in/stages"
  write_reference "$job/in/ref.v" "$parent" "$build/sources.f" || {
    echo "equivalence $top, units/$box: FAIL, no reference (see $job/in/ref.log)"
    return 1
  }
  {
    unit_keys "$parent" "$parent" "$build/modules/$parent.v"
    echo "hints: ['in/stages']"
  } | run_job "$job" "$unit_threads" "$unit_budget_s"
}

borders=$(dirname "$stages")/borders.txt
running=0
for module in "${units[@]}"; do
  [[ -f $out/units/$module/in/ref.v ]] || continue
  if [[ " ${placed_units[*]} " == *" ${module%%__*} "* ]]; then
    placed_job "$module" > "$out/units/$module/verdict" &
  else
    unit_job "$module" > "$out/units/$module/verdict" &
  fi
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
