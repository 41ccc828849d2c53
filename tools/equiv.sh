#!/bin/bash
# Usage: equiv.sh BUILD_DIR TOP PARAMETERS FILELIST UNITS_FILE
# Settings from tools.mk: EQUIV_LIBS, EQUIV_MACROS (macro models), EQUIV_WALL (seconds per job)
set -u

build=$(readlink -f "$1")
top=$2
parameters=$3
filelist=$4
units_file=$5
netlist=synth/$top.v
out=equiv
report=$build/$out/equiv_report.txt

# The checker refuses inputs in its working folder, so it runs in the build folder and reads
# everything one level below.
if [ ! -s "$build/$netlist" ]; then
  echo "FAIL equivalence: no netlist $build/$netlist, run the synthesis first"
  exit 1
fi
rm -rf "${build:?}/$out"
mkdir -p "$build/$out"

# The modules that synthesis builds once are proved alone and stand as boxes in the top.
repeated=$(awk '$1 == "repeated" {print $4}' "$units_file")
if [ -z "$repeated" ]; then
  echo "FAIL equivalence: $units_file names no repeated module"
  exit 1
fi

macro_flags=""
macro_names=none
for model in $EQUIV_MACROS; do
  name=$(basename "${model%.*}")
  macro_flags="$macro_flags --blackbox $name"
  macro_names="$macro_names|$name"
done
libraries=$(printf "'%s', " $EQUIV_LIBS)

# $1 job and module name, $2 netlist, further words for the reference
prove() {
  local module=$1 candidate=$2
  shift 2
  local ref=$out/ref_$module.v
  local boxes=$out/boxes_$module.v
  local start=$SECONDS

  if ! gatesyn ref --top "$module" --ignore-assertions "$@" $macro_flags -o "$build/$ref" \
      --findings "$build/$out/findings_$module.txt" $EQUIV_MACROS -f "$filelist" \
      > "$build/$out/ref_$module.log" 2>&1; then
    echo "$module ERROR 0 reference" >> "$report.tmp"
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

: > "$report.tmp"

# REPEATED MODULES
for module in $repeated; do
  prove "$module" "$netlist"
done

# TOP
box_flags=""
for module in $repeated; do
  box_flags="$box_flags --blackbox $module"
done
pattern=$(echo $repeated | tr ' ' '|')
awk -v names="^module ($pattern)\\\\(" '$0 ~ names {skip = 1} !skip {print} /^endmodule/ {skip = 0}' \
  "$build/$netlist" > "$build/$out/net_$top.v"
parameter_flags=""
for assignment in $parameters; do
  parameter_flags="$parameter_flags -G $assignment"
done
prove "$top" "$out/net_$top.v" $parameter_flags $box_flags

# REPORT
{
  printf "%-16s %-12s %9s  %s\n" module verdict "wall (s)" reference
  while read -r name verdict seconds setting; do
    printf "%-16s %-12s %9s  %s\n" "$name" "$verdict" "$seconds" "$setting"
  done < "$report.tmp"
} > "$report"
rm -f "$report.tmp"
cat "$report"

expected=$(($(echo $repeated | wc -w) + 1))
passed=$(grep -c ' EQUIVALENT ' "$report")
if [ "$passed" -ne "$expected" ]; then
  echo "FAIL equivalence: $passed of $expected proved, logs in $build/$out"
  exit 1
fi
