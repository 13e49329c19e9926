# Time the reset trees from here on. Placement has buffered them, so the two
# exceptions of the constraints that kept them out of timing are lifted.
unset_path_exceptions -from [get_ports -quiet {rst_n ep_rst_n}]
unset_path_exceptions -to [all_registers -async_pins]

# The mesh reset falls just after a clock edge, and the registers it clears
# change within that cycle. Paths through their clear arcs are timed from
# here on, with rst_n arriving as a register output does.
source [file join [file dirname [info script]] gx_units_clear_arcs.tcl]
