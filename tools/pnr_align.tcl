# sourced before each layout step: the virtual clock of the port delays takes the arrival of
# the tree at the registers, early and late, and keeps it through the step and its write_sdc
align_virtual_clocks -follow
