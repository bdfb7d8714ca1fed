#!/usr/bin/env bash
# Equivalence of one netlist with its RTL
#
# Run as: tools/eqcheck_block.sh BLOCK NETLIST STAGES_DIR OUT_DIR, with SYN_LIB_FILES,
# SYN_LIST, SYN_PARAMS, EQ_TIMEOUT and EQ_THREADS in the environment. Exits with eqcheck's own status, so
# only 0 passes.
set -euo pipefail

block=$1
netlist=$2
stages=$3
out_dir=$4

for input in "$netlist" "$SYN_LIST"; do
  if [ ! -f "$input" ]; then
    echo "eqcheck: missing $input" >&2
    exit 5
  fi
done

# Stage the inputs one folder below the work folder, as plain copies
echo "eqcheck: $block, $netlist against $SYN_LIST"
rm -rf "$out_dir"
mkdir -p "$out_dir/in"
cp "$netlist" "$out_dir/in/net.v"
if [ -d "$stages" ]; then
  cp -r "$stages" "$out_dir/in/st"
fi

# Write the reference from the RTL
lib_options=()
for lib in $SYN_LIB_FILES; do
  lib_options+=(--lib "$lib")
done
for parameter in ${SYN_PARAMS:-}; do
  lib_options+=(-G "$parameter")
done
echo "eqcheck: writing the reference of $block"
gatesyn ref --top "$block" "${lib_options[@]}" --ignore-assertions \
  -o "$out_dir/in/ref.v" --findings "$out_dir/in/findings.txt" -f "$SYN_LIST" \
  > "$out_dir/ref.log" 2>&1 || { tail -20 "$out_dir/ref.log"; exit 4; }
grep -E '^(x|z|undriven|full_case|parallel_case|latch|stop) ' "$out_dir/in/findings.txt" \
  | sed 's/^/eqcheck: reference finding: /' || true

# An unknown of the RTL (a read past the end of a banked macro word, say) may take any value in
# the netlist, so the job then lets the netlist choose it. The findings above name each one.
golden_x=free
if grep -qE '^(x|undriven|full_case|parallel_case) ' "$out_dir/in/findings.txt"; then
  golden_x=dont_care
  echo "eqcheck: the reference holds unknowns, golden_x: dont_care"
fi

# Physical cells of the layout have no logic
liberty=$(printf "'%s', " $SYN_LIB_FILES)
hints=""
if [ -d "$out_dir/in/st" ]; then
  hints="hints: ['in/st']"
fi
cat > "$out_dir/job.yaml" << EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$block'
verilog_design2_top: '$block'
liberty_files: [${liberty%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
ignored_cells: ['TAPCELL_ASAP7_75t_R', 'FILLERxp5_ASAP7_75t_R', 'FILLER_ASAP7_75t_R', 'DECAPx1_ASAP7_75t_R', 'DECAPx2_ASAP7_75t_R', 'DECAPx4_ASAP7_75t_R', 'DECAPx6_ASAP7_75t_R', 'DECAPx10_ASAP7_75t_R']
$hints
threads: ${EQ_THREADS:-4}
budget_wall_s: ${EQ_TIMEOUT:-3000}
report_json: report.json
log_file: eqcheck.log
EOF

# Prove
echo "eqcheck: proving $block"
status=0
(cd "$out_dir" && eqcheck --config job.yaml > run.log 2>&1) || status=$?
tail -5 "$out_dir/run.log"
case $status in
  0) echo "eqcheck: $block equivalent" ;;
  1) echo "eqcheck: $block NOT equivalent" ;;
  2) echo "eqcheck: $block undecided (no answer)" ;;
  *) echo "eqcheck: $block could not be checked (status $status)" ;;
esac
exit $status
