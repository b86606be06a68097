#!/bin/sh
# Runs one test under two bus timings and compares the program checksums:
# run_two_timings.sh <test> <seed> <bus seed> <extra AXI latency> [plusargs]
test=$1
seed=$2
bus_seed=$3
extra=$4
shift 4
run=$(dirname "$0")/run_top.sh

# the first run draws the bus timing from +SEED, the second from +BUS_SEED with a slower AXI
first=$("$run" "$test" "$seed" "$@")
first_rc=$?
echo "--- $test seed $seed"
echo "$first"
second=$("$run" "$test" "$seed" +BUS_SEED="$bus_seed" +AXI_EXTRA_LATENCY="$extra" "$@")
second_rc=$?
echo "--- $test seed $seed, bus seed $bus_seed, $extra cycles more AXI latency"
echo "$second"

first_sum=$(echo "$first" | grep '^program checksum')
second_sum=$(echo "$second" | grep '^program checksum')
first_end=$(echo "$first" | grep '^test ends at cycle')
second_end=$(echo "$second" | grep '^test ends at cycle')
echo "---"
if [ $first_rc -ne 0 ] || [ $second_rc -ne 0 ]; then
  echo "FAIL $test two timings: a run failed (exit codes $first_rc and $second_rc)"
  exit 1
elif [ -z "$first_sum" ] || [ -z "$second_sum" ]; then
  echo "FAIL $test two timings: a run printed no program checksum"
  exit 1
elif [ -z "$first_end" ] || [ "$first_end" = "$second_end" ]; then
  echo "FAIL $test two timings: both runs end at the same cycle, so the timing did not change"
  exit 1
elif [ "$first_sum" != "$second_sum" ]; then
  echo "FAIL $test two timings: $first_sum, then $second_sum"
  exit 1
fi
echo "$first_sum under both timings (ends at cycles ${first_end##* } and ${second_end##* })"
echo "PASS $test two timings"
