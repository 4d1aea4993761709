#!/usr/bin/env bash
# Equivalence of a netlist with its RTL, the RAM macros black boxes on both
# sides. Words: top, file list, netlist, stages folder of its synthesis,
# result folder, then any number of defines. Exits 0 only on a proof.
set -euo pipefail

top=$1
file_list=$2
netlist=$3
stages=$4
out=$5
shift 5
defines=("$@")

lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
macros=(fakeram7_64x256 fakeram7_256x256 fakeram7_2048x39 fakeregfile_64x64)

# eqcheck refuses inputs in its working folder and paths through links, so
# everything is copied one folder below it
rm -rf "$out"
mkdir -p "$out/in"
libs=()
for lib in "$lib_dir"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_SS_nldm_*.lib.gz; do
  name=$(basename "$lib" .gz)
  gunzip -c "$lib" > "$out/in/$name"
  libs+=("in/$name")
done
for lib in "$lib_dir"/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib; do
  cp "$lib" "$out/in/"
  libs+=("in/$(basename "$lib")")
done
for macro in "${macros[@]}"; do
  cp "$lib_dir/$macro.lib" "$out/in/"
  libs+=("in/$macro.lib")
done

# Reference from the sources as synthesis reads them, with the kit's clock
# gate cell in the wrapper
grep -v -e '^rtl/macros/' "$file_list" > "$out/in/sources.f"
ref_args=(--top "$top" -o "$out/in/ref.v" --findings "$out/findings.txt")
for lib in "${libs[@]}"; do
  ref_args+=(--lib "$out/$lib")
done
for macro in "${macros[@]}"; do
  ref_args+=(--blackbox "$macro")
done
ref_args+=(+define+DMN_ASAP7_ICG)
for define in "${defines[@]}"; do
  ref_args+=("+define+$define")
done
gatesyn ref "${ref_args[@]}" -f "$out/in/sources.f" > "$out/ref.log" 2>&1

# Physical cells carry no logic
sed -E '/^\s*(TAPCELL|FILLER|DECAP)[A-Za-z0-9_]*\s+[A-Za-z0-9_\\]+\S*\s*\(\s*\)\s*;/d' \
  "$netlist" > "$out/in/net.v"
cp -r "$stages" "$out/in/stages"

lib_list=$(printf "'%s', " "${libs[@]}")
cat > "$out/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
reset: {rst_n: 0}
reset_cycles: 3
hints: ['in/stages']
threads: 2
budget_wall_s: 3600
report_json: 'report.json'
EOF

cd "$out"
status=0
eqcheck --config job.yaml > eqcheck.log 2>&1 || status=$?
tail -n 5 eqcheck.log
case $status in
  0) echo "equivalence $top: proved" ;;
  1) echo "equivalence $top: FAIL, not equivalent" ;;
  2) echo "equivalence $top: FAIL, no answer" ;;
  *) echo "equivalence $top: FAIL, the checker stopped with exit $status" ;;
esac
exit "$status"
