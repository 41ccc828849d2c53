#!/bin/bash
# Usage: sim_rows.sh OUT_DIR LANES NAMES LOG_DIR
# Gives every row of a poppy batch its own log (stdout, then stderr) and exit status in LOG_DIR, as
# NAME.log and NAME.status, where line N of NAMES names the row of line N of LANES. The status is
# "none" when the row ended without an exit code (time-out, crash) or its record is missing or
# unparsed, and the caller fails such a row.
set -u

out=$1
lanes=$2
names=$3
log_dir=$4

row=0
while read -r name; do
  log=$log_dir/$name.log
  status=none
  lane=$(sed -n "$((row + 1))p" "$lanes")
  ran=$(awk -v row="$row" '$1 == row { $1 = ""; sub(/^ /, ""); print; exit }' "$out/rows.txt" 2> /dev/null)
  record=$(awk -v row="$row" '$1 == row { $1 = ""; sub(/^ /, ""); print; exit }' "$out/records.txt" 2> /dev/null)

  # row output
  if [ -f "$out/rows/$row/stdout" ]; then
    cat "$out/rows/$row/stdout" > "$log"
    cat "$out/rows/$row/stderr" >> "$log" 2> /dev/null
  else
    echo "no output of batch row $row, see $out.log" > "$log"
  fi

  # exit status, from the row that ran the lane
  if [ "$ran" != "$lane" ]; then
    record="ran '$ran' for lane '$lane'"
  elif [[ $record =~ ^V\ EXIT\ status=([0-9]+)$ ]]; then
    status=${BASH_REMATCH[1]}
  fi
  if [ "$status" != 0 ]; then
    echo "batch row $row: ${record:-no record in $out/records.txt}" >> "$log"
  fi
  echo "$status" > "$log_dir/$name.status"

  row=$((row + 1))
done < "$names"
