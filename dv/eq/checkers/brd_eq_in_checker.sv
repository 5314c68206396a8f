// Assertions and cover points of brd_eq_in: input stream, framing, parameter slots
module brd_eq_in_checker
  import brd_eq_pkg::*;
#(
    parameter int ADC_W  = 7,
    parameter int N_TAPS = 10
) (
    input logic                                                              clk,
    input logic                                                              rst_n,
    input logic                                                              s_axis_tvalid,
    input logic                                                              s_axis_tready,
    input logic            [SAMPLES_PER_BEAT*ADC_W-1:0]                      s_axis_tdata,
    input logic                                                              s_axis_tlast,
    input logic            [               TAG_W-1:0]                        s_axis_tuser,
    input brd_eq_params_t                                                    regs_in_params,
    input logic                                                              regs_in_load_pending,
    input logic            [              N_TAPS-1:0][COEF_W-1:0]            regs_in_shadow,
    input logic                                                              in_regs_load_taken,
    input logic                                                              in_regs_read_open,
    input logic                                                              in_regs_length_error,
    input brd_eq_params_t  [          READ_SLOTS-1:0]                        in_units_params,
    input logic            [          READ_SLOTS-1:0][N_TAPS-1:0][COEF_W-1:0] in_units_load_coef,
    input logic                                                              out_in_release,
    input logic            [           READ_ID_W-1:0]                        out_in_release_read,
    input logic                                                              in_nco_valid,
    input logic                                                              nco_in_ready,
    input logic            [    SAMPLES_PER_BEAT-1:0][ ADC_W-1:0]            in_nco_samples,
    input brd_eq_in_ctrl_t                                                   in_nco_ctrl
);

  localparam int DATA_W = SAMPLES_PER_BEAT * ADC_W;

  // A beat on its way to the window
  typedef struct packed {
    logic [DATA_W-1:0] data;
    brd_eq_in_ctrl_t ctrl;
  } passed_t;

  logic accept;
  logic pass;
  logic read_open;
  int read_beat;
  int read_limit;
  int read_slot;
  int next_slot;
  logic [READ_SLOTS-1:0] in_use;
  passed_t passed[$];

  logic beat_first;
  logic beat_end;
  logic beat_at_limit;
  passed_t beat_passed;

  assign accept = s_axis_tvalid && s_axis_tready;
  assign pass = in_nco_valid && nco_in_ready;

  // Reference framing of the beat on offer
  always_comb begin
    beat_first = !read_open;
    beat_at_limit = beat_first ? regs_in_params.read_beats_max == 16'd1 :
        read_beat == read_limit - 1;
    beat_end = s_axis_tlast || beat_at_limit;
    beat_passed.data = s_axis_tdata;
    beat_passed.ctrl = '{
        read: READ_ID_W'(beat_first ? next_slot : read_slot),
        first: beat_first,
        last: beat_end,
        length_error: beat_at_limit && !s_axis_tlast
    };
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_open <= 1'b0;
      read_beat <= 0;
      read_limit <= 0;
      read_slot <= 0;
      next_slot <= 0;
      in_use <= '0;
      passed.delete();
    end else begin
      if (accept) begin
        passed.push_back(beat_passed);
        if (beat_first) begin
          read_limit <= int'(regs_in_params.read_beats_max);
          read_slot <= next_slot;
          next_slot <= (next_slot + 1) % READ_SLOTS;
          in_use[next_slot] <= 1'b1;
        end
        read_open <= !beat_end;
        read_beat <= beat_end ? 0 : read_beat + 1;
      end
      if (out_in_release) begin
        in_use[out_in_release_read] <= 1'b0;
      end
      if (pass && passed.size() != 0) begin
        void'(passed.pop_front());
      end
    end
  end

  // Input stream rules
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready)
  else $error("s_axis_tready high in reset");

  assert property (@(posedge clk) disable iff (!rst_n)
      in_nco_valid && !nco_in_ready |=> in_nco_valid && $stable(in_nco_samples) && $stable(in_nco_ctrl))
  else $error("beat to the window changed or withdrawn while held");

  // Every accepted beat reaches the window once, in order and unchanged
  assert property (@(posedge clk) disable iff (!rst_n) pass |-> passed.size() != 0)
  else $error("beat to the window that was never accepted");

  assert property (@(posedge clk) disable iff (!rst_n)
      pass && passed.size() != 0 |-> in_nco_samples == passed[0].data && in_nco_ctrl == passed[0].ctrl)
  else $error("beat to the window differs from the accepted beat or its framing");

  assert property (@(posedge clk) disable iff (!rst_n) passed.size() <= 1)
  else $error("%0d accepted beats wait for the window", passed.size());

  // Register side
  assert property (@(posedge clk) disable iff (!rst_n)
      in_regs_load_taken == (accept && beat_first && regs_in_load_pending))
  else $error("load taken outside the first beat of a read with a load pending");

  assert property (@(posedge clk) disable iff (!rst_n) in_regs_read_open == read_open)
  else $error("read open flag %0d, expected %0d", in_regs_read_open, read_open);

  assert property (@(posedge clk) disable iff (!rst_n)
      in_regs_length_error == (accept && beat_at_limit && !s_axis_tlast))
  else $error("length error pulse %0d outside the closing beat of a read without tlast",
              in_regs_length_error);

  // Parameter slots
  // A slot in use in the cycle before has had its write, so any change after
  // it is an overwrite.
  logic [READ_SLOTS-1:0] in_use_before;
  brd_eq_params_t [READ_SLOTS-1:0] params_before;
  logic [READ_SLOTS-1:0][N_TAPS-1:0][COEF_W-1:0] coef_before;
  logic [READ_SLOTS-1:0] slot_changed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_use_before <= '0;
    end else begin
      in_use_before <= in_use;
    end
  end

  always_ff @(posedge clk) begin
    params_before <= in_units_params;
    coef_before   <= in_units_load_coef;
  end

  always_comb begin
    for (int slot = 0; slot < READ_SLOTS; slot++) begin
      slot_changed[slot] = in_use_before[slot] && (in_units_params[slot] != params_before[slot] ||
          (in_units_params[slot].coef_load && in_units_load_coef[slot] != coef_before[slot]));
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) accept && beat_first |-> !in_use[next_slot])
  else $error("read takes parameter slot %0d while it is in use", next_slot);

  assert property (@(posedge clk) disable iff (!rst_n) slot_changed == '0)
  else $error("parameter slots %b overwritten while in use", slot_changed);

  assert property (@(posedge clk) disable iff (!rst_n)
      out_in_release |-> in_use[out_in_release_read])
  else $error("release of parameter slot %0d, which is not in use", out_in_release_read);

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && s_axis_tvalid && !s_axis_tready |-> in_nco_valid && !nco_in_ready ||
      beat_first && in_use[next_slot])
  else $error("input stall without a held beat or a held slot");

  // Framing cases
  cover property (@(posedge clk) disable iff (!rst_n) in_regs_length_error);
  cover property (@(posedge clk) disable iff (!rst_n) accept && beat_first && beat_end);

  cover property (@(posedge clk) disable iff (!rst_n)
      accept && beat_at_limit && !s_axis_tlast);

  cover property (@(posedge clk) disable iff (!rst_n) accept && beat_at_limit && s_axis_tlast);

  cover property (@(posedge clk) disable iff (!rst_n) rst_n && s_axis_tvalid && beat_first &&
      in_use[next_slot]);

  cover property (@(posedge clk) disable iff (!rst_n) in_regs_load_taken);

endmodule
