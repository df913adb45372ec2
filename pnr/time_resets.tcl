# Reset timing from placement on

# Drop the reset false paths of the constraints, because placement buffers
# the reset trees and from then on their timing holds.
set reset_ports [get_ports -quiet {por rst rx_rst tx_rst}]
if {[llength $reset_ports] > 0} {
  puts "pnr: timing the resets from placement on"
  unset_path_exceptions -from $reset_ports
}
