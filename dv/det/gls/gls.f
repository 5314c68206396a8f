// Detector package that the testbenches import, beside a netlist of
// brd_det_top
rtl/det/brd_det_pkg.sv
+define+BRD_DET_GATE_LEVEL
