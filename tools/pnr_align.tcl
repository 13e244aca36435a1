# Flow hook: the virtual clocks of the port delays follow the latency of the
# clock tree, so that a unit's ports are timed against neighbours behind the
# same tree. laypnr does not take PNR_ALIGN_VIRTUAL_CLOCKS from the environment
# of a step run by the stock flow, so each step that times sets it again.
align_virtual_clocks -follow
