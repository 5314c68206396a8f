// Output beat queue of DEPTH entries and a registered head. A push into an
// empty queue goes straight to the head, so a beat can leave in the cycle
// after its push. The writer keeps the credit count and never pushes into a
// full queue.
module brd_eq_out_fifo #(
    parameter  int DEPTH = 64,
    parameter  int WIDTH = 64,
    localparam int PTR_W = $clog2(DEPTH),
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             push_valid,
    input  logic [WIDTH-1:0] push_entry,
    output logic             head_valid,
    output logic [WIDTH-1:0] head_entry,
    input  logic             head_ready
);

  if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : gen_depth
    $error("brd_eq_out_fifo: DEPTH must be a power of two");
  end

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [COUNT_W-1:0] count_t;

  // Synthesis takes an array of at most 4,096 bits as flops, so the entries
  // are kept in slices of a width that fits.
  localparam int ARRAY_BITS_MAX = 4096;
  localparam int SLICES = (DEPTH * WIDTH + ARRAY_BITS_MAX - 1) / ARRAY_BITS_MAX;
  localparam int SLICE_W = (WIDTH + SLICES - 1) / SLICES;

  logic [SLICES*SLICE_W-1:0] push_wide;
  logic [SLICES*SLICE_W-1:0] read_wide;
  ptr_t write_ptr;
  ptr_t read_ptr;
  count_t memory_count;
  logic head_free;
  logic head_from_memory;
  logic head_from_push;
  logic memory_write;

  assign head_free = !head_valid || head_ready;
  assign head_from_memory = head_free && memory_count != '0;
  assign head_from_push = head_free && memory_count == '0 && push_valid;
  assign memory_write = push_valid && !head_from_push;

  // Pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= '0;
    end else if (memory_write) begin
      write_ptr <= write_ptr + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr <= '0;
    end else if (head_from_memory) begin
      read_ptr <= read_ptr + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      memory_count <= '0;
    end else if (memory_write != head_from_memory) begin
      memory_count <= memory_write ? memory_count + 1'b1 : memory_count - 1'b1;
    end
  end

  // Entries
  assign push_wide = (SLICES * SLICE_W)'(push_entry);

  for (genvar slice = 0; slice < SLICES; slice++) begin : gen_slice
    logic [SLICE_W-1:0] memory[DEPTH];

    always_ff @(posedge clk) begin
      if (memory_write) begin
        memory[write_ptr] <= push_wide[slice*SLICE_W+:SLICE_W];
      end
    end

    assign read_wide[slice*SLICE_W+:SLICE_W] = memory[read_ptr];
  end

  // Head
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
    end else if (head_free) begin
      head_valid <= head_from_memory || head_from_push;
    end
  end

  always_ff @(posedge clk) begin
    if (head_from_memory) begin
      head_entry <= read_wide[WIDTH-1:0];
    end else if (head_from_push) begin
      head_entry <= push_entry;
    end
  end

endmodule
