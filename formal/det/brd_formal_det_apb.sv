// APB4 access rules for the proofs that drive brd_det_regs
module brd_formal_det_apb (
    input logic        clk,
    input logic        started,
    input logic        apb_psel,
    input logic        apb_penable,
    input logic        apb_pwrite,
    input logic [11:0] apb_paddr,
    input logic [31:0] apb_pwdata,
    input logic [ 3:0] apb_pstrb,
    input logic        apb_pready
);

  logic apb_wait_q;
  logic [11:0] apb_paddr_q;
  logic apb_pwrite_q;
  logic [31:0] apb_pwdata_q;
  logic [3:0] apb_pstrb_q;

  always_ff @(posedge clk) begin
    apb_wait_q   <= apb_psel && !(apb_penable && apb_pready);
    apb_paddr_q  <= apb_paddr;
    apb_pwrite_q <= apb_pwrite;
    apb_pwdata_q <= apb_pwdata;
    apb_pstrb_q  <= apb_pstrb;
  end

  always_comb begin
    if (!started) begin
      m_apb_idle_at_start : assume (!apb_psel);
    end else if (apb_wait_q) begin
      m_apb_access :
      assume (apb_psel && apb_penable && apb_paddr == apb_paddr_q &&
              apb_pwrite == apb_pwrite_q && apb_pwdata == apb_pwdata_q &&
              apb_pstrb == apb_pstrb_q);
    end else begin
      m_apb_setup : assume (!apb_penable);
    end
  end

endmodule
