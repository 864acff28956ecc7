# Port clock alignment in layout

# Give the virtual clock of the port delays the arrival of the tree at the registers, at every
# later step too. PNR_ALIGN_VIRTUAL_CLOCKS=1 in the environment left LPN-0034 in every step of
# the stock flow, so the command is run here once and kept in the database.
align_virtual_clocks -follow
