#!/usr/bin/env bash
# Run one CI step under a wall-clock limit
# Usage: run_step.sh [-o] DIR NAME LIMIT COMMAND...
#
# The command's output goes to DIR/NAME.log, and with -o to the terminal as
# well. DIR/NAME.status receives its exit code, wall and CPU seconds, how it
# ended (done, timeout or stopped) and the limit. The script itself always
# succeeds, so that make goes on with the other steps and the report counts
# this one.
set -u
show=""
if [[ $1 == -o ]]; then
  show=yes
  shift
fi
dir=$1
name=$2
limit=$3
shift 3
mkdir -p "$dir"
rm -f "$dir/$name.status"
start=$SECONDS
date +%s > "$dir/$name.started"
echo "started $name"

# Note a TERM or INT from outside and pass it on to the limit, which stops
# its own process group
stopped=""
stop() {
  stopped=stopped
  kill -TERM "$child" 2> /dev/null
}
# Mark every process of the step in its environment. A step within a step
# adds to the marker, so that the outer one finds the inner ones' processes.
marker="${ZF_CI_STEP:-}/$name:$$:$(date +%s%N)"
if [[ -n $show ]]; then
  ZF_CI_STEP=$marker timeout -k 30 "$limit" "$@" > >(tee "$dir/$name.log") 2>&1 &
else
  ZF_CI_STEP=$marker timeout -k 30 "$limit" "$@" > "$dir/$name.log" 2>&1 &
fi
child=$!
trap stop TERM INT HUP
wait "$child" 2> /dev/null
rc=$?

# A trapped signal ends the first wait early; wait again for the exit code
if [[ -n $stopped ]]; then
  wait "$child" 2> /dev/null
  last=$?
  ((last == 127)) || rc=$last
fi

# Stop what is left of a step that did not end by itself. A nested limit
# runs in a process group of its own, so the step's processes are found by
# the marker in their environment. The wait is longer than an inner step's
# own limit takes to stop, so that the inner one still writes its status.
sweep() {
  local signal=$1 pid found=""
  for pid in $(grep -lsF "ZF_CI_STEP=$marker" /proc/[0-9]*/environ | cut -d/ -f3); do
    kill "-$signal" "$pid" 2> /dev/null && found+=" $pid"
  done
  [[ -n $found ]]
}
if [[ -n $stopped ]] || ((rc == 124 || rc == 137)); then
  if sweep TERM; then
    echo "$name: stopped the processes left after the limit" >> "$dir/$name.log"
    for _ in $(seq 80); do
      sleep 0.5
      sweep 0 || break
    done
    sweep KILL
  fi
fi

# Seconds from the m and s form of the shell's times builtin
to_seconds() {
  local minutes=${1%%m*} rest=${1#*m}
  echo "$minutes ${rest%s}" | awk '{ printf "%d", $1 * 60 + $2 + 0.5 }'
}

# Add up the CPU time of every process the step waited for
times > "$dir/$name.times"
read -r user system < <(tail -n 1 "$dir/$name.times")
cpu=$(($(to_seconds "$user") + $(to_seconds "$system")))
wall=$((SECONDS - start))
how=${stopped:-done}
if [[ -z $stopped ]] && ((rc == 124 || rc == 137)); then
  how=timeout
fi
echo "$rc $wall $cpu $how $limit" > "$dir/$name.status"
case $how in
  timeout) echo "finished $name in $wall s, CPU $cpu s (timed out after its limit of $limit s)" ;;
  stopped) echo "finished $name in $wall s, CPU $cpu s (stopped from outside)" ;;
  *) echo "finished $name in $wall s, CPU $cpu s (exit code $rc)" ;;
esac
exit 0
