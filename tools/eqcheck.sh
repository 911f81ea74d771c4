#!/usr/bin/env bash
# Usage: tools/eqcheck.sh [--prepare | --routed NETLIST] OUTDIR UNIT.. (OUTDIR holds UNIT.f and UNIT.sdc)
# EQUIV_BOXES names modules that both sides keep as black boxes, compared at their pins.
# --prepare synthesizes and writes the reference without a check, for a layout to start from.
# --routed checks NETLIST, in which {unit} stands for the unit, against the prepared reference.
set -u

step=synthesized
routed=
case ${1:-} in
  --prepare) step=prepare; shift ;;
  --routed) step=routed; routed=${2:-}; shift 2 ;;
esac
if [ $# -lt 2 ] || { [ $step = routed ] && [ -z "$routed" ]; }; then
  echo "usage: $0 [--prepare | --routed NETLIST] OUTDIR UNIT.." >&2
  exit 2
fi
out_root=$1
shift

threads=${EQUIV_THREADS:-4}
wall=${EQUIV_WALL_S:-2400}
defines=${SYNTH_DEFINES-LMK_SRAM_MACROS}
dont_use=${SYNTH_DONT_USE-sg13g2_sighold sg13g2_lgcp_1 sg13g2_slgcp_1 sg13g2_dfrbp_2}
corner=${SYNTH_CORNER:-slow_1p08V_125C}
boxes=${EQUIV_BOXES-}
pdk=${PDK_ROOT:-/opt/pdk}/ihp-sg13g2/libs.ref
std_lib=$pdk/sg13g2_stdcell/lib/sg13g2_stdcell_$corner.lib
tech_lef=$pdk/sg13g2_stdcell/lef/sg13g2_tech.lef
std_lef=$pdk/sg13g2_stdcell/lef/sg13g2_stdcell.lef
sram=$pdk/sg13g2_sram

for tool in gatesyn eqcheck; do
  command -v $tool >/dev/null || { echo "eqcheck: $tool not found"; exit 1; }
done
mkdir -p "$out_root" || exit 1
# The checker refuses paths through links, so every path below is resolved.
out_root=$(realpath "$out_root")

# ONE UNIT
# Writes the verdict to UNIT/result as one word: PASS, FAIL, UNDECIDED or ERROR.
check_unit() {
  local top=$1 work=$out_root/$1
  local list=$out_root/$top.f sdc=$out_root/$top.sdc
  local in=$work/in
  local def_args=() lib_args=() lef_args=() macro_libs=() dont_args=() box_args=() m d status

  if [ $step != routed ]; then
    rm -rf "$work"
    mkdir -p "$in"
  fi
  for f in "$list" "$sdc" "$std_lib" "$tech_lef" "$std_lef"; do
    [ -r "$f" ] || { echo "cannot read $f"; return 1; }
  done
  for d in $defines; do def_args+=(-D "$d"); done
  for d in $dont_use; do dont_args+=(--dont-use "$d"); done
  for m in $boxes; do box_args+=(--blackbox "$m"); done

  # Only macros that the preprocessed text names are read, slow corner last.
  gatesyn preprocess --single-unit -o "$in/preprocessed.sv" "${def_args[@]}" -f "$list" \
    >"$work/preprocess.log" 2>&1 || { echo "preprocessing failed"; return 1; }
  for m in $(grep -a -o 'RM_IHPSG13_[A-Za-z0-9_]*' "$in/preprocessed.sv" | sort -u); do
    [ -r "$sram/lib/${m}_$corner.lib" ] || { echo "macro $m has no $corner library"; return 1; }
    macro_libs+=("$sram/lib/${m}_$corner.lib")
    lef_args+=(--lef "$sram/lef/$m.lef")
  done
  rm -f "$in/preprocessed.sv"
  lib_args=(--lib "$std_lib")
  for f in "${macro_libs[@]}"; do lib_args+=(--lib "$f"); done

  if [ $step = routed ]; then
    check_routed "$top"
    return
  fi

  # SYNTHESIS
  # Same-polarity registers, so that each register of the netlist holds its RTL value.
  gatesyn --top "$top" "${lib_args[@]}" --lef "$tech_lef" --lef "$std_lef" "${lef_args[@]}" \
    "${dont_args[@]}" "${box_args[@]}" --sdc "$sdc" --same-polarity --threads "$threads" --stages "$in/stages" \
    "${def_args[@]}" -o "$in/$top.v" -f "$list" >"$work/synth.log" 2>&1 \
    || { echo "synthesis failed, see $work/synth.log"; return 1; }
  [ -s "$in/$top.v" ] || { echo "no netlist written"; return 1; }

  # REFERENCE
  # Macros stay boxes in both designs and are compared at their pins.
  gatesyn ref --top "$top" "${lib_args[@]}" "${box_args[@]}" --findings "$work/findings.txt" "${def_args[@]}" \
    -o "$in/ref.v" -f "$list" >"$work/ref.log" 2>&1 \
    || { echo "reference failed, see $work/ref.log"; return 1; }
  [ -s "$in/ref.v" ] && [ -e "$in/ref.v.boxes" ] || { echo "no reference written"; return 1; }

  [ $step = prepare ] && return 3
  write_job "$top" "in/$top.v" check >"$work/job.yaml"

  status=0
  (cd "$work" && eqcheck --config job.yaml >run.log 2>&1) || status=$?
  return $((status + 10))
}

# ROUTED NETLIST
# The layout's netlist against the reference of its own synthesis, whose stages guide the search.
# The router's antenna diodes drive nothing, so they are dropped where there are any.
check_routed() {
  local top=$1 work=$out_root/$1 netlist=${routed//\{unit\}/$1} status
  rm -rf "$work/routed" "$work"/*_routed*
  for f in "$netlist" "$work/in/ref.v" "$work/in/ref.v.boxes" "$work/in/stages"; do
    [ -r "$f" ] || { echo "cannot read $f (run --prepare first)"; return 1; }
  done
  mkdir -p "$work/routed"
  cp "$netlist" "$work/routed/$top.v" || return 1
  write_job "$top" "routed/$top.v" check_routed >"$work/job_routed.yaml"
  if grep -a -q '^ *sg13g2_antennanp ' "$work/routed/$top.v"; then
    echo "ignored_cells: ['sg13g2_antennanp']" >>"$work/job_routed.yaml"
  fi
  status=0
  (cd "$work" && eqcheck --config job_routed.yaml >run_routed.log 2>&1) || status=$?
  return $((status + 10))
}

# JOB
# Arguments: the top, the netlist below the unit's folder, the name of the log.
write_job() {
  local top=$1 netlist=$2 name=$3 f
  {
    echo "input_paths:"
    echo "  - ['in/ref.v', 'in/ref.v.boxes']"
    echo "  - ['$netlist', 'in/ref.v.boxes']"
    echo "verilog_design1_top: '$top'"
    echo "verilog_design2_top: '$top'"
    printf "liberty_files: ['%s'" "$std_lib"
    for f in "${macro_libs[@]}"; do printf ", '%s'" "$f"; done
    echo "]"
    echo "mode: replace"
    echo "golden_x: free"
    echo "coarse_cells: true"
    echo "clock: ['clk_i']"
    echo "hints: ['in/stages']"
    echo "threads: $threads"
    echo "budget_wall_s: $wall"
    echo "report_json: report_$name.json"
    echo "log_file: $name.log"
  }
}

# UNITS
# Exit 0 of the checker is the only pass. A difference, no answer, a time-out or a refused input
# leaves the unit unproved. A prepared unit has no verdict yet and fails any other step.
suffix=
[ $step = routed ] && suffix=_routed
printf '%-12s %-10s %7s %9s %s\n' unit result cells seconds note
failed=0
for top in "$@"; do
  start=$SECONDS
  note=$(check_unit "$top")
  code=$?
  seconds=$((SECONDS - start))
  case $code in
    10) result=PASS ;;
    11) result=FAIL ;;
    12) result=UNDECIDED ;;
    3) result=PREPARED ;;
    1) result=ERROR ;;
    *) result=ERROR note="checker exit $((code - 10))" ;;
  esac
  cells=$(sed -n 's/.*FLOW-040\] \([0-9]*\) cells.*/\1/p' "$out_root/$top/synth.log" 2>/dev/null | head -n 1)
  mkdir -p "$out_root/$top"
  echo "$result $seconds" >"$out_root/$top/result$suffix"
  case $step/$result in
    prepare/PREPARED | */PASS) ;;
    *) failed=$((failed + 1)) ;;
  esac
  printf '%-12s %-10s %7s %9s %s\n' "$top" "$result" "${cells:--}" "$seconds" "$note"
  if [ "$result" != PASS ] && [ -r "$out_root/$top/run$suffix.log" ]; then
    tail -n 5 "$out_root/$top/run$suffix.log" | sed 's/^/    /'
  fi
done

if [ $step = prepare ]; then
  echo "$(( $# - failed )) prepared, $failed failed"
else
  echo "$(( $# - failed )) proved, $failed unproved"
fi
[ "$failed" -eq 0 ]
