# Time the reset trees from here on. Placement has buffered them, so the two
# exceptions of the constraints that kept them out of timing are lifted.
unset_path_exceptions -from [get_ports -quiet {rst_n ep_rst_n}]
unset_path_exceptions -to [all_registers -async_pins]
