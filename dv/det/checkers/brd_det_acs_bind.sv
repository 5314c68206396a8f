// Checker of every brd_det_acs
bind brd_det_acs brd_det_acs_checker #(
    .BACKWARD(BACKWARD)
) u_acs_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .start(start),
    .step (step),
    .bm   (bm),
    .pm   (pm)
);
