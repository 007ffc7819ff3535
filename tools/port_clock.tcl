# Port clock that follows our clock tree, sourced before the tree is built
# The SDC times every port against the virtual clock clk_ports. From here on
# the router gives that clock the arrival of our own clock at the registers
# as source latency, at every step and in every SDC that it writes.
align_virtual_clocks -follow
