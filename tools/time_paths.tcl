# Register paths in a written netlist

# Arguments: netlist, top, libraries, constraints, then pairs of cell names
lassign $argv netlist top libs sdc pairs
puts "time paths: reading $netlist"
read_liberty {*}$libs
read_verilog $netlist
link_design -as_written $top
read_sdc $sdc

# Escape the brackets of flattened names, which patterns read as classes
proc cells_named {name} {
  set cells [get_cells [string map {[ \\[ ] \\]} $name]]
  if {[llength $cells] != 1} {
    puts "time paths: no single cell named $name"
    exit 1
  }
  return $cells
}

# Time each pair, then the latest path from its first cell
foreach pair $pairs {
  lassign $pair from to
  set from_cell [cells_named $from]
  set to_cell [cells_named $to]
  puts "time paths: $from -> $to"
  report_checks -from $from_cell -to $to_cell
  puts "time paths: latest path from $from"
  report_checks -from $from_cell
}
