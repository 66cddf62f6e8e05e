# COST TABLE
# read_costs ARRAY FILE fills the associative array ARRAY with the seconds of each key in FILE.
read_costs() {
  local -n into=$1
  local key seconds
  [ -f "$2" ] || return 0
  while read -r key seconds _; do
    case "$key" in '' | '#'*) continue ;; esac
    into[$key]=$seconds
  done <"$2"
}

# timed FILE COMMAND... runs COMMAND and writes its wall, user and system seconds to FILE.
timed() {
  local file=$1
  shift
  local TIMEFORMAT='%R %U %S'
  { time "$@" 2>&3; } 3>&2 2>"$file"
}
