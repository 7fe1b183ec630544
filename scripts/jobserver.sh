# Job slots shared with make through its jobserver
# Sourced by the run scripts. A script runs one job in its own slot (the one
# make gave it) and takes a token from the jobserver for every further job,
# so that the builds inside the jobs and the jobs themselves share one pool.
# Without a jobserver in MAKEFLAGS the script's job count alone applies.

jobserver_fd=""
jobserver_token=""

# Open the jobserver of the calling make, if it has one
jobserver_open() {
  local word path=""
  for word in ${MAKEFLAGS:-}; do
    case $word in
      --jobserver-auth=fifo:*) path=${word#--jobserver-auth=fifo:} ;;
    esac
  done
  if [[ -n $path && -p $path ]]; then
    exec {jobserver_fd}<> "$path"
  fi
}

# Wait up to a second for a token; without a jobserver there is always one
jobserver_try() {
  jobserver_token=""
  [[ -n $jobserver_fd ]] || return 0
  IFS= read -r -t 1 -N 1 -u "$jobserver_fd" jobserver_token
}

# Run a command and give its token back afterwards, even when it failed
jobserver_run() {
  local token=$1 status
  shift
  "$@"
  status=$?
  [[ -n $token ]] && printf '%s' "$token" >&"$jobserver_fd"
  return $status
}
