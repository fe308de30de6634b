# Floorplan hook: the port clock follows the latency of the built tree from
# here on, kept in the design database for every later step.
align_virtual_clocks -follow clk_port
