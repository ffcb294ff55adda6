# =============================================================================
# split_glue.tcl : parent unit's own logic cut from its sub-units
# =============================================================================

yosys -import

set parent    $::env(GLUE_PARENT)
set glue      $::env(GLUE_NAME)
set cut_units $::env(GLUE_CUT)
set out_dir   $::env(GLUE_OUT)

# -----------------------------------------------------------------------------
# Netlists
# -----------------------------------------------------------------------------

foreach lib $::env(GLUE_LIBS) {
  read_liberty -lib $lib
}

# Sub-units that are laid out on their own enter as ports only
read_verilog -lib $::env(GLUE_CUT_NETLIST)
read_verilog $::env(GLUE_NETLIST)
hierarchy -top $parent

# Sub-units that stay with the parent are merged into it
flatten $parent

# -----------------------------------------------------------------------------
# Cut
# -----------------------------------------------------------------------------

set selection [list $parent/c:*]
foreach unit $cut_units {
  lappend selection $parent/t:$unit %d
}
submod -name $glue {*}$selection

# The glue alone is laid out; the parent, holding the glue and the sub-units,
# goes to the equivalence check with the routed glue in place
select -module $glue
write_verilog -noattr -noexpr -selected $out_dir/netlist.v
select -clear
select -module $parent
write_verilog -noattr -noexpr -selected $out_dir/parent.v
