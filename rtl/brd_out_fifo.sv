// Output beat queue with a registered head, so the stream outputs come
// straight from flops. The writer keeps its own count of the entries it has
// in flight and never pushes into a full queue.
module brd_out_fifo #(
    parameter  int DEPTH   = 8,
    parameter  int WIDTH   = 64,
    localparam int PTR_W   = $clog2(DEPTH),
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             push_valid,
    input  logic [WIDTH-1:0] push_data,
    input  logic             push_last,
    output logic             head_valid,
    output logic [WIDTH-1:0] head_data,
    output logic             head_last,
    input  logic             head_ready
);

  if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : gen_bad_depth
    $error("brd_out_fifo: DEPTH must be a power of two");
  end

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [COUNT_W-1:0] count_t;

  logic [WIDTH-1:0] entry_data[DEPTH];
  logic [DEPTH-1:0] entry_last;
  ptr_t write_ptr;
  ptr_t read_ptr;
  count_t entry_count;
  logic head_load;

  assign head_load = entry_count != '0 && (!head_valid || head_ready);

  // Pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr <= '0;
      entry_count <= '0;
    end else begin
      if (push_valid) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (head_load) begin
        read_ptr <= read_ptr + 1'b1;
      end
      if (push_valid != head_load) begin
        entry_count <= push_valid ? entry_count + 1'b1 : entry_count - 1'b1;
      end
    end
  end

  // Entries
  always_ff @(posedge clk) begin
    if (push_valid) begin
      entry_data[write_ptr] <= push_data;
      entry_last[write_ptr] <= push_last;
    end
  end

  // Head register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
      head_last  <= 1'b0;
    end else if (head_load || head_ready) begin
      head_valid <= head_load;
      head_last  <= head_load && entry_last[read_ptr];
    end
  end

  always_ff @(posedge clk) begin
    if (head_load) begin
      head_data <= entry_data[read_ptr];
    end
  end

endmodule
