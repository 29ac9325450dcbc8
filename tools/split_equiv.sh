#!/usr/bin/env bash
# Split equivalence with gatesyn and eqcheck
set -u

if [ $# -ne 2 ]; then
  echo "usage: tools/split_equiv.sh UNIT reduced|full"
  exit 5
fi
unit=$1
size=$2
build=${SPLIT_BUILD:-build/split_equiv}
threads=${SPLIT_THREADS:-1}
budget=${SPLIT_BUDGET_S:-1800}
extract=formal/split_equiv/extract.py
kit=$PDK_ROOT/ihp-sg13g2/libs.ref

top=$(python3 $extract "$unit" --field top) || exit 5
parameters=$(python3 $extract "$unit" --field "$size") || exit 5
unit_dir=$build/$unit
test -f "$unit_dir/old/files.f" -a -f "$unit_dir/new/files.f" || {
  echo "split-equiv: $unit not extracted, run $extract $unit"
  exit 5
}

# Synthesize one side, keeping its reference, netlist and stages
synthesize() {
  local side=$1 run=$unit_dir/syn_${size}_$1
  rm -rf "$run"
  mkdir -p "$run"
  echo "split-equiv: $unit $size, synthesizing the $side RTL into $run"
  local start=$(date +%s)
  SYNTH_THREADS=$threads gatesyn tools/synth.tcl "$top" "$unit_dir/$side/files.f" "$run" $parameters \
    > "$run/synth.log" 2>&1 || { tail -20 "$run/synth.log"; return 1; }
  local macros
  macros=$(grep -c 'RM_IHPSG13' "$run/$top.v")
  echo "split-equiv: $unit $size $side synthesized in $(( $(date +%s) - start )) s, ${macros:-0} macro instances"
}

# Prove the netlist of one side against the reference of the other.
# $1 side of the reference, $2 side of the netlist
prove() {
  local golden=$unit_dir/syn_${size}_$1 candidate=$unit_dir/syn_${size}_$2
  local job=$unit_dir/eq_${size}_$1_ref_$2_net
  rm -rf "$job"
  mkdir -p "$job/in"
  cp "$golden/eq/in/$top.ref.v" "$job/in/golden.v"
  cp "$golden/eq/in/$top.ref.v.boxes" "$job/in/boxes"
  cp "$candidate/$top.v" "$job/in/candidate.v"
  cp -r "$candidate/eq/in/stages" "$job/in/stages"

  local libs="'$kit/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib'"
  for macro in $(grep -ho 'RM_IHPSG13_[0-9A-Za-z_]*' "$job/in/candidate.v" | sort -u); do
    libs="$libs, '$kit/sg13g2_sram/lib/${macro}_slow_1p08V_125C.lib'"
  done
  printf '%s\n' \
    "input_paths:" \
    "  - ['in/golden.v', 'in/boxes']" \
    "  - ['in/candidate.v', 'in/boxes']" \
    "verilog_design1_top: $top" \
    "verilog_design2_top: $top" \
    "liberty_files: [$libs]" \
    "mode: replace" \
    "golden_x: free" \
    "coarse_cells: true" \
    "clock: [clk]" \
    "reset: {rst_n: 0}" \
    "reset_cycles: 2" \
    "unset_registers: fixed" \
    "hints: ['in/stages']" \
    "budget_wall_s: $budget" \
    "threads: $threads" \
    "report_json: report.json" \
    "log_file: eqcheck.log" > "$job/job.yaml"

  echo "split-equiv: $unit $size, $2 netlist against the $1 reference in $job"
  local start=$(date +%s)
  (cd "$job" && eqcheck --config job.yaml > run.log 2>&1)
  local status=$?
  local seconds=$(( $(date +%s) - start ))
  echo "$status $seconds" > "$job/status"
  grep -h "Verdict" "$job/run.log" || echo "split-equiv: no verdict in $job/run.log"
  echo "split-equiv: $unit $size $2 netlist against $1 reference: exit $status after $seconds s"
  return $status
}

synthesize old || exit 5
synthesize new || exit 5

# One direction suffices. The reverse runs only where the first gives no answer.
prove new old
first=$?
if [ $first -eq 0 ]; then
  echo "split-equiv: $unit $size PASS, old netlist equal to the new reference"
  exit 0
fi
if [ $first -eq 2 ]; then
  prove old new
  second=$?
  if [ $second -eq 0 ]; then
    echo "split-equiv: $unit $size PASS, new netlist equal to the old reference"
    exit 0
  fi
  echo "split-equiv: $unit $size FAIL (exit $first, then $second)"
  exit $second
fi
echo "split-equiv: $unit $size FAIL (exit $first)"
exit $first
