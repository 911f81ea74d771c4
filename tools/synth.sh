#!/usr/bin/env bash
set -euo pipefail

if [ $# -ne 4 ]; then
  echo "usage: $0 TOP FILELIST SDC OUTDIR" >&2
  exit 2
fi
top=$1 list=$2 sdc=$3 out=$4

tool=${SYNTH_RUN:-gatesyn}
threads=${SYNTH_THREADS:-4}
defines=${SYNTH_DEFINES-LMK_SRAM_MACROS}
dont_use=${SYNTH_DONT_USE-sg13g2_sighold sg13g2_lgcp_1 sg13g2_slgcp_1 sg13g2_dfrbp_2}
corner=${SYNTH_CORNER:-slow_1p08V_125C}
keep=${SYNTH_KEEP-}
pdk=${PDK_ROOT:-/opt/pdk}/ihp-sg13g2/libs.ref
std_lib=$pdk/sg13g2_stdcell/lib/sg13g2_stdcell_$corner.lib
tech_lef=$pdk/sg13g2_stdcell/lef/sg13g2_tech.lef
std_lef=$pdk/sg13g2_stdcell/lef/sg13g2_stdcell.lef
sram=$pdk/sg13g2_sram

fail() {
  echo "synth $top: $*" >&2
  exit 1
}

for f in "$list" "$sdc" "$std_lib" "$tech_lef" "$std_lef"; do
  [ -r "$f" ] || fail "cannot read $f"
done
mkdir -p "$out"
rm -f "$out/$top.v" "$out/report.txt" "$out/summary.txt" "$out/excerpt.txt"

# FILE LIST
# Paths in a list count from the current folder, as the simulators read them.
srcs=() incs=() defs=()
read_list() {
  local file=$1 line word i
  local -a words
  [ -r "$file" ] || fail "cannot read list $file"
  while IFS= read -r line || [ -n "$line" ]; do
    line=${line%%//*}
    line=${line%%#*}
    read -ra words <<<"$line"
    i=0
    while [ $i -lt ${#words[@]} ]; do
      word=${words[$i]}
      case $word in
        +incdir+*)
          IFS=+ read -ra parts <<<"${word#+incdir+}"
          incs+=("${parts[@]}") ;;
        +define+*)
          IFS=+ read -ra parts <<<"${word#+define+}"
          defs+=("${parts[@]}") ;;
        -f)
          i=$((i + 1))
          read_list "${words[$i]}" ;;
        -I)
          i=$((i + 1))
          incs+=("${words[$i]}") ;;
        -I*) incs+=("${word#-I}") ;;
        -D)
          i=$((i + 1))
          defs+=("${words[$i]}") ;;
        -D*) defs+=("${word#-D}") ;;
        -* | +*) fail "$file: option $word is not understood" ;;
        *) srcs+=("$word") ;;
      esac
      i=$((i + 1))
    done
  done <"$file"
}
read_list "$list"
for d in $defines; do defs+=("$d"); done
[ ${#srcs[@]} -gt 0 ] || fail "$list names no source"
for f in "${srcs[@]}"; do
  [ -r "$f" ] || fail "cannot read source $f"
done

# SRAM MACROS
# Only macros that the preprocessed text names are read, slow corner last.
macro_libs=() macro_lefs=()
pre_args=()
for d in "${incs[@]}"; do pre_args+=(-I "$d"); done
for d in "${defs[@]}"; do pre_args+=(-D "$d"); done
"$tool" preprocess --single-unit -o "$out/preprocessed.sv" "${pre_args[@]}" "${srcs[@]}" \
  2>"$out/preprocess.log" || fail "preprocessing failed, see $out/preprocess.log"
for m in $(grep -a -o 'RM_IHPSG13_[A-Za-z0-9_]*' "$out/preprocessed.sv" | sort -u); do
  [ -r "$sram/lib/${m}_$corner.lib" ] || fail "macro $m has no $corner library"
  macro_libs+=("$sram/lib/${m}_$corner.lib")
  macro_lefs+=("$sram/lef/$m.lef")
done

# SCRIPT
tcl=$out/synth.tcl
{
  echo "set_thread_count $threads"
  echo "read_liberty {$std_lib}"
  for f in "${macro_libs[@]}"; do echo "read_liberty {$f}"; done
  echo "read_lef -tech {$tech_lef}"
  echo "read_lef -library {$std_lef}"
  for f in "${macro_lefs[@]}"; do echo "read_lef -library {$f}"; done
  [ -z "$dont_use" ] || echo "set_dont_use {$dont_use}"
  echo "set_design_rules -same_polarity"
  [ -z "$keep" ] || echo "set_keep_hierarchy -ports {$keep}"
  printf 'read_rtl -top %s' "$top"
  for d in "${incs[@]}"; do printf ' -include {%s}' "$d"; done
  for d in "${defs[@]}"; do printf ' -define {%s}' "$d"; done
  for f in "${srcs[@]}"; do printf ' {%s}' "$f"; done
  echo
  echo "read_sdc {$sdc}"
  echo "synthesize"
  for s in "results:report_results" "estimate:report_estimate -path_count 3" \
           "checks:report_checks -path_count 3" "endpoints:report_checks -path_count 500 -format end" \
           "cells:report_cell_usage" \
           "self-check:report_self_check"; do
    echo "puts {## ${s%%:*}}"
    echo "${s#*:}"
  done
  # RESET RELEASE
  # A unit's rst_ni is released on the clock, so its paths end in recovery checks. The top's rst_ni
  # is a false path into the reset synchronizer, so with kept modules the section takes every path
  # to a register's reset pin.
  echo 'puts {## reset}'
  if [ -n "$keep" ]; then
    echo 'report_checks -to [all_registers -async_pins] -path_count 3'
  else
    echo 'if {[llength [get_ports -quiet rst_ni]] > 0} {'
    echo '  report_checks -from [get_ports rst_ni] -to [all_registers -async_pins] -path_count 3'
    echo '} else {'
    echo '  puts {no reset port}'
    echo '}'
  fi

  # RESET PINS
  # The set and reset pins that the reset reaches through cells other than registers and macros,
  # found from the netlist alone, and one line for each pin that takes a recovery check. In a unit
  # the reset is rst_ni. With kept modules it is the output of the registers that rst_ni reaches
  # (the reset synchronizer), whose own pins take no recovery check behind the false path.
  cat <<'EOF'
proc reset_pins_from {nets} {
  set reset_pins [dict create]
  foreach pin [all_registers -async_pins] {
    dict set reset_pins [get_full_name $pin] 1
  }
  set stops [dict create]
  foreach cell [all_registers -cells] {
    dict set stops [get_full_name $cell] 1
  }
  set reached [dict create]
  set seen [dict create]
  set queue $nets
  for {set index 0} {$index < [llength $queue]} {incr index} {
    set net [lindex $queue $index]
    if {[dict exists $seen [get_full_name $net]]} {
      continue
    }
    dict set seen [get_full_name $net] 1
    foreach pin [get_pins -quiet -of_objects $net -filter {direction == input}] {
      if {[dict exists $reset_pins [get_full_name $pin]]} {
        dict set reached [get_full_name $pin] $pin
        continue
      }
      set cell [get_cells -of_objects $pin]
      if {[dict exists $stops [get_full_name $cell]] || [get_property $cell is_macro]} {
        continue
      }
      foreach output [get_pins -quiet -of_objects $cell -filter {direction == output}] {
        lappend queue {*}[get_nets -quiet -of_objects $output]
      }
    }
  }
  return [dict values $reached]
}
if {[llength [get_ports -quiet rst_ni]] > 0} {
  set reset_pins [reset_pins_from [get_nets -of_objects [get_ports rst_ni]]]
EOF
  if [ -n "$keep" ]; then
    cat <<'EOF'
  set synchronizer_nets {}
  foreach pin $reset_pins {
    set cell [get_cells -of_objects $pin]
    foreach output [get_pins -quiet -of_objects $cell -filter {direction == output}] {
      lappend synchronizer_nets {*}[get_nets -quiet -of_objects $output]
    }
  }
  set reset_pins [reset_pins_from $synchronizer_nets]
  set recovery_from {}
EOF
  else
    echo '  set recovery_from [list -from [get_ports rst_ni]]'
  fi
  cat <<'EOF'
  puts {## reset pins}
  puts "reset_pins [llength $reset_pins]"
  puts {## recovery}
  report_checks {*}$recovery_from -to [all_registers -async_pins] -group_path_count 10000000 -format end
}
EOF
  # PATHS BETWEEN KEPT MODULES
  # Nets of the top, named without the separator of a kept module, carry every path that leaves
  # a unit for another unit, a port or the top's own logic.
  if [ -n "$keep" ]; then
    echo 'set top_nets {}'
    echo 'foreach net [get_nets *] {'
    echo '  if {[string first / [get_full_name $net]] < 0} { lappend top_nets $net }'
    echo '}'
    echo 'puts {## between}'
    echo 'report_checks -through $top_nets -path_count 1000 -format end'
  fi
  echo "write_netlist {$out/$top.v}"
} >"$tcl"

# RUN
start=$SECONDS
status=0
"$tool" "$tcl" >"$out/report.txt" 2>"$out/synth.log" || status=$?
elapsed=$((SECONDS - start))
[ $status -eq 0 ] || fail "synthesis exited with $status, see $out/synth.log"
[ -s "$out/$top.v" ] || fail "no netlist written"

# CHECKS
problems=()
log=$out/synth.log rpt=$out/report.txt
for s in results estimate checks endpoints cells self-check; do
  awk -v s="## $s" '$0 == s {f = 1; next} /^## / {f = 0} f && NF {n++} END {exit !n}' "$rpt" \
    || problems+=("report section $s is missing or empty")
done
if grep -a -q '^ERROR' "$log"; then problems+=("errors in the log"); fi
if grep -a -q 'SDC-002' "$log"; then problems+=("constraints that did not apply (SDC-002)"); fi

flow040=$(grep -a -m1 'FLOW-040' "$log" || true)
cells=$(sed -n 's/.*FLOW-040\] \([0-9]*\) cells.*/\1/p' <<<"$flow040")
regs=$(sed -n 's/.*cells, \([0-9]*\) of them registers.*/\1/p' <<<"$flow040")
area=$(sed -n 's/.*, area \([0-9.]*\);.*/\1/p' <<<"$flow040")
if [[ $flow040 =~ is\ met\ with\ ([0-9.]+)\ ns\ to\ spare ]]; then
  slack=${BASH_REMATCH[1]}
elif [[ $flow040 =~ is\ missed\ by\ ([0-9.]+)\ ns ]]; then
  slack=-${BASH_REMATCH[1]}
else
  slack=
fi
[ -n "$cells" ] && [ -n "$area" ] && [ -n "$slack" ] \
  || problems+=("the result line (FLOW-040) is missing or not understood")

# RESET RELEASE
reset_section=$(awk '$0 == "## reset" {f = 1; next} /^## / {f = 0} f' "$rpt")
if ! grep -q . <<<"$reset_section"; then
  problems+=("report section reset is missing or empty")
  recovery=
elif grep -q '^no reset port$' <<<"$reset_section"; then
  recovery=none
else
  # Every endpoint of the section is a reset pin, so its check is recovery.
  recovery=$(awk '/^Endpoint .*, slack / {print $NF; exit}' <<<"$reset_section")
  [ -n "$recovery" ] || problems+=("no recovery check on a path from the reset")

  # Synthesis does not time hold, so the removal checks are left to the layout.
  reset_pins=$(awk '$0 == "## reset pins" {f = 1; next} /^## / {f = 0} f && $1 == "reset_pins" {print $2}' "$rpt")
  recovery_checks=$(awk '$0 == "## recovery" {f = 1; next} /^## / {f = 0} f && /^Endpoint / {print $2}' "$rpt" \
    | sort -u | grep -c . || true)
  if ! [[ $reset_pins =~ ^[0-9]+$ ]] || [ "$reset_pins" -lt 1 ]; then
    problems+=("no reset pin that the reset drives")
  elif [ "$recovery_checks" -ne "$reset_pins" ]; then
    problems+=("recovery checks at $recovery_checks of the $reset_pins reset pins that the reset drives")
  fi
fi

if [ -n "$keep" ]; then
  awk '$0 == "## between" {f = 1; next} /^## / {f = 0} f && NF {n++} END {exit !n}' "$rpt" \
    || problems+=("report section between is missing or empty")
  between=$(awk '$0 == "## between" {f = 1; next} /^## / {f = 0} f && /^Endpoint / {print $4; exit}' "$rpt")
  between=${between%,}
  [ -n "$between" ] || problems+=("no path between kept modules")
fi
sta_wns=$(awk '/^## results/ {f = 1} f && /^worst slack/ {print $3; exit}' "$rpt")
sta_tns=$(awk '/^## results/ {f = 1} f && /^total negative slack/ {print $4; exit}' "$rpt")
[ -n "$sta_wns" ] && [ -n "$sta_tns" ] || problems+=("netlist slacks not found in the results")
self_check=$(sed -n 's/.*PROOF-001\] self-check: \([a-z]*\).*/\1/p' "$log" | awk 'NR == 1')
macros=$({ grep -a -o 'RM_IHPSG13_[A-Za-z0-9_]*' "$out/$top.v" || true; } | sort | uniq -c \
  | awk '{printf "%s%s x%s", s, $2, $1; s = ", "}')

latest=$(sed -n 's/.*FLOW-046\] the latest path runs from \([^ ]*\) to \([^ ;,]*\).*/\1 -> \2/p' "$log" | awk 'NR == 1')
if grep -a -q 'FLOW-046.*by a timing of the whole' "$log"; then latest_by=whole; else latest_by=estimate; fi
[ -n "$latest" ] || problems+=("the latest path (FLOW-046) is missing or not understood")

# ESTIMATE PATHS
# Fields: slack, cells after the launching one, start and end
est_paths=$(awk '
  /^## estimate/ {f = 1; next}
  /^## / {f = 0}
  !f {next}
  /^Module / {m = $2; sub(/:$/, "", m)}
  /^Path from / {
    if (p) print s, d, p
    p = m ": " $3 " -> " $5; sub(/:$/, "", p); s = $NF; d = -1; next
  }
  p && /^ +[0-9.]+ / {d++}
  p && !NF {print s, d, p; p = ""}
  END {if (p) print s, d, p}
' "$rpt" | sort -g | awk 'NR <= 3')
[ "$(grep -c . <<<"$est_paths")" -eq 3 ] || problems+=("fewer than three paths in the estimate")

# NETLIST PATHS
sta_paths=$(awk '
  /^## checks/ {f = 1; next}
  /^## / {f = 0}
  !f {next}
  /^Endpoint / {
    if (e) print s, d, b " -> " e
    e = $2; sub(/,$/, "", e); s = $NF; d = 0; b = ""; next
  }
  /^Startpoint / {b = $2; sub(/,$/, "", b); if (b ~ /\//) d = -1; next}
  e && / -> / {d++}
  END {if (e) print s, d, b " -> " e}
' "$rpt" | sort -g | awk 'NR <= 3')
[ "$(grep -c . <<<"$sta_paths")" -eq 3 ] || problems+=("fewer than three paths in the netlist timing")

# SUMMARY
{
  echo "top $top"
  echo "cells $cells"
  echo "registers $regs"
  echo "area_um2 $area"
  echo "macros ${macros:-none}"
  echo "estimate_slack_ns $slack"
  echo "netlist_wns_ns $sta_wns"
  echo "netlist_tns_ns $sta_tns"
  [ -z "$keep" ] || echo "between_wns_ns $between"
  echo "reset_recovery_ns ${recovery:-unknown}"
  echo "reset_pins ${reset_pins:-unknown}"
  echo "reset_recovery_checks ${recovery_checks:-unknown}"
  echo "self_check ${self_check:-unknown}"
  echo "seconds $elapsed"
  echo "latest_path $latest (by the $latest_by)"
  n=0
  while read -r s d p; do
    n=$((n + 1))
    echo "estimate_path$n slack $s depth $d $p"
  done <<<"$est_paths"
  n=0
  while read -r s d p; do
    n=$((n + 1))
    echo "netlist_path$n slack $s depth $d $p"
  done <<<"$sta_paths"
  for p in "${problems[@]}"; do echo "problem $p"; done
} >"$out/summary.txt"

{
  grep -a -E 'FLOW-04[0-6]|SDC-002' "$log"
  awk '/^## results/ {f = 1; next} /^## / {f = 0} f && /^(worst|total)/' "$rpt"
  grep -a -E '^Path from ' "$rpt" | awk '{print $NF "\t" $0}' | sort -g | cut -f2- | awk 'NR <= 3'
  grep -a -E '^Endpoint ' "$rpt" | awk 'NR <= 3'
  awk '$0 == "## reset" {f = 1; next} /^## / {f = 0} f && (/^Endpoint / || /^no reset port$/)' "$rpt" | awk 'NR == 1'
} >"$out/excerpt.txt" || true

# VERDICT
# The layout estimate gates; the netlist's own timing is before repair and only reported.
cat "$out/summary.txt"
[ ${#problems[@]} -eq 0 ] || fail "${#problems[@]} check(s) could not pass"
awk -v s="$slack" 'BEGIN {exit !(s < 0)}' && fail "setup slack $slack ns at $corner"
exit 0
