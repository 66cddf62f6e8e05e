# The synchronous reset is one unbuffered net to every flop until placement buffers it, so
# timing repair in the floorplan step would size cells for it. Leave it out there only.
set_false_path -from [get_ports i_rst_n]
