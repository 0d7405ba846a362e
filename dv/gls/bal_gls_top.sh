#!/usr/bin/env bash
# Subsystem test on synthesized netlists
set -euo pipefail

build=${1:?usage: bal_gls_top.sh BUILD [UNIT...]}
shift
root=$(cd "$(dirname "$0")/../.." && pwd)
synth=${SYNTH:-$root/build/synth}
out=${OUT:-$root/build/gls_top}
test_name=${TEST:-smoke_decode_hard}
seed=${SEED:-7}
jobs=${JOBS:-2}
timeout=${BAL_TB_TIMEOUT:-14400}
lock=${BAL_GLS_LOCK:-}
flat=${FLAT:-$out/flat}
cap=${BAL_GLS_CAP_KB:-}
source "$root/dv/gls/bal_gls_flatten.sh"

case $build in
  large) defines="" ;;
  small) defines="-DBAL_TB_SMALL" ;;
  *) echo "bal_gls_top: BUILD must be large or small"; exit 2 ;;
esac
mkdir -p "$out" "$flat"
out=$(cd "$out" && pwd)
flat=$(cd "$flat" && pwd)
synth=$(cd "$synth" && pwd)

# Parameters that name each shape of a unit mapped once per shape
declare -A shape_keys=(
  [bal_ecn]="BUBBLE_ROWS BUBBLE_COLS"
  [bal_ram_1r1w]="WIDTH DEPTH"
  [bal_ram_sp]="WIDTH DEPTH"
  [bal_rotate]="LANES WIDTH BACK"
)

# Take a command's wall time and peak memory from /usr/bin/time -v
measure() {
  local file=$1
  local wall peak
  wall=$(sed -n 's/.*Elapsed (wall clock) time.*: //p' "$file")
  peak=$(sed -n 's/.*Maximum resident set size (kbytes): //p' "$file")
  echo "$wall wall, peak $((peak / 1024)) MB"
}

# Run a heavy step within the memory cap when one is given, and past the
# cap again under the lock when one is given
heavy() {
  if [ -n "$cap" ]; then
    if ( ulimit -v "$cap"; "$@" ); then
      return 0
    fi
    echo "== failed within the $cap KB cap, again without it"
  fi
  if [ -n "$lock" ]; then
    ( flock 9 && "$@" ) 9> "$lock"
  else
    "$@"
  fi
}

# Find a unit's synthesis folder and its top module
unit_dir() {
  local dir
  for dir in "$synth/$build/$1" "$synth/common/$1"; do
    if [ -d "$dir" ]; then
      echo "$dir"
      return
    fi
  done
}
unit_top() {
  ls "$1"/*.v | grep -v -e '_timing\.v$' -e '_boundary\.v$' | xargs -n 1 basename | sed 's/\.v$//'
}
shapes_of() {
  local dir
  for dir in "$synth/$build"/"$1"_*/; do
    dir=${dir%/}
    [ -d "$dir" ] && [ "$(unit_top "$dir")" = "$1" ] && basename "$dir"
  done
  return 0
}

# Expand the units, every shape of a shaped unit at once
# A netlist holds its shaped units by shape name, and no RTL module has
# that name, so the shapes that a netlist holds come along with it. Only a
# named unit loses its RTL, because RTL units outside the netlist can hold
# other shapes of a held RAM wrapper or rotator.
declare -A selected=()
select_unit() {
  local dir top
  dir=$(unit_dir "$1")
  if [ -z "$dir" ] && [ -n "${shape_keys[$1]:-}" ]; then
    top=$1
  elif [ -z "$dir" ]; then
    echo "bal_gls_top: no synthesis result for $1 under $synth"
    exit 1
  else
    top=$(unit_top "$dir")
  fi
  if [ "$top" != "$1" ] || [ -n "${shape_keys[$1]:-}" ]; then
    local shapes
    shapes=$(shapes_of "$top")
    if [ -z "$shapes" ]; then
      echo "bal_gls_top: no shapes of $top under $synth/$build"
      exit 1
    fi
    for shape in $shapes; do
      selected[$shape]=$top
    done
  else
    selected[$1]=$top
  fi
}
declare -A replaced=()
for unit in "$@"; do
  select_unit "$unit"
  dir=$(unit_dir "$unit")
  replaced[$(if [ -n "$dir" ]; then unit_top "$dir"; else echo "$unit"; fi)]=1
done
for unit in "${!selected[@]}"; do
  netlist=$(unit_dir "$unit")/${selected[$unit]}.v
  for base in "${!shape_keys[@]}"; do
    if grep -qE "^\s*${base}_[0-9x]+\s" "$netlist"; then
      select_unit "$base"
    fi
  done
done
for unit in "${!selected[@]}"; do
  if [ "$(cat "$(unit_dir "$unit")/status")" != ok ]; then
    echo "bal_gls_top: synthesis of $unit did not pass, see $(unit_dir "$unit")"
    exit 1
  fi
done
units=$(printf '%s\n' "${!selected[@]}" | sort | tr '\n' ' ')
modules=$(printf '%s\n' "${!replaced[@]}" | sort | tr '\n' ' ')
echo "== $test_name on netlists, BUILD=$build, seed $seed"
echo "== netlists: ${units:-none}"

# Flatten one netlist file over the cells' Liberty functions
flatten_whole() {
  local unit=$1 netlist=$2 top=$3 name=$4 output=$5 base=$6
  gls_flatten_script "$netlist" "$top" "$name" "$output" hide
  if ! heavy /usr/bin/time -v -o "$base.time" yosys -q -l "$base.yosys.log" "${gls_script[@]}" > /dev/null; then
    echo "bal_gls_top: $unit did not flatten, see $base.yosys.log"
    exit 3
  fi
}

# Flatten a netlist one module at a time
# The units in SPLIT are flattened this way, because reading the core's
# 160 MB netlist whole took more than 5 GB in the Verilog frontend, while
# its largest module flattens in 0.5 GB.
flatten_split() {
  local unit=$1 netlist=$2 top=$3 name=$4
  local parts=$flat/$name.parts part peak=0 size
  local begin
  begin=$(date +%s)
  rm -rf "$parts"
  mkdir -p "$parts"

  # Split the netlist, naming every module after the unit
  python3 "$root/dv/gls/top/bal_gls_split.py" "$netlist" "$top" "$name" "$parts" > "$parts/modules.txt"
  echo "== $unit: $(wc -l < "$parts/modules.txt") modules"

  # Flatten each module over the cells, keeping its instances of the others
  : > "$flat/$name.v.part"
  while read -r part; do
    flatten_whole "$unit" "$parts/$part.v" "$part" "$part" "$parts/$part.flat.v" "$parts/$part"
    cat "$parts/$part.flat.v" >> "$flat/$name.v.part"
    size=$(sed -n 's/.*Maximum resident set size (kbytes): //p' "$parts/$part.time")
    [ "$size" -gt "$peak" ] && peak=$size
  done < "$parts/modules.txt"
  echo "== flattened $unit in $(($(date +%s) - begin)) s, peak $((peak / 1024)) MB in one module"
}
split=${SPLIT:-bal_core}

# Flatten each netlist over the cells' Liberty functions
# Held units stay instances, so each netlist is compiled once as a
# hierarchical block.
mkdir -p "$out/src" "$flat"
rm -f "$out/src"/*
config=$out/src/bal_gls_top.vlt
echo '`verilator_config' > "$config"
netlists=()
start=$(date +%s)
for unit in $units; do
  dir=$(unit_dir "$unit")
  top=${selected[$unit]}

  # Rename every netlist but a shape's, so that a shell of the RTL name can carry the parameters
  if [ "$top" = "$unit" ]; then
    name=${unit}_netlist
  else
    name=$unit
  fi
  netlists+=("$flat/$name.v")
  echo "hier_block -module \"$name\"" >> "$config"

  # Reuse a flattened netlist newer than its synthesis result
  [ "$flat/$name.v" -nt "$dir/$top.v" ] && continue
  echo "== flattening $unit"
  if [[ " $split " == *" $unit "* ]]; then
    flatten_split "$unit" "$dir/$top.v" "$top" "$name"
  else
    flatten_whole "$unit" "$dir/$top.v" "$top" "$name" "$flat/$name.v.part" "$flat/$name"
    echo "== flattened $unit in $(measure "$flat/$name.time")"
  fi
  (cd "$root" && python3 dv/gls/top/bal_gls_params.py "$flat/$name.v.part" rtl/bal.f)
  mv "$flat/$name.v.part" "$flat/$name.v"
done
echo "== netlists ready after $(($(date +%s) - start)) s"

# Find the RTL file of a module
rtl_files=$(sed -e 's/#.*//' "$root/rtl/bal.f" | awk 'NF')
rtl_file() {
  local file
  for file in $rtl_files; do
    if grep -qE "^module $1\b" "$root/$file"; then
      echo "$file"
      return
    fi
  done
  echo "bal_gls_top: no RTL module $1" >&2
  exit 1
}

# Check each port's width against the netlist's, which covers the
# parameters that shape the ports
width_checks() {
  awk -v indent="$2" -v module="$3" '
    /^module / { inside = ($0 ~ "^module " module "[ (]") }
    inside && /^ *(input|output|inout) / {
      sub(/;$/, "")
      width = 1
      if ($2 ~ /^\[/) {
        split(substr($2, 2, length($2) - 2), range, ":")
        width = range[1] - range[2] + 1
      }
      name = $NF
      printf "%sif ($bits(%s) != %d) begin : g_width_%s\n", indent, name, width, name
      printf "%s  $error(\"%s is %d bits wide in the netlist\");\n", indent, name, width
      printf "%send\n", indent
    }
  ' "$1"
}

# Write a shell of the RTL module's own header around the netlists
# The shell keeps the parameters that the parent sets and that the bound
# probes read.
for module in $modules; do
  file=$(rtl_file "$module")
  shell=$out/src/${module}_shell.sv
  awk -v module="$module" '
    $0 ~ "^module " module "( |$)" { copy = 1 }
    copy { print }
    copy && /^\);/ { exit }
  ' "$root/$file" > "$shell"
  if [ -n "${shape_keys[$module]:-}" ]; then
    keyword=if
    for unit in $units; do
      [ "${selected[$unit]}" = "$module" ] || continue
      read -r -a values <<< "$(echo "${unit#"${module}"_}" | tr 'x' ' ')"
      read -r -a keys <<< "${shape_keys[$module]}"
      condition=""
      for index in "${!keys[@]}"; do
        condition+="${condition:+ && }${keys[$index]} == ${values[$index]}"
      done
      printf '\n  %s (%s) begin : g_%s\n' "$keyword" "$condition" "$unit" >> "$shell"
      width_checks "$flat/$unit.v" "    " "$unit" >> "$shell"
      printf '    %s netlist (.*);\n  end' "$unit" >> "$shell"
      keyword="else if"
    done
    printf ' else begin : g_unknown\n    $error("%s: no netlist of this shape");\n  end\n\nendmodule\n' \
      "$module" >> "$shell"
  else
    echo >> "$shell"
    width_checks "$flat/${module}_netlist.v" "  " "${module}_netlist" >> "$shell"
    printf '  %s_netlist netlist (.*);\n\nendmodule\n' "$module" >> "$shell"
  fi
done
shells=("$out"/src/*_shell.sv)
[ -e "${shells[0]}" ] || shells=()

# Take the RTL and the bound checkers of the units left in RTL
sources=()
for file in $rtl_files; do
  keep=1
  for module in $modules; do
    grep -qE "^module $module\b" "$root/$file" && keep=0
  done
  [ $keep -eq 1 ] && sources+=("$root/$file")
done
dropped=()
for file in $(sed -e 's/#.*//' "$root/rtl/bal_check.f" | awk 'NF'); do
  target=$(sed -n 's/^bind \([a-z_0-9]*\) .*/\1/p' "$root/$file" | head -1)
  if [ -n "$target" ] && [[ " $modules " == *" $target "* ]]; then
    dropped+=("$(basename "$file" .sv)")
  else
    sources+=("$root/$file")
  fi
done
echo "== checkers left out with their units: ${dropped[*]:-none}"
bench=("$root"/dv/tb/bal_tb_pkg.sv "$root"/dv/tb/bal_tb_axil.sv "$root"/dv/tb/bal_tb_env.sv
       "$root"/dv/tb/bal_tb_tests.sv "$root"/dv/tb/bal_tb_recover.sv "$root"/dv/tb/bal_tb_axi_mem.sv
       "$root"/dv/tb/bal_tb_flash.sv "$root"/dv/tb/bal_tb.sv)

# Build the model and the DPI glue as C
vroot=$(verilator --getenv VERILATOR_ROOT)
mkdir -p "$out/c"
rm -f "$out/c"/*.o
for source in "$root"/dv/tb/bal_tb_dpi.c "$root"/dv/tb/bal_tb_recover_dpi.c "$root"/dv/model/*.c; do
  case $source in *_test.c) continue ;; esac
  gcc -std=gnu11 -O2 -g -Wall -c -I"$root/include" -I"$root/dv/model" -I"$vroot/include" \
    -I"$vroot/include/vltstd" "$source" -o "$out/c/$(basename "$source" .c).o"
done

# Compile the bench with the netlists in place of their units
# The netlists give enum parameters of their held units as plain numbers, so
# ENUMVALUE is waived. Convert and build in two steps, because with --build
# Verilator's first pass holds its memory (3.7 GB with the core's netlist)
# while the blocks convert and compile.
build_bench() {
  # Start from an empty folder, because Verilator 5.052 converts a
  # hierarchical design again and again in a used one
  rm -rf "$out/obj"
  /usr/bin/time -v -o "$out/build.time" \
    verilator --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD -Wno-ENUMVALUE \
    "$root/dv/verilator/bal_sim.vlt" "$config" --hierarchical \
    --timescale 1ps/1ps --top-module bal_tb -j "$jobs" \
    --x-assign unique --x-initial unique $defines \
    --Mdir "$out/obj" -o Vbal_tb "${sources[@]}" "${shells[@]}" "${netlists[@]}" "${bench[@]}" \
    "$root/dv/tb/bal_tb_coverage.cpp" "$out"/c/*.o &&
  /usr/bin/time -v -o "$out/make.time" \
    make -C "$out/obj" -f Vbal_tb_hier.mk hier_build -j "$jobs" OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
}
echo "== verilator, $jobs jobs"
cd "$root"
start=$(date +%s)
if ! heavy build_bench > "$out/build.log" 2>&1; then
  grep -m 20 '%Error' "$out/build.log" || tail -20 "$out/build.log"
  echo "bal_gls_top: BUILD FAILED, see $out/build.log"
  exit 3
fi
grep '^== failed within' "$out/build.log" || true
echo "== converted in $(measure "$out/build.time"), compiled in $(measure "$out/make.time"), $(($(date +%s) - start)) s with any wait for the lock"

# Run the test from random initial state
echo "== running $test_name"
log=$out/$test_name.log
set +e
/usr/bin/time -v -o "$out/run.time" timeout "$timeout" "$out/obj/Vbal_tb" +TEST="$test_name" +SEED="$seed" \
  +CASES="$root/dv/tests/cases" +verilator+seed+"$seed" +verilator+rand+reset+2 +verilator+error+limit+1000 \
  2>&1 | tee "$log"
status=${PIPESTATUS[0]}
set -e
echo "== ran in $(measure "$out/run.time")"
if [ "$status" -eq 0 ] && grep -q "^TEST $test_name PASSED" "$log" && ! grep -q "Assertion failed" "$log"; then
  echo "PASS $test_name on netlists of ${units:-none}"
else
  echo "FAIL $test_name on netlists of ${units:-none} (exit $status):" \
    "$(grep -m1 -E 'ERROR|Assertion failed|TEST .* FAILED' "$log")"
  exit 1
fi
