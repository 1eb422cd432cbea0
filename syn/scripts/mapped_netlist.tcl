# Mapped netlist reading

# Read the libraries of every corner, the cell and macro LEFs, a mapped
# netlist and the SDC, and link the netlist under the flow's design name.
proc read_mapped_netlist { netlist } {
  if {![file exists $netlist]} {
    error "$netlist not found"
  }
  uplevel #0 [list source $::env(SCRIPTS_DIR)/read_liberty.tcl]
  read_lef $::env(TECH_LEF)
  read_lef $::env(SC_LEF)
  foreach lef $::env(ADDITIONAL_LEFS) {
    read_lef $lef
  }
  read_verilog $netlist
  link_design $::env(DESIGN_NAME)
  read_sdc $::env(SDC_FILE)
  uplevel #0 [list source $::env(PLATFORM_DIR)/setRC.tcl]
}

# Count the cells, flops and macros of a block as a list of three. An
# instance without a library cell is an error, because the timing would
# silently leave it out.
proc count_cells { block } {
  set cells 0
  set flops 0
  set macros 0
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if {$master == "NULL"} {
      error "instance [$inst getName] has no master"
    }
    incr cells
    if {[$master isBlock]} {
      incr macros
    } elseif {[string match "DFF*" [$master getName]]} {
      incr flops
    }
  }
  return [list $cells $flops $macros]
}
