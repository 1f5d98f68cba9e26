#!/bin/bash
out_dir=$4
log=$out_dir/run.log

if ! gatesyn tools/synth.tcl "$@" > "$log" 2>&1; then
  tail -n 20 "$log"
  exit 1
fi

# The slack of note FLOW-040 times the whole design with the layout estimate, which the reports
# of single modules leave out, so the summary takes that figure and the path of FLOW-046 from the
# log.
slack=$(sed -n -e 's/.*\[FLOW-040\].* is met with \([0-9.]*\) ps to spare.*/\1/p' \
  -e 's/.*\[FLOW-040\].* is missed by \([0-9.]*\) ps.*/-\1/p' "$log")
path=$(sed -n 's/.*\[FLOW-046\] the latest path runs from \([^ ]*\) to \([^ ,;]*\).*/\1 -> \2/p' "$log")
if [ -z "$slack" ]; then
  echo "no slack in $log"
  exit 1
fi
echo "slack_estimate $slack" >> "$out_dir/summary.txt"
echo "worst_path $path" >> "$out_dir/summary.txt"
