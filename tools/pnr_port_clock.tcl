# Port clock of the layout
# The port clock stands for the registers of neighbouring units on the same
# clock tree, so its latency follows this unit's tree from here on. The
# setting is kept in the database, so later steps and the final report keep it.
align_virtual_clocks -follow
