#!/bin/bash
# Routed netlist of one unit against its RTL
# tools/pnr_eqcheck.sh WORK_DIR UNIT [THREADS] (from the repository root, FLOW_HOME set)
set -euo pipefail

work=$(realpath "$1")
unit=$2
threads=${3:-1}
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
check_dir=$work/eqcheck

libs=()
for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
             OA_RVT_SS_nldm_211120.lib.gz SIMPLE_RVT_SS_nldm_211120.lib.gz \
             SEQ_RVT_SS_nldm_220123.lib; do
  libs+=("$lib_dir/asap7sc7p5t_$group")
done
libs+=($(ls "$lib_dir"/fakeram7_*.lib | sort))

# eqcheck wants its inputs one folder below the one it runs in, and no symbolic links
rm -rf "$check_dir"
mkdir -p "$check_dir/in"
cp -r "$work/synth/hints" "$check_dir/in/hints"
cp "$work/results/asap7/$unit/base/6_final.v" "$check_dir/in/net.v"

TMPDIR=/tmp gatesyn ref --top "$unit" $(printf -- '--lib %s ' "${libs[@]}") -D HSK_RAM_MACROS \
  --findings "$check_dir/in/findings.txt" -o "$check_dir/in/ref.v" -f rtl/hsk.f \
  > "$check_dir/ref.log" 2>&1

# A read past the end of an array gives x in the RTL and any value in the netlist. Under
# golden_x: free the proof has to show that the netlist agrees for every value of that x, and on rx
# and target it gave no answer, so units whose findings report such a read are proved with
# dont_care, and the log says so. Other units keep the stronger claim.
golden_x=free
if grep -q 'simulation gives x' "$check_dir/in/findings.txt"; then
  golden_x=dont_care
  echo "$unit: a read past an array end in the RTL, proved with golden_x: dont_care"
fi

{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$unit'"
  echo "verilog_design2_top: '$unit'"
  echo "liberty_files: [$(printf "'%s', " "${libs[@]}" | sed 's/, $//')]"
  echo "mode: replace"
  echo "golden_x: $golden_x"
  echo "coarse_cells: true"
  echo "clock: ['clk_i']"
  echo "reset: {rst_ni: 0}"
  echo "reset_cycles: 2"
  echo "hints: ['in/hints']"
  echo "threads: $threads"
  echo "budget_wall_s: 7200"
  echo "report_json: 'report.json'"
} > "$check_dir/job.yaml"

# Only exit 0 is a pass: 2 means no answer, which may hide a real difference
cd "$check_dir"
eqcheck --config job.yaml > eqcheck.log 2>&1 || { tail -20 eqcheck.log; exit 1; }
tail -5 eqcheck.log
