# Port clock hook for the layout flow

# Give the virtual port clock the latency of the clock tree, at this step and the later ones
puts "pnr: port clock follows the clock tree"
align_virtual_clocks -follow
