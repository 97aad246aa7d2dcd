#!/bin/bash
# Routed netlist of one unit against its RTL
# tools/pnr_eqcheck.sh WORK_DIR UNIT [THREADS] [NETLIST] (from the repository root, FLOW_HOME set)
set -euo pipefail

work=$(realpath "$1")
unit=$2
threads=${3:-1}
netlist=${4:-$work/results/asap7/$unit/base/6_final.v}
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
check_dir=$work/eqcheck

libs=()
for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
             OA_RVT_SS_nldm_211120.lib.gz SIMPLE_RVT_SS_nldm_211120.lib.gz \
             SEQ_RVT_SS_nldm_220123.lib; do
  libs+=("$lib_dir/asap7sc7p5t_$group")
done
libs+=($(ls "$lib_dir"/fakeram7_*.lib | sort) "$lib_dir/fakeregfile_128x64.lib")

# eqcheck wants its inputs one folder below the one it runs in, and no symbolic links
rm -rf "$check_dir"
mkdir -p "$check_dir/in"
cp -r "$work/synth/hints" "$check_dir/in/hints"
cp "$netlist" "$check_dir/in/net.v"

TMPDIR=/tmp gatesyn ref --top "$unit" $(printf -- '--lib %s ' "${libs[@]}") -D HSK_RAM_MACROS \
  --findings "$check_dir/in/findings.txt" -o "$check_dir/in/ref.v" -f rtl/hsk.f \
  > "$check_dir/ref.log" 2>&1

# A read past the end of an array gives x in the RTL and any value in the netlist. The proof keeps
# golden_x: free, so the netlist has to agree for every value of that x, and a unit with such a
# read may get no answer, which fails. PNR_GOLDEN_X=dont_care runs the weaker claim for a look, and
# fails even when it passes.
golden_x=${PNR_GOLDEN_X:-free}
if grep -q 'simulation gives x' "$check_dir/in/findings.txt"; then
  echo "$unit: the RTL reads past an array end:"
  grep 'simulation gives x' "$check_dir/in/findings.txt" | sed 's/^/  /'
fi
if [ "$golden_x" != free ]; then
  echo "$unit: golden_x: $golden_x, a weaker claim than equality"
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
[ "$golden_x" = free ] || { echo "$unit: passed with golden_x: $golden_x only"; exit 1; }
