# The virtual port clock of the SDC takes the arrival of the tree at the
# registers as its source latency, and keeps it at every later step.
align_virtual_clocks -follow
