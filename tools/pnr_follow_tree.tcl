# The virtual clocks of the port delays take the latency of the tree at
# every later step, reports and written constraints included.
align_virtual_clocks -follow
