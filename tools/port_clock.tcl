# Port clock on the clock tree's latency

# Keep the virtual clock of the port delays at the latency of the tree from here
# on; the setting is saved with the design and holds in every later step.
align_virtual_clocks -follow
