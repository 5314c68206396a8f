// Reset synchronizer, asserted asynchronously and released on the clock
module brd_rst_sync (
    input  logic clk,
    input  logic rst_n_async,
    output logic rst_n_sync
);

  logic rst_n_meta_q;
  logic rst_n_sync_q;

  // Two-flop release
  always_ff @(posedge clk or negedge rst_n_async) begin
    if (!rst_n_async) begin
      rst_n_meta_q <= 1'b0;
      rst_n_sync_q <= 1'b0;
    end else begin
      rst_n_meta_q <= 1'b1;
      rst_n_sync_q <= rst_n_meta_q;
    end
  end

  assign rst_n_sync = rst_n_sync_q;

endmodule
