#!/bin/bash
# Usage: equiv.sh BUILD_DIR TOP PARAMETERS FILELIST UNITS_FILE
# Settings from tools.mk: EQUIV_LIBS, EQUIV_MACROS (macro models), EQUIV_WALL (seconds per job),
# EQUIV_JOBS (jobs at a time)
set -u

build=$(readlink -f "$1")
top=$2
parameters=$3
filelist=$4
units_file=$5
netlist=$build/synth/$top.v
out=equiv
report=$build/$out/equiv_report.txt

if [ ! -s "$netlist" ]; then
  echo "FAIL equivalence: no netlist $netlist, run the synthesis first"
  exit 1
fi
rm -rf "${build:?}/$out"
mkdir -p "$build/$out"

# Synthesis keeps these modules with the ports of their text. Each is proved alone, with the
# others as boxes, and the top last.
modules=$(awk '$1 ~ /^(unit|share|repeated)$/ {print $4}' "$units_file" | sort -u)
if [ -z "$modules" ]; then
  echo "FAIL equivalence: $units_file names no kept module"
  exit 1
fi

macro_names=none
for model in $EQUIV_MACROS; do
  macro_names="$macro_names|$(basename "${model%.*}")"
done
libraries=$(printf "'%s', " $EQUIV_LIBS)

# $1 module, further words for the reference
prove() {
  local module=$1
  shift
  local ref=$out/ref_$module.v
  local boxes=$out/boxes_$module.v
  local candidate=$out/net_$module.v
  local start=$SECONDS
  local flags=""
  for other in $modules ${macro_names//|/ }; do
    if [ "$other" != "$module" ] && [ "$other" != none ]; then
      flags="$flags --blackbox $other"
    fi
  done

  awk -v name="^module $module\\\\(" '$0 ~ name {keep = 1} keep {print} keep && /^endmodule/ {keep = 0}' \
    "$netlist" > "$build/$candidate"
  if [ ! -s "$build/$candidate" ]; then
    echo "$module ERROR 0 not_in_netlist" >> "$report.tmp"
    return
  fi

  if ! gatesyn ref --top "$module" --ignore-assertions "$@" $flags -o "$build/$ref" \
      --findings "$build/$out/findings_$module.txt" $EQUIV_MACROS -f "$filelist" \
      > "$build/$out/ref_$module.log" 2>&1; then
    echo "$module ERROR $((SECONDS - start)) reference" >> "$report.tmp"
    return
  fi

  # The macros are library cells in both designs, so their boxes are dropped.
  awk -v names="^module ($macro_names)\\\\(" '
    /^\(\* blackbox \*\)/ {held = $0; next}
    $0 ~ names {skip = 1; held = ""; next}
    skip && /^endmodule/ {skip = 0; next}
    !skip {if (held != "") {print held; held = ""} print}' "$build/$ref.boxes" > "$build/$boxes"

  # An x of the reference may take any value only where the findings name one.
  local golden_x=free
  if grep -qE '^(x|undriven|full_case|parallel_case) ' "$build/$out/findings_$module.txt"; then
    golden_x=dont_care
  fi

  cat > "$build/$out/$module.yaml" <<EOF
input_paths:
  - ['$ref', '$boxes']
  - ['$candidate', '$boxes']
verilog_design1_top: '$module'
verilog_design2_top: '$module'
liberty_files: [${libraries%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
report_json: '$out/$module.json'
log_file: '$out/$module.log'
budget_wall_s: $EQUIV_WALL
EOF

  # The checker refuses inputs in its working folder, so it runs in the build folder and reads
  # everything one level below.
  (cd "$build" && eqcheck --config "$out/$module.yaml" > "$out/$module.out" 2>&1)
  local status=$?
  local verdict
  case $status in
    0) verdict=EQUIVALENT ;;
    1) verdict=DIFFERENT ;;
    2) verdict=UNDECIDED ;;
    *) verdict="ERROR_$status" ;;
  esac
  echo "$module $verdict $((SECONDS - start)) golden_x:$golden_x" >> "$report.tmp"
}

# EQUIV_JOBS modules are proved at a time.
: > "$report.tmp"
parameter_flags=""
for assignment in $parameters; do
  parameter_flags="$parameter_flags -G $assignment"
done
running=0
for module in $modules $top; do
  if [ "$module" = "$top" ]; then
    prove "$module" $parameter_flags &
  else
    prove "$module" &
  fi
  running=$((running + 1))
  if [ "$running" -ge "$EQUIV_JOBS" ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait

# REPORT
{
  printf "%-16s %-12s %9s  %s\n" module verdict "wall (s)" setting
  while read -r name verdict seconds setting; do
    printf "%-16s %-12s %9s  %s\n" "$name" "$verdict" "$seconds" "$setting"
  done < "$report.tmp"
} > "$report"
rm -f "$report.tmp"
cat "$report"

expected=$(($(echo $modules | wc -w) + 1))
passed=$(grep -c ' EQUIVALENT ' "$report")
if [ "$passed" -ne "$expected" ]; then
  echo "FAIL equivalence: $passed of $expected modules proved, logs in $build/$out"
  exit 1
fi
