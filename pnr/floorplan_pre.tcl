# Reset paths untimed while the netlist is placed at the floorplan
#
# The reset input fans out to every register unbuffered until placement builds its tree,
# so its paths would dominate the floorplan's timing repair and size up reset logic for
# nothing. We time data paths only here, and the exception is taken back before the
# floorplan's constraints are written.
set_false_path -from [get_ports rst_n]
