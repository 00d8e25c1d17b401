#!/bin/sh
# one summary line per task, failing unless the task passed
dir=$1
name=$(basename "$dir")
if [ ! -f "$dir/status" ]; then
  echo "  $name: no status, the task did not finish"
  exit 1
fi
result=$(cut -d' ' -f1 "$dir/status")
seconds=$(grep -a 'Elapsed clock time' "$dir/logfile.txt" | tail -n 1 | sed 's/.*(\([0-9]*\)).*/\1/')
mode=$(awk '$1 == "mode" { print $2 }' "$dir/config.sby")
depth=$(awk '$1 == "depth" { print $2 }' "$dir/config.sby")
engine=$(awk '/^\[engines\]/ { getline; print $1, $2; exit }' "$dir/config.sby")
depth=${depth:-20}
case "$mode $engine" in
  "prove smtbmc"*)
    last=$(grep -h 'Trying induction in step' "$dir/logfile.txt" | tail -n 1 | sed 's/.*step \([0-9]*\).*/\1/')
    bound="unbounded, k-induction ($engine) closed at length $((depth - ${last:-$depth} + 1)), base case $depth"
    ;;
  "prove abc"*) bound="unbounded, $engine" ;;
  "bmc "*) bound="bounded, depth $depth ($engine)" ;;
  "cover "*) bound="cover within $depth steps ($engine)" ;;
  *) bound="$mode, $engine" ;;
esac
if [ "$result" != PASS ]; then
  printf '  %-22s %-7s %s s\n' "$name" "$result" "$seconds"
  grep -a -h -e 'failed assertion' -e 'unreached cover' -e 'trace \[' "$dir/logfile.txt" |
    sed 's/^.*summary: */    /'
  exit 1
fi
printf '  %-22s %-7s %s, %s s\n' "$name" "$result" "$bound" "$seconds"
