// Retire side of the datapath as the unit contracts time it
module brd_formal_retire_model
  import brd_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       sched_cmd_valid,
    input  issue_cmd_t sched_cmd,
    output logic       retire_valid,
    output issue_cmd_t retire_ctx,
    output logic       write_valid,
    output issue_cmd_t write_ctx,
    output logic       pointer_valid,
    output issue_cmd_t pointer_ctx,
    output logic       phase_overlap
);

  localparam int DELAY = LAT_LAST_TO_RETIRE;
  localparam int WRITE_DELAY = LAT_MEM_WRITE;

  // Last columns on their way to the output phase
  logic [DELAY:1] last_valid;
  issue_cmd_t [DELAY:1] last_cmd;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid <= '0;
    end else begin
      last_valid <= {last_valid[DELAY-1:1], sched_cmd_valid && sched_cmd.last_col};
    end
  end

  always_ff @(posedge clk) begin
    last_cmd <= {last_cmd[DELAY-1:1], sched_cmd};
  end

  // Output phase, one column a cycle
  logic phase_active;
  col_t phase_column;
  issue_cmd_t phase_cmd;

  always_comb begin
    retire_valid = last_valid[DELAY] || phase_active;
    retire_ctx = last_valid[DELAY] ? last_cmd[DELAY] : phase_cmd;
    retire_ctx.column = last_valid[DELAY] ? '0 : phase_column;
    retire_ctx.first_col = retire_ctx.column == '0;
    retire_ctx.last_col = retire_ctx.column == col_t'(NB_COLS - 1);
  end

  assign phase_overlap = last_valid[DELAY] && phase_active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_active <= 1'b0;
      phase_column <= '0;
      phase_cmd <= '0;
    end else begin
      phase_active <= retire_valid && !retire_ctx.last_col;
      if (retire_valid) begin
        phase_column <= retire_ctx.column + col_t'(1);
        phase_cmd <= retire_ctx;
      end
    end
  end

  // APP write and retire pointer
  logic [WRITE_DELAY:0] write_history;
  issue_cmd_t [WRITE_DELAY:0] write_history_ctx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_history <= '0;
      write_history_ctx <= '0;
    end else begin
      write_history <= {write_history[WRITE_DELAY-1:0], retire_valid};
      write_history_ctx <= {write_history_ctx[WRITE_DELAY-1:0], retire_ctx};
    end
  end

  assign write_valid   = write_history[WRITE_DELAY-1];
  assign write_ctx     = write_history_ctx[WRITE_DELAY-1];
  assign pointer_valid = write_history[WRITE_DELAY];
  assign pointer_ctx   = write_history_ctx[WRITE_DELAY];

endmodule
