# Gate-level netlist flattening

# List the Liberty files of the cells that synthesis maps to
gls_libs=$(ls "$FLOW_HOME"/platforms/asap7/lib/NLDM/asap7sc7p5t_{AO,INVBUF,OA,SEQ,SIMPLE}_RVT_SS_*.lib* | tr '\n' ' ')

# Build the Yosys commands that flatten a netlist over the cells' functions
# Usage: gls_flatten_script NETLIST TOP NAME OUTPUT keep|hide [MACRO_MODELS]
# The commands are left in the array gls_script. The module is renamed to
# NAME, the macro models are read as blackboxes, and "hide" drops the
# internal names, because the wire names that synthesis derives from its
# cell names can make the flattened netlist several times its input.
gls_flatten_script() {
  local netlist=$1 top=$2 name=$3 output=$4 names=$5 macros=${6:-}
  gls_script=(-p "read_liberty -ignore_miss_func $gls_libs")
  [ -n "$macros" ] && gls_script+=(-p "read_verilog -sv -lib $macros")
  gls_script+=(-p "read_verilog $netlist" -p "hierarchy -top $top")
  if [ "$names" = hide ]; then
    gls_script+=(-p "rename -hide w:* c:*" -p "flatten" -p "rename -hide w:* c:*" -p "opt_clean -purge")
  else
    gls_script+=(-p "flatten" -p "opt_clean")
  fi
  [ "$top" != "$name" ] && gls_script+=(-p "rename $top $name")
  gls_script+=(-p "write_verilog -noattr $output")
}
