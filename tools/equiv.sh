#!/usr/bin/env bash
# Equivalence of a routed netlist with its RTL in two eqcheck jobs, the RAM
# macros black boxes on both sides. Words: top, file list, synthesized
# netlist, stages folder of its synthesis, routed netlist, result folder, then
# any number of defines. Exits 0 only when both jobs prove equality.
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

# $1 job folder; the job's own keys on standard input. Prints one verdict
# line with the checker's time and peak memory, and returns its exit code.
run_job() {
  local job=$1 name usage status=0
  name=$(basename "$job")
  {
    echo "verilog_design1_top: '$top'"
    echo "verilog_design2_top: '$top'"
    echo "liberty_files: [$(printf "'%s', " "${libs[@]}" | sed 's/, $//')]"
    cat
    echo "threads: $threads"
    echo "budget_wall_s: $budget_s"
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

status=0

# RTL against the synthesized netlist. The reference is read as synthesis
# reads the sources, with the kit's clock-gate cell in the wrapper, and the
# stages of synthesis guide the search.
rtl_job=$out/rtl_synth
mkdir -p "$rtl_job/in"
grep -v -e '^rtl/macros/' "$file_list" > "$rtl_job/in/sources.f"
ref_args=(--top "$top" -o "$rtl_job/in/ref.v" --findings "$rtl_job/findings.txt")
for lib in "${libs[@]}"; do
  ref_args+=(--lib "$lib")
done
for macro in "${macros[@]}"; do
  ref_args+=(--blackbox "$macro")
done
ref_args+=(+define+DMN_ASAP7_ICG)
for define in "${defines[@]}"; do
  ref_args+=("+define+$define")
done
strip_physical "$synthesized" > "$rtl_job/in/net.v"
cp -r "$stages" "$rtl_job/in/stages"
if gatesyn ref "${ref_args[@]}" -f "$rtl_job/in/sources.f" > "$rtl_job/ref.log" 2>&1; then
  run_job "$rtl_job" <<EOF || status=1
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
reset: {rst_n: 0}
reset_cycles: 3
hints: ['in/stages']
EOF
else
  echo "equivalence $top, rtl_synth: FAIL, no reference (see $rtl_job/ref.log)"
  status=1
fi

# Synthesized against routed netlist, register by register. The layout keeps
# the names of the registers and only buffers, resizes and clones logic and
# adds physical cells, so the registers pair one to one.
layout_job=$out/synth_routed
mkdir -p "$layout_job/in"
strip_physical "$synthesized" > "$layout_job/in/synthesized.v"
strip_physical "$routed" > "$layout_job/in/routed.v"
run_job "$layout_job" <<EOF || status=1
input_paths: ['in/synthesized.v', 'in/routed.v']
clock: ['clk']
EOF

exit "$status"
