#!/usr/bin/env bash
# Mutant equivalence
#
# Usage: equiv_mutant.sh TOP DESIGN_TREE MUTANT_TREE FILE_LIST SDC RESET WORK_DIR BUDGET_SECONDS THREADS
#          DONT_USE LIBERTY...
# Writes WORK_DIR/equivalence.result: "EQUIVALENT", "DIFFERENT" or "UNDECIDED ...".
set -euo pipefail

if [ $# -lt 11 ]; then
  echo "equiv_mutant.sh: needs TOP DESIGN_TREE MUTANT_TREE FILE_LIST SDC RESET WORK_DIR BUDGET_SECONDS THREADS DONT_USE LIBERTY..." >&2
  exit 2
fi
top=$1
design_tree=$(realpath "$2")
mutant_tree=$(realpath "$3")
file_list=$4
sdc=$(realpath "$5")
reset=$6
work=$7
budget=$8
threads=$9
dont_use=${10}
shift 10
libraries=("$@")

# Start from an empty folder with the inputs one folder below, as eqcheck wants them
rm -rf "$work"
mkdir -p "$work/in"
work=$(realpath "$work")
result="$work/equivalence.result"
echo "UNDECIDED not run" > "$result"

lib_flags=()
for library in "${libraries[@]}"; do
  lib_flags+=(--lib "$library")
done
dont_use_flags=()
for pattern in $dont_use; do
  dont_use_flags+=(--dont-use "$pattern")
done

# eqcheck refuses word-level cells in the candidate, so two references cannot be compared. The
# mutant is synthesized instead, and its netlist is proved against both references below.
echo "equiv_mutant.sh: synthesis of the mutated $top"
if ! (cd "$mutant_tree" && gatesyn --top "$top" "${lib_flags[@]}" "${dont_use_flags[@]}" --sdc "$sdc" \
    --same-polarity --reset "$reset" --provable --stages "$work/in/stages" --threads "$threads" \
    -o "$work/in/net.v" -f "$file_list") > "$work/synth.log" 2>&1; then
  echo "equiv_mutant.sh: synthesis failed, see $work/synth.log" >&2
  echo "UNDECIDED synthesis" > "$result"
  exit 1
fi
sed -n 's/.*\[FLOW-040\] \([0-9]*\) cells, \([0-9]*\) of them registers.*/cells \1 registers \2/p' \
  "$work/synth.log" > "$work/netlist_size.txt"

# Write both references, with the macros as boxes at their pins
for side in design mutant; do
  tree=$design_tree
  [ "$side" = mutant ] && tree=$mutant_tree
  echo "equiv_mutant.sh: reference of $top from the $side"
  if ! (cd "$tree" && gatesyn ref --top "$top" "${lib_flags[@]}" -o "$work/in/$side.v" \
      --findings "$work/${side}_findings.txt" -f "$file_list") > "$work/${side}_ref.log" 2>&1; then
    echo "equiv_mutant.sh: the $side reference failed, see $work/${side}_ref.log" >&2
    echo "UNDECIDED $side reference" > "$result"
    exit 1
  fi
done

# Job files. The run starts from a reset held for one clock, as every testbench does. Mode replace
# lets the reference's unreset registers power up as serves; mode reset with them fixed found no
# relation on kh_safety within 1,450 s.
quoted_libraries=$(printf "'%s', " "${libraries[@]}")
for side in design mutant; do
  cat > "$work/$side.yaml" <<EOF
input_paths:
  - ['in/$side.v', 'in/$side.v.boxes']
  - ['in/net.v', 'in/$side.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${quoted_libraries%, }]
mode: replace
reset: {$reset: 0}
reset_cycles: 1
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
threads: $threads
budget_wall_s: $budget
report_json: '$side.json'
log_file: '$side.log'
EOF
done

# Prove the netlist against the mutated RTL, then against the design
declare -A status
for side in mutant design; do
  echo "equiv_mutant.sh: eqcheck of the netlist against the $side, budget $budget s"
  start=$(date +%s)
  status[$side]=0
  (cd "$work" && eqcheck --config "$side.yaml" > "$side.run.log" 2>&1) || status[$side]=$?
  echo "$side $(( $(date +%s) - start ))" >> "$work/wall_seconds.txt"
  grep -m 1 'Verdict:' "$work/$side.run.log" || tail -n 3 "$work/$side.run.log"
done

# Exit 0 on both sides is equivalence. Exit 1 against the design, with the netlist proved equal
# to the mutated RTL, is a difference. Anything else decides nothing.
if [ "${status[mutant]}" -eq 0 ] && [ "${status[design]}" -eq 0 ]; then
  echo "EQUIVALENT" > "$result"
elif [ "${status[mutant]}" -eq 0 ] && [ "${status[design]}" -eq 1 ]; then
  echo "DIFFERENT" > "$result"
else
  echo "UNDECIDED mutant exit ${status[mutant]}, design exit ${status[design]}" > "$result"
fi
echo "equiv_mutant.sh: $top $(cat "$result")"
