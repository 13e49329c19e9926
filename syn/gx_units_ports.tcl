# Stop at the floorplan when a port lacks a minimum or a maximum delay, as
# the final report would fail the unit for it after the whole layout
if {![check_setup -no_input_delay -no_output_delay]} {
  check_setup -verbose -no_input_delay -no_output_delay
  error "ports without a minimum and a maximum delay"
}
