# ============================================================================
# io_constraints.tcl : pin placement constraints of the layout
# ============================================================================

# 1687 client inputs side by side in one group on the left edge, so that
# their paths to the first synchronizer flops match
set client_pins {ijtag_tck_i ijtag_si_i ijtag_select_i ijtag_capture_en_i ijtag_shift_en_i
                 ijtag_update_en_i ijtag_reset_ni}
if { [llength [get_ports -quiet $client_pins]] == [llength $client_pins] } {
  set_io_pin_constraint -region left:* -group -order -pin_names $client_pins
}
