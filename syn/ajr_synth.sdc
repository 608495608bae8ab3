# Synthesis constraints: those of the layout, with the reset untimed. Paths
# are taken from the top of the tree.

source syn/ajr_top.sdc

# rst_n is not buffered before placement, so synthesis would see the fan-out
# of one net into every register and stretch the clock for it. The layout
# builds the reset tree and times recovery and removal from rst_n.
set_false_path -from [get_ports rst_n]
