# =============================================================================
# join_glue.tcl : routed glue flattened into its parent for the proof
# =============================================================================

yosys -import

foreach lib $::env(GLUE_LIBS) {
  read_liberty -lib $lib
}
read_verilog -lib $::env(GLUE_CUT_NETLIST)
read_verilog $::env(GLUE_PARENT_NETLIST) $::env(GLUE_ROUTED)
hierarchy -top $::env(GLUE_PARENT)

flatten
write_verilog -noattr -noexpr $::env(GLUE_OUT)
