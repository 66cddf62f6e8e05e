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
