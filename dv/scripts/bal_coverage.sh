# Coverage switches of the bench scripts

# Set cover to the Verilator options and coverage_dir to the data folder
# (COVERAGE_DIR, or the folder given) when COVERAGE=1, and leave both empty
# otherwise. With "split" as second argument the check node and variable node
# files are not instrumented, because their unit benches count them. The
# configuration files are named from the project root, where the benches run
# Verilator.
coverage_init() {
  cover=()
  coverage_dir=""
  [ "${COVERAGE:-}" = 1 ] || return 0
  coverage_dir=${COVERAGE_DIR:-$1}
  mkdir -p "$coverage_dir"
  coverage_dir=$(cd "$coverage_dir" && pwd)
  cover=(--coverage-line --coverage-user dv/verilator/bal_coverage.vlt)
  [ "${2:-}" = split ] && cover+=(dv/verilator/bal_coverage_split.vlt)
  return 0
}

# Set cover_file to the plusargs that write the named data file, after
# removing an old copy. With "bench" as second argument the bench writes the
# file itself, so the simulator's own write at the end goes nowhere.
coverage_file() {
  cover_file=()
  [ "${COVERAGE:-}" = 1 ] || return 0
  rm -f "$coverage_dir/$1"
  if [ "${2:-}" = bench ]; then
    cover_file=(+COVERAGE_FILE="$coverage_dir/$1" +verilator+coverage+file+/dev/null)
  else
    cover_file=(+verilator+coverage+file+"$coverage_dir/$1")
  fi
}
