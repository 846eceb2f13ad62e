# AMU_LBF
# Some 2,700 ports. Pins are placed on two layers each way on all four edges,
# so a die at 30 % holds them, where one layer each way needed 20 %.
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export CORE_UTILIZATION = 30

# Every registered output and every shift stage needs a string of hold
# buffers at BC, more than one call of the repair may add.
export POST_CTS_TCL = $(PNR_DIR)/repair_hold_rounds.tcl
