// Sample slots of one engine. The slicer writes a row of eight samples at a
// time, and the forward and backward units each read one row a cycle through
// their own port. Every slot counts the rows up to its last write, which is
// how far the forward unit may read ahead of the slicer.
module brd_det_slots
  import brd_det_pkg::*;
#(
    parameter int SAMPLE_W = 8,
    parameter int W = 192,
    parameter int A = 32
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          wr_en,
    input  logic                                          wr_slot,
    input  logic [                    ROW_W-1:0]          wr_row,
    input  logic [SAMPLES_PER_BEAT*SAMPLE_W-1:0]          wr_data,
    input  logic [                          1:0]          clear,
    output logic [                          1:0][ROW_W:0] written_rows,
    input  logic                                          fwd_rd_en,
    input  logic                                          fwd_rd_slot,
    // A slot has fewer rows than the row field can count
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [                    ROW_W-1:0]          fwd_rd_row,
    output logic [SAMPLES_PER_BEAT*SAMPLE_W-1:0]          fwd_rd_data,
    output logic [                 SAMPLE_W-1:0]          fwd_rd_next,
    input  logic                                          bwd_rd_en,
    input  logic                                          bwd_rd_slot,
    input  logic [                    ROW_W-1:0]          bwd_rd_row,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [SAMPLES_PER_BEAT*SAMPLE_W-1:0]          bwd_rd_data
);

  localparam int SLOT_ROWS = slot_rows(W, A);
  localparam int ROW_INDEX_W = $clog2(SLOT_ROWS);

  typedef logic [SAMPLES_PER_BEAT*SAMPLE_W-1:0] row_t;

  row_t rows_q[2][SLOT_ROWS];

  // Row storage
  always_ff @(posedge clk) begin
    if (wr_en) begin
      rows_q[wr_slot][ROW_INDEX_W'(wr_row)] <= wr_data;
    end
  end

  // Write pointers
  // A write wins over the clear of its slot, and a lower row than the last
  // one restarts the count. That happens when a first window reuses a slot
  // whose pre rows were written for a window that never opened.
  for (genvar slot = 0; slot < 2; slot++) begin : gen_pointer
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        written_rows[slot] <= '0;
      end else if (wr_en && wr_slot == 1'(slot)) begin
        written_rows[slot] <= (ROW_W + 1)'(wr_row) + 1'b1;
      end else if (clear[slot]) begin
        written_rows[slot] <= '0;
      end
    end
  end

  // Read ports
  // Rows past the last read as zero, so the result is defined where the slot
  // has no power-of-two row count.
  function automatic row_t read_row(input logic slot, input logic [ROW_W-1:0] row);
    return (row < ROW_W'(SLOT_ROWS)) ? rows_q[slot][ROW_INDEX_W'(row)] : '0;
  endfunction

  function automatic logic [SAMPLE_W-1:0] read_first(input logic slot, input logic [ROW_W-1:0] row);
    return (row < ROW_W'(SLOT_ROWS)) ? rows_q[slot][ROW_INDEX_W'(row)][SAMPLE_W-1:0] : '0;
  endfunction

  // The forward port also returns the first sample of the following row,
  // which completes the first branch of a window when its two history
  // samples end a row.
  always_ff @(posedge clk) begin
    if (fwd_rd_en) begin
      fwd_rd_data <= read_row(fwd_rd_slot, fwd_rd_row);
      fwd_rd_next <= read_first(fwd_rd_slot, fwd_rd_row + 1'b1);
    end
  end

  always_ff @(posedge clk) begin
    if (bwd_rd_en) begin
      bwd_rd_data <= read_row(bwd_rd_slot, bwd_rd_row);
    end
  end

endmodule
