// Assertions of brd_eq_regs: ready in reset, the held response and the
// coefficient load
module brd_eq_regs_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        apb_psel,
    input logic        apb_penable,
    input logic        apb_pwrite,
    input logic [31:0] apb_prdata,
    input logic        apb_pready,
    input logic        apb_pslverr,
    input logic        regs_in_load_pending,
    input logic        in_regs_load_taken
);

  assert property (@(posedge clk) apb_pready == rst_n)
  else $error("apb_pready %b with reset %b", apb_pready, rst_n);

  // The response formed in the setup cycle is held through the access phase
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_psel && apb_penable && !apb_pready |=> $stable(apb_prdata) && $stable(apb_pslverr))
  else $error("response changed in the access phase");

  assert property (@(posedge clk) disable iff (!rst_n)
      apb_psel && apb_penable && apb_pwrite |-> apb_prdata == '0)
  else $error("read data on a write");

  assert property (@(posedge clk) disable iff (!rst_n)
      in_regs_load_taken |-> regs_in_load_pending)
  else $error("load taken while none was pending");

  cover property (@(posedge clk) disable iff (!rst_n) apb_psel && apb_penable && apb_pslverr);
  cover property (@(posedge clk) disable iff (!rst_n) in_regs_load_taken);

endmodule
