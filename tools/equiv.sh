#!/bin/bash
# usage: equiv.sh TOP FILE_LIST NETLIST STAGES OUT_DIR PLATFORM_DIR 'BLOCK...' [MACRO_MODEL...]
top=$1
file_list=$2
netlist=$3
stages=$4
out_dir=$5
platform_dir=$6
read -r -a blocks <<< "$7"
shift 7
models=("$@")

for input in "$file_list" "$netlist" "$stages"; do
  if [ ! -e "$input" ]; then
    echo "missing $input"
    exit 1
  fi
done

# eqcheck refuses inputs in its own folder and paths through links, so the inputs are copied
# one folder below the real output folder
out_dir=$(realpath -m "$out_dir")
rm -rf "$out_dir"
mkdir -p "$out_dir/in"
cp "$netlist" "$out_dir/in/net.v"
cp -r "$stages" "$out_dir/in/stages"

mapfile -t sources < <(grep -v '^[[:space:]]*$' "$file_list")
# the platform macros and the leaf blocks are compared at their pins
boxes=()
for name in "${blocks[@]}"; do
  boxes+=(--blackbox "$name")
done
for model in "${models[@]}"; do
  name=$(basename "$model" .sv)
  case $name in
    fake*) boxes+=(--blackbox "$name") ;;
  esac
done
if ! gatesyn ref --top "$top" --ignore-assertions "${boxes[@]}" -o "$out_dir/in/ref.v" \
    --findings "$out_dir/ref_findings.txt" "${sources[@]}" "${models[@]}" > "$out_dir/ref.log" 2>&1; then
  tail -n 20 "$out_dir/ref.log"
  exit 1
fi

# The stages instantiate the macros by name and define them nowhere, and eqcheck leaves out a
# ladder it cannot read, so each stage gets the box definitions of the reference.
if [ -s "$out_dir/in/ref.v.boxes" ]; then
  for stage in "$out_dir"/in/stages/*.v; do
    cat "$out_dir/in/ref.v.boxes" >> "$stage"
  done
fi

libs=$(ls "$platform_dir"/lib/NLDM/asap7sc7p5t_{AO,INVBUF,OA,SEQ,SIMPLE}_RVT_SS_nldm_*.lib* \
  | sed "s/.*/'&'/" | paste -sd, -)

cat > "$out_dir/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libs]
mode: replace
golden_x: free
coarse_cells: true
clock: ['i_clk']
hints: ['in/stages']
report_json: 'report.json'
budget_wall_s: 3000
threads: ${EQUIV_THREADS:-3}
JOB

# A unit whose check without a reset ran out of budget starts both designs from i_rst_n held low,
# so only the states that follow a reset are compared.
if [ -n "$EQUIV_RESET" ]; then
  cat >> "$out_dir/job.yaml" <<JOB
reset: {$EQUIV_RESET: 0}
reset_cycles: 2
JOB
fi

cd "$out_dir" && eqcheck --config job.yaml > eqcheck.log 2>&1
status=$?
tail -n 5 eqcheck.log
exit $status
