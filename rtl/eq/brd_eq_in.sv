// Read framing and parameter slots. Each read takes the next of READ_SLOTS
// slots in turn at its first beat, where the register values, the pending
// COEF_LOAD flag and the shadow coefficients are copied into it. The slot is
// held until the output unit releases it, and a first beat waits while its
// slot is still held. Accepted beats pass through one register to the NCO.
module brd_eq_in
  import brd_eq_pkg::*;
#(
    parameter int ADC_W  = 7,
    parameter int N_TAPS = 10
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  logic                                                  s_axis_tvalid,
    output logic                                                  s_axis_tready,
    input  logic            [SAMPLES_PER_BEAT*ADC_W-1:0]          s_axis_tdata,
    input  logic                                                  s_axis_tlast,
    input  logic            [               TAG_W-1:0]            s_axis_tuser,
    input  brd_eq_params_t                                        regs_in_params,
    input  logic                                                  regs_in_load_pending,
    input  logic            [              N_TAPS-1:0][COEF_W-1:0] regs_in_shadow,
    output logic                                                  in_regs_load_taken,
    output logic                                                  in_regs_read_open,
    output logic                                                  in_regs_length_error,
    output brd_eq_params_t  [          READ_SLOTS-1:0]            in_units_params,
    output logic            [          READ_SLOTS-1:0][N_TAPS-1:0][COEF_W-1:0] in_units_load_coef,
    input  logic                                                  out_in_release,
    input  logic            [           READ_ID_W-1:0]            out_in_release_read,
    output logic                                                  in_nco_valid,
    input  logic                                                  nco_in_ready,
    output logic            [    SAMPLES_PER_BEAT-1:0][ ADC_W-1:0] in_nco_samples,
    output brd_eq_in_ctrl_t                                       in_nco_ctrl
);

  typedef logic [READ_ID_W-1:0] read_t;
  typedef logic [READ_BEATS_W-1:0] read_beats_t;

  logic accept;
  logic read_active;
  read_beats_t read_beat;
  read_beats_t read_last_index;
  read_t read_slot;
  read_t next_slot;
  logic [READ_SLOTS-1:0] slot_busy;

  logic first_beat;
  logic at_limit;
  logic read_end;
  logic slot_ready;
  logic stage_ready;
  read_t beat_slot;

  // Beat position
  assign first_beat = !read_active;
  assign at_limit = first_beat ? regs_in_params.read_beats_max == read_beats_t'(1) :
      read_beat == read_last_index;
  assign read_end = s_axis_tlast || at_limit;
  assign beat_slot = first_beat ? next_slot : read_slot;

  // Stall rule
  // The rst_n term keeps tready low in reset, where the busy flops read as
  // free. It stays out of accept, so rst_n only ever drives flop resets.
  assign slot_ready = !(first_beat && slot_busy[next_slot]);
  assign stage_ready = !in_nco_valid || nco_in_ready;
  assign s_axis_tready = rst_n && slot_ready && stage_ready;
  assign accept = s_axis_tvalid && slot_ready && stage_ready;

  // Read framing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_active <= 1'b0;
      read_beat   <= '0;
    end else if (accept) begin
      read_active <= !read_end;
      read_beat   <= read_end ? '0 : read_beat + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (accept && first_beat) begin
      read_last_index <= regs_in_params.read_beats_max - 1'b1;
    end
  end

  assign in_regs_read_open = read_active;
  assign in_regs_length_error = accept && at_limit && !s_axis_tlast;

  // Slot ownership
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_slot <= '0;
      next_slot <= '0;
    end else if (accept && first_beat) begin
      read_slot <= next_slot;
      next_slot <= next_slot + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_busy <= '0;
    end else begin
      for (int slot = 0; slot < READ_SLOTS; slot++) begin
        if (accept && first_beat && next_slot == read_t'(slot)) begin
          slot_busy[slot] <= 1'b1;
        end else if (out_in_release && out_in_release_read == read_t'(slot)) begin
          slot_busy[slot] <= 1'b0;
        end
      end
    end
  end

  // Parameter capture at the first beat
  assign in_regs_load_taken = accept && first_beat && regs_in_load_pending;

  for (genvar slot = 0; slot < READ_SLOTS; slot++) begin : gen_slot
    logic slot_taken;

    assign slot_taken = accept && first_beat && next_slot == read_t'(slot);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        in_units_params[slot] <= '0;
      end else if (slot_taken) begin
        in_units_params[slot] <= regs_in_params;
        in_units_params[slot].tag <= s_axis_tuser;
        in_units_params[slot].coef_load <= regs_in_load_pending;
      end
    end

    // The set is copied with or without a load, so a slot never holds
    // unknown coefficients once a read has used it.
    always_ff @(posedge clk) begin
      if (slot_taken) begin
        in_units_load_coef[slot] <= regs_in_shadow;
      end
    end
  end

  // Beat to the sample window
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_nco_valid <= 1'b0;
    end else if (stage_ready) begin
      in_nco_valid <= accept;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      in_nco_samples <= s_axis_tdata;
      in_nco_ctrl <= '{
          read: beat_slot,
          first: first_beat,
          last: read_end,
          length_error: !s_axis_tlast && at_limit
      };
    end
  end

endmodule
