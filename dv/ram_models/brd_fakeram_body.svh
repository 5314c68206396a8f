// Body shared by the fakeram models, included inside each macro module
// after DEPTH and WIDTH are declared.

  reg [WIDTH-1:0] mem[DEPTH];

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end
