#!/bin/bash
# Usage: equiv_routed.sh OUT_DIR TOP SYNTH_NETLIST ROUTED_NETLIST
# Settings from tools.mk: EQUIV_LIBS, EQUIV_WALL (seconds), EQUIV_MEMORY (GB, no limit if empty),
# EQUIV_EMPTY_CELLS (name prefixes of cells without logic, such as tap and fill cells)
set -u

out=$(readlink -f "$1")
top=$2
synth=$(readlink -f "$3")
routed=$(readlink -f "$4")
name=$(basename "$out")
report=$out/equiv_report.txt

for netlist in "$synth" "$routed"; do
  if [ ! -s "$netlist" ]; then
    echo "FAIL routed equivalence: no netlist $netlist"
    exit 1
  fi
done

# The layout keeps its copy of the netlist it started from, which must be this one.
started=$(dirname "$routed")/1_2_yosys.v
if [ -s "$started" ] && ! cmp -s "$started" "$synth"; then
  echo "FAIL routed equivalence: $routed was not built from $synth"
  exit 1
fi

rm -rf "$out"
mkdir -p "$out/in"

# INPUTS
# The checker refuses a path through a symbolic link and inputs in its working folder, so it runs
# in the parent of OUT_DIR and reads copies one level below. Cells without logic are dropped from the
# routed netlist, which has far more of them than logic cells. Any such cell with a connection stops
# the run, since it would then not be empty.
cp "$synth" "$out/in/synth.v"
empty=$(echo ${EQUIV_EMPTY_CELLS:-} | sed 's/ /|/g')
if ! awk -v empty="^ *(${empty:-none})[A-Za-z0-9_]* " -v stray="$out/in/stray.txt" '
    statement != "" {
      statement = statement $0
      if (/;/) {
        if (statement !~ /\( *\) *;/) {print statement > stray; bad = 1}
        statement = ""
        dropped++
      }
      next
    }
    $0 ~ empty {
      if (!/;/) {statement = $0; next}
      if (!/\( *\) *;/) {print > stray; bad = 1}
      dropped++
      next
    }
    {print}
    END {print dropped + 0 > "/dev/stderr"; exit bad}' "$routed" > "$out/in/routed.v" 2> "$out/in/dropped.txt"; then
  echo "FAIL routed equivalence: cells taken for empty have connections, see $out/in/stray.txt"
  exit 1
fi
dropped=$(tail -1 "$out/in/dropped.txt")

# JOB
# Layout buffers, resizes and fills, but it keeps every register of the netlist under its name, so the
# two are compared register by register, the hierarchy of the netlist against the flat routing.
libraries=$(printf "'%s', " $EQUIV_LIBS)
cat > "$out/$name.yaml" <<EOF
input_paths:
  - ['$name/in/synth.v']
  - ['$name/in/routed.v']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${libraries%, }]
registers: paired
clock: ['clk']
report_json: '$name/$name.json'
log_file: '$name/$name.log'
budget_wall_s: $EQUIV_WALL
EOF
if [ -n "${EQUIV_MEMORY:-}" ]; then
  printf 'budget_rss_gb: %s\n' "$EQUIV_MEMORY" >> "$out/$name.yaml"
fi

start=$SECONDS
(cd "$out/.." && /usr/bin/time -f '%M %U %S' -o "$name/$name.rss" \
  eqcheck --config "$name/$name.yaml" > "$name/$name.out" 2>&1)
status=$?
case $status in
  0) verdict=EQUIVALENT ;;
  1) verdict=DIFFERENT ;;
  2) verdict=UNDECIDED ;;
  *) verdict="ERROR_$status" ;;
esac
seconds=$((SECONDS - start))

# REPORT
megabytes=0
processor=0
usage=$(tail -1 "$out/$name.rss" 2>/dev/null)
if [[ $usage =~ ^([0-9]+)\ ([0-9.]+)\ ([0-9.]+)$ ]]; then
  megabytes=$((BASH_REMATCH[1] / 1024))
  processor=$(awk -v user="${BASH_REMATCH[2]}" -v kernel="${BASH_REMATCH[3]}" 'BEGIN {printf "%d", user + kernel + 0.5}')
fi
{
  echo "routed netlist $routed"
  echo "against the netlist $synth, register by register, with $dropped cells without logic dropped"
  echo
  printf "%-22s %-10s %-12s %9s %9s %9s\n" module kind verdict "wall (s)" "CPU (s)" "peak (MB)"
  printf "%-22s %-10s %-12s %9s %9s %9s\n" "$top" routed "$verdict" "$seconds" "$processor" "$megabytes"
} > "$report"
cat "$report"
grep -h 'Verdict:' "$out/$name.out" | tail -1

if [ "$verdict" != EQUIVALENT ]; then
  echo "FAIL routed equivalence: $verdict, logs in $out"
  exit 1
fi
