#!/bin/bash
# Usage: equiv.sh BUILD_DIR TOP PARAMETERS FILELIST UNITS_FILE
# Settings from tools.mk: EQUIV_LIBS, EQUIV_MACROS (macro models), EQUIV_WALL (seconds per job),
# EQUIV_JOBS (jobs at a time), EQUIV_MODE (replace or reset), EQUIV_ONLY (modules to prove, all
# if empty), EQUIV_AFTER_RESET (modules compared after the reset in mode replace), EQUIV_NETLIST
# (BUILD_DIR/synth/TOP.v if empty), EQUIV_DIR (the folder in BUILD_DIR, equiv if empty),
# EQUIV_MEMORY (GB a job may take, no limit if empty)
set -u

build=$(readlink -f "$1")
top=$2
parameters=$3
filelist=$4
units_file=$5
netlist=$(readlink -f "${EQUIV_NETLIST:-$build/synth/$top.v}")
mode=${EQUIV_MODE:-replace}
out=${EQUIV_DIR:-equiv}
if [ "$mode" != replace ]; then
  out=${out}_$mode
fi
report=$build/$out/equiv_report.txt

if [ ! -s "$netlist" ]; then
  echo "FAIL equivalence: no netlist $netlist, run the synthesis first"
  exit 1
fi
case $mode in
  replace | reset) ;;
  *)
    echo "FAIL equivalence: EQUIV_MODE is replace or reset, not $mode"
    exit 1
    ;;
esac
rm -rf "${build:?}/$out"
mkdir -p "$build/$out"

# KEPT MODULES
# Synthesis keeps these with the ports of their text. Each is proved alone, with the others as
# boxes, and the top last. Modules of proof lines are submodules of a unit.
modules=$(awk '$1 ~ /^(unit|share|repeated|proof)$/ {print $4}' "$units_file" | sort -u)
submodules=" $(awk '$1 == "proof" {print $4}' "$units_file" | sort -u | tr '\n' ' ') "
if [ -z "$modules" ]; then
  echo "FAIL equivalence: $units_file names no kept module"
  exit 1
fi

macro_names=none
for model in $EQUIV_MACROS; do
  macro_names="$macro_names|$(basename "${model%.*}")"
done
libraries=$(printf "'%s', " $EQUIV_LIBS)

# Every module of the netlist goes to a file of its own in one pass.
awk -v dir="$build/$out" '
  /^module / {name = $2; sub(/\(.*/, "", name); file = dir "/net_" name ".v"}
  file != "" {print > file}
  /^endmodule/ {if (file != "") close(file); file = ""}' "$netlist"

# The proofs must cover the netlist: a module that is neither kept nor the top (a variant by
# parameters, for example) has no proof here.
unknown=""
for file in "$build/$out"/net_*.v; do
  name=$(basename "$file" .v)
  name=${name#net_}
  if [ "$name" != "$top" ] && ! echo "$modules" | grep -qxF "$name"; then
    unknown="$unknown $name"
  fi
done
if [ -n "$unknown" ]; then
  echo "FAIL equivalence: the netlist has modules that no line of $units_file keeps:$unknown"
  exit 1
fi

# $1 module; prints the kept modules that its netlist instantiates
boxes_in() {
  local others
  others=$(echo "$modules" | grep -vxF "$1" | paste -sd '|')
  awk -v names="^ *($others) " '$0 ~ names {print $1}' "$build/$out/net_$1.v" | sort -u | paste -sd ','
}

# $1 module; prints the options that make every other kept module and every macro a box
box_flags() {
  local other
  for other in $modules ${macro_names//|/ }; do
    if [ "$other" != "$1" ] && [ "$other" != none ]; then
      printf -- '--blackbox %s ' "$other"
    fi
  done
}

# ELABORATION
# The references are read from the top elaborated at the given parameters, with the kept modules
# as synthesis keeps them, so each has the parameters of its instance and the ports of its text.
# Read from the sources, a module would take its defaults, and so would the interfaces at its
# ports, which the top sizes at a reduced size.
elaborated=$build/$out/elaborated.sv
{
  printf 'read_rtl -top %s -ignore_assertions' "$top"
  for assignment in $parameters; do
    printf ' -parameter %s' "$assignment"
  done
  for model in ${macro_names//|/ }; do
    if [ "$model" != none ]; then
      printf ' -blackbox %s' "$model"
    fi
  done
  printf ' %s' $EQUIV_MACROS $(cat "$filelist")
  printf '\nset_keep_hierarchy -ports %s\n' "$(echo $modules)"
  printf 'write_elaborated_rtl -keep_hier %s\n' "$elaborated"
} > "$build/$out/elaborate.tcl"
if ! gatesyn "$build/$out/elaborate.tcl" > "$build/$out/elaborate.log" 2>&1; then
  echo "FAIL equivalence: the design could not be elaborated, log in $build/$out/elaborate.log"
  exit 1
fi

# $1 module
prove() {
  local module=$1
  local ref=$out/ref_$module.v
  local boxes=$out/boxes_$module.v
  local candidate=$out/net_$module.v
  local start=$SECONDS
  local kind=whole
  local inner

  if [ ! -s "$build/$candidate" ]; then
    echo "$module - ERROR 0 0 0 not_in_netlist -" >> "$report.tmp"
    echo "equiv: $module ERROR, not in the netlist"
    return
  fi
  inner=$(boxes_in "$module")
  if [[ $submodules == *" $module "* ]]; then
    kind=submodule
  elif [ -n "$inner" ]; then
    kind=stitching
  fi

  local setting=""
  if ! gatesyn ref --top "$module" --ignore-assertions $(box_flags "$module") -o "$build/$ref" \
      --findings "$build/$out/findings_$module.txt" $EQUIV_MACROS "$elaborated" \
      > "$build/$out/ref_$module.log" 2>&1; then
    echo "$module $kind ERROR $((SECONDS - start)) 0 0 reference ${inner:--}" >> "$report.tmp"
    echo "equiv: $module $kind ERROR, no reference, $((SECONDS - start)) s"
    return
  fi

  # The macros are library cells in both designs, so their boxes are dropped.
  awk -v names="^module ($macro_names)\\\\(" '
    /^\(\* blackbox \*\)/ {held = $0; next}
    $0 ~ names {skip = 1; held = ""; next}
    skip && /^endmodule/ {skip = 0; next}
    !skip {if (held != "") {print held; held = ""} print}' "$build/$ref.boxes" > "$build/$boxes"

  # An x of the reference may take any value only where the findings name one. The reset probe
  # keeps every x free, because the checker looks for unreset registers at the outputs only then.
  local golden_x=free
  if [ "$mode" = replace ] && grep -qE '^(x|undriven|full_case|parallel_case) ' "$build/$out/findings_$module.txt"; then
    golden_x=dont_care
  fi

  cat > "$build/$out/$module.yaml" <<EOF
input_paths:
  - ['$ref', '$boxes']
  - ['$candidate', '$boxes']
verilog_design1_top: '$module'
verilog_design2_top: '$module'
liberty_files: [${libraries%, }]
mode: $mode
golden_x: $golden_x
coarse_cells: true
report_json: '$out/$module.json'
log_file: '$out/$module.log'
budget_wall_s: $EQUIV_WALL
EOF
  if [ -n "${EQUIV_MEMORY:-}" ]; then
    printf 'budget_rss_gb: %s\n' "$EQUIV_MEMORY" >> "$build/$out/$module.yaml"
  fi
  # A module without a clock, such as a combinational core, is compared without clock and reset.
  local clocked=no
  if grep -qE '^ *input +clk *;' "$build/$ref"; then
    clocked=yes
    printf "clock: ['clk']\n" >> "$build/$out/$module.yaml"
  fi

  # Both designs start after rst_n has been held low for 4 clocks, and in the reset probe no output
  # may then depend on what a register without reset held at power-up. Synthesis joins registers
  # that are equal from the reset on, so a module of EQUIV_AFTER_RESET is compared after the reset
  # in mode replace too.
  local after_reset=no
  if [[ " ${EQUIV_AFTER_RESET:-} " == *" $module "* ]]; then
    after_reset=yes
  fi
  if [ $clocked = yes ] && [ "$mode" = reset ]; then
    printf 'reset: {rst_n: 0}\nreset_cycles: 4\nunset_registers: unseen\n' >> "$build/$out/$module.yaml"
  elif [ $clocked = yes ] && [ $after_reset = yes ]; then
    printf 'reset: {rst_n: 0}\nreset_cycles: 4\n' >> "$build/$out/$module.yaml"
    setting="$setting,after_reset"
  fi

  # The checker refuses inputs in its working folder, so it runs in the build folder and reads
  # everything one level below.
  (cd "$build" && /usr/bin/time -f '%M %U %S' -o "$out/$module.rss" \
    eqcheck --config "$out/$module.yaml" > "$out/$module.out" 2>&1)
  local status=$?
  local verdict
  case $status in
    0) verdict=EQUIVALENT ;;
    1) verdict=DIFFERENT ;;
    2) verdict=UNDECIDED ;;
    *) verdict="ERROR_$status" ;;
  esac
  local seconds=$((SECONDS - start))

  # Peak memory and processor time of the checker; the wall time of a loaded machine says little.
  local megabytes=0
  local processor=0
  local usage
  usage=$(tail -1 "$build/$out/$module.rss" 2>/dev/null)
  if [[ $usage =~ ^([0-9]+)\ ([0-9.]+)\ ([0-9.]+)$ ]]; then
    megabytes=$((BASH_REMATCH[1] / 1024))
    processor=$(awk -v user="${BASH_REMATCH[2]}" -v kernel="${BASH_REMATCH[3]}" 'BEGIN {printf "%d", user + kernel + 0.5}')
  fi
  echo "$module $kind $verdict $seconds $processor $megabytes golden_x:$golden_x$setting ${inner:--}" >> "$report.tmp"
  echo "equiv: $module $kind $verdict, $seconds s, $processor s of processor time, $megabytes MB"

  # RESET PROBE
  # The first output that differs, with the checker's reason, and the registers without reset that
  # its listing of the reset finds at a port within 32 clocks.
  if [ "$mode" = reset ]; then
    local reason
    local output
    local shown=listing_failed
    local registers=-
    reason=$(grep -oE '"(code|difference_kind)": *"[a-z-]+"' "$build/$out/$module.json" 2>/dev/null |
      head -1 | cut -d'"' -f4)
    output=$(grep -o 'differ at [^ ]* in frame [0-9]*' "$build/$out/$module.json" 2>/dev/null | head -1 |
      awk '{print $3 "@" $6}')
    if (cd "$build" && eqcheck resets --config "$out/$module.yaml" --design 2 > "$out/$module.resets" 2>&1); then
      shown=$(grep -c '^shown ' "$build/$out/$module.resets")
      registers=$(awk '$1 == "shown" {sub(/\$.*/, "", $2); sub(/(\[[0-9]+\])+$/, "", $2); print $2}' \
        "$build/$out/$module.resets" | sort -u | paste -sd ',')
    fi
    echo "$module ${reason:--} ${output:--} $shown ${registers:--}" >> "$report.shown"
  fi
}

# PROOFS
# EQUIV_JOBS modules are proved at a time, the largest first.
selected=$modules
if [ -n "${EQUIV_ONLY:-}" ]; then
  selected=""
  for module in $EQUIV_ONLY; do
    if [ "$module" != "$top" ] && ! echo "$modules" | grep -qxF "$module"; then
      echo "FAIL equivalence: $module of EQUIV_ONLY is not kept"
      exit 1
    fi
    selected="$selected $module"
  done
fi
order=$(for module in $selected; do
  if [ "$module" != "$top" ]; then
    echo "$(stat -c %s "$build/$out/net_$module.v" 2>/dev/null || echo 0) $module"
  fi
done | sort -rn | awk '{print $2}')
if [ -z "${EQUIV_ONLY:-}" ] || [[ " $EQUIV_ONLY " == *" $top "* ]]; then
  order="$order $top"
fi

: > "$report.tmp"
: > "$report.shown"
running=0
for module in $order; do
  prove "$module" &
  running=$((running + 1))
  if [ "$running" -ge "$EQUIV_JOBS" ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait

# REPORT
{
  echo "mode $mode, at most $EQUIV_WALL s and $EQUIV_JOBS jobs at a time"
  echo
  printf "%-22s %-10s %-12s %9s %9s %9s  %-18s %s\n" module kind verdict "wall (s)" "CPU (s)" "peak (MB)" \
    setting "kept modules as boxes"
  while read -r name kind verdict seconds processor megabytes setting inner; do
    printf "%-22s %-10s %-12s %9s %9s %9s  %-18s %s\n" "$name" "$kind" "$verdict" "$seconds" \
      "$processor" "$megabytes" "$setting" "${inner//,/ }"
  done < "$report.tmp"
  if [ "$mode" = reset ]; then
    echo
    echo "first difference as output@frame, and the registers without reset shown at a port"
    echo
    printf "%-22s %-16s %-24s %6s  %s\n" module reason output shown registers
    sort "$report.shown" | while read -r name reason output shown registers; do
      printf "%-22s %-16s %-24s %6s  %s\n" "$name" "$reason" "$output" "$shown" "${registers//,/ }"
    done
  fi
} > "$report"
listing_failed=$(grep -c ' listing_failed ' "$report.shown")
rm -f "$report.tmp" "$report.shown"
cat "$report"

if [ "$listing_failed" -ne 0 ]; then
  echo "FAIL equivalence: the listing of the reset failed for $listing_failed modules, logs in $build/$out"
  exit 1
fi

expected=$(echo $order | wc -w)
passed=$(grep -c ' EQUIVALENT ' "$report")
if [ "$passed" -ne "$expected" ]; then
  echo "FAIL equivalence: $passed of $expected modules proved, logs in $build/$out"
  exit 1
fi
if [ -n "${EQUIV_ONLY:-}" ]; then
  echo "equivalence: only $expected modules were selected by EQUIV_ONLY"
fi
