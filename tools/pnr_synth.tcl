# Port delays are given against a virtual clock; from here on it follows the
# unit's own clock tree, and the design keeps that setting through every step.
align_virtual_clocks -follow
