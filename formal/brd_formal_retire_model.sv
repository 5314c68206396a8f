// Retire side of the datapath as a delay line of last columns
module brd_formal_retire_model
  import brd_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  sched_cmd_valid,
    input  issue_cmd_t            sched_cmd,
    output logic       [LAT_LAST_TO_WRITE+NB_COLS:0] line_valid,
    output issue_cmd_t [LAT_LAST_TO_WRITE+NB_COLS:0] line_cmd,
    output logic                  write_valid,
    output issue_cmd_t            write_ctx,
    output logic                  pointer_valid,
    output issue_cmd_t            pointer_ctx
);

  localparam int WRITE_AT = LAT_LAST_TO_WRITE;
  localparam int POINTER_AT = LAT_LAST_TO_WRITE + 1;
  localparam int LENGTH = POINTER_AT + NB_COLS - 1;

  // Entry i holds the last column that was on sched_cmd i cycles ago. Only
  // its place in the walk is kept, since the retire carries nothing else
  // that brd_sched reads.
  typedef struct packed {
    seq_t   seq;
    layer_t layer;
    group_t group;
  } place_t;

  place_t [LENGTH:0] line_place;

  assign line_valid[0] = sched_cmd_valid && sched_cmd.last_col;
  assign line_place[0] = '{sched_cmd.seq, sched_cmd.layer, sched_cmd.group};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid[LENGTH:1] <= '0;
    end else begin
      line_valid[LENGTH:1] <= line_valid[LENGTH-1:0];
    end
  end

  always_ff @(posedge clk) begin
    line_place[LENGTH:1] <= line_place[LENGTH-1:0];
  end

  always_comb begin
    for (int position = 0; position <= LENGTH; position++) begin
      line_cmd[position] = '0;
      line_cmd[position].seq = line_place[position].seq;
      line_cmd[position].layer = line_place[position].layer;
      line_cmd[position].group = line_place[position].group;
    end
  end

  // Column j of a group is written WRITE_AT + j cycles after its last column
  // and shown on the pointer one cycle later
  always_comb begin
    write_valid = 1'b0;
    write_ctx = '0;
    pointer_valid = 1'b0;
    pointer_ctx = '0;
    for (int column = 0; column < NB_COLS; column++) begin
      if (line_valid[WRITE_AT+column]) begin
        write_valid = 1'b1;
        write_ctx = line_cmd[WRITE_AT+column];
        write_ctx.column = col_t'(column);
      end
      if (line_valid[POINTER_AT+column]) begin
        pointer_valid = 1'b1;
        pointer_ctx = line_cmd[POINTER_AT+column];
        pointer_ctx.column = col_t'(column);
      end
    end
  end

endmodule
