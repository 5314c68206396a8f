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

  row_t fwd_row[2];
  row_t bwd_row[2];
  logic [1:0][SAMPLE_W-1:0] fwd_next;
  logic [ROW_W-1:0] fwd_next_row;

  assign fwd_next_row = fwd_rd_row + 1'b1;

  // Row storage
  // Each slot is an array of its own, because synthesis builds a memory
  // from flops only up to 4,096 bits and the two slots together hold 4,224.
  // Rows past the last read as zero, so a read is defined where the slot
  // has no power-of-two row count.
  for (genvar slot = 0; slot < 2; slot++) begin : gen_slot
    row_t rows_q[SLOT_ROWS];

    always_ff @(posedge clk) begin
      if (wr_en && wr_slot == 1'(slot)) begin
        rows_q[ROW_INDEX_W'(wr_row)] <= wr_data;
      end
    end

    assign fwd_row[slot] = (fwd_rd_row < ROW_W'(SLOT_ROWS)) ? rows_q[ROW_INDEX_W'(fwd_rd_row)] : '0;
    assign fwd_next[slot] = (fwd_next_row < ROW_W'(SLOT_ROWS)) ?
        rows_q[ROW_INDEX_W'(fwd_next_row)][SAMPLE_W-1:0] : '0;
    assign bwd_row[slot] = (bwd_rd_row < ROW_W'(SLOT_ROWS)) ? rows_q[ROW_INDEX_W'(bwd_rd_row)] : '0;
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
  // The forward port also returns the first sample of the following row,
  // which completes the first branch of a window when its two history
  // samples end a row.
  always_ff @(posedge clk) begin
    if (fwd_rd_en) begin
      fwd_rd_data <= fwd_row[fwd_rd_slot];
      fwd_rd_next <= fwd_next[fwd_rd_slot];
    end
  end

  always_ff @(posedge clk) begin
    if (bwd_rd_en) begin
      bwd_rd_data <= bwd_row[bwd_rd_slot];
    end
  end

endmodule
