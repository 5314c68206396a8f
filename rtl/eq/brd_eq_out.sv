// Sector output. Every FIR beat and end token goes through a delay line as
// long as the mark search, so when a beat leaves it the read's outcome is
// known if the beat holds data. From the mark's beat on we build each output
// beat from two FIR beats and the mark's offset, and a read's end token closes
// its sector with a padded beat or the zero beat of a miss. Every issued beat
// or token gives at most one output beat, so the NCO's credit is the FIFO's
// depth less the beats and tokens in flight and the beats queued.
module brd_eq_out
  import brd_eq_pkg::*;
#(
    parameter int OUT_W  = 8,
    parameter int N_TAPS = 10,
    parameter int N_BITS = 36480
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input  brd_eq_params_t [      READ_SLOTS-1:0]               in_units_params,
    input  logic                                                fir_units_valid,
    input  brd_eq_beat_t                                        fir_units_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [SAMPLES_PER_BEAT-1:0][   OUT_W-1:0] fir_units_y,
    input  logic           [          N_TAPS-1:0][  COEF_W-1:0] fir_out_coef,
    input  logic                                                sync_units_valid,
    input  brd_eq_mark_t                                        sync_units_mark,
    input  logic                                                zps_out_valid,
    input  logic           [       READ_ID_W-1:0]               zps_out_read,
    input  logic signed    [         ANGLE_W-1:0]               zps_out_phase,
    input  logic signed    [         ANGLE_W-1:0]               zps_out_delta,
    input  logic                                                nco_out_issue,
    output logic                                                out_nco_ready,
    output logic                                                out_in_release,
    output logic           [       READ_ID_W-1:0]               out_in_release_read,
    output logic                                                m_axis_tvalid,
    input  logic                                                m_axis_tready,
    output logic           [SAMPLES_PER_BEAT*OUT_W-1:0]         m_axis_tdata,
    output logic                                                m_axis_tlast,
    output logic           [           TAG_W-1:0]               m_axis_tuser,
    output logic                                                out_regs_done,
    output logic                                                out_regs_found,
    output logic                                                out_regs_short,
    output logic                                                out_regs_miss,
    output logic           [          N_TAPS-1:0][  COEF_W-1:0] out_regs_coef,
    output logic           [        PERIOD_W-1:0]               out_regs_period,
    output logic signed    [         ANGLE_W-1:0]               out_regs_phase,
    output logic signed    [         ANGLE_W-1:0]               out_regs_delta
);

  // The delay covers brd_eq_sync from a beat on fir_units_valid to its
  // outcome on sync_units_valid, which is bypassed into the exit stage.
  localparam int MARK_DELAY = 8;
  localparam int DEPTH = 64;
  localparam int CREDIT_W = $clog2(DEPTH + 1);
  localparam int SECTOR_BEATS = N_BITS / SAMPLES_PER_BEAT;
  localparam int SECTOR_W = $clog2(SECTOR_BEATS + 1);
  localparam int OFFSET_W = $clog2(SAMPLES_PER_BEAT);
  localparam logic [OFFSET_W-1:0] WHOLE_BEAT = OFFSET_W'(SAMPLES_PER_BEAT - 1);
  localparam logic [SECTOR_W-1:0] FINAL_BEAT = SECTOR_W'(SECTOR_BEATS - 1);

  if (N_BITS % SAMPLES_PER_BEAT != 0 || N_BITS < SAMPLES_PER_BEAT) begin : gen_bits
    $error("N_BITS must be a positive multiple of 8");
  end

  typedef logic [SAMPLES_PER_BEAT-1:0][OUT_W-1:0] samples_t;

  typedef struct packed {
    logic end_token;
    logic [READ_ID_W-1:0] read;
    logic [BEAT_W-1:0] beat;
    logic [PERIOD_W-1:0] period;
    logic [N_TAPS-1:0][COEF_W-1:0] coef;
  } item_t;

  // Output beat, with the outcome of its read on the last beat
  typedef struct packed {
    samples_t samples;
    logic last;
    logic [READ_ID_W-1:0] read;
    logic found;
    logic short_read;
    logic miss;
  } entry_t;

  // Delay line
  item_t fir_item;
  logic [MARK_DELAY-1:0] delay_valid;
  item_t delay_item[MARK_DELAY];
  samples_t delay_samples[MARK_DELAY];

  always_comb begin
    fir_item.end_token = fir_units_beat.end_token;
    fir_item.read = fir_units_beat.read;
    fir_item.beat = fir_units_beat.beat;
    fir_item.period = fir_units_beat.period;
    fir_item.coef = fir_out_coef;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_valid <= '0;
    end else begin
      delay_valid <= {delay_valid[MARK_DELAY-2:0], fir_units_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (fir_units_valid) begin
      delay_item[0] <= fir_item;
      delay_samples[0] <= fir_units_y;
    end
  end

  for (genvar stage = 1; stage < MARK_DELAY; stage++) begin : gen_delay
    always_ff @(posedge clk) begin
      if (delay_valid[stage-1]) begin
        delay_item[stage] <= delay_item[stage-1];
        delay_samples[stage] <= delay_samples[stage-1];
      end
    end
  end

  logic exit_valid;
  item_t exit_item;
  samples_t exit_samples;
  logic exit_beat;
  logic exit_end;

  assign exit_valid = delay_valid[MARK_DELAY-1];
  assign exit_item = delay_item[MARK_DELAY-1];
  assign exit_samples = delay_samples[MARK_DELAY-1];
  assign exit_beat = exit_valid && !exit_item.end_token;
  assign exit_end = exit_valid && exit_item.end_token;

  // Outcomes of the reads in flight
  logic [READ_SLOTS-1:0] mark_valid;
  brd_eq_mark_t mark_store[READ_SLOTS];

  for (genvar slot = 0; slot < READ_SLOTS; slot++) begin : gen_mark
    logic mark_set;
    logic mark_clear;

    assign mark_set = sync_units_valid && sync_units_mark.read == READ_ID_W'(slot);
    assign mark_clear = exit_end && exit_item.read == READ_ID_W'(slot);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        mark_valid[slot] <= 1'b0;
      end else if (mark_set || mark_clear) begin
        mark_valid[slot] <= mark_set;
      end
    end

    always_ff @(posedge clk) begin
      if (mark_set) begin
        mark_store[slot] <= sync_units_mark;
      end
    end
  end

  logic mark_bypass;
  logic mark_known;
  // The read field of a stored outcome is its slot, so only the bypass reads it
  /* verilator lint_off UNUSEDSIGNAL */
  brd_eq_mark_t exit_mark;
  /* verilator lint_on UNUSEDSIGNAL */

  assign mark_bypass = sync_units_valid && sync_units_mark.read == exit_item.read;
  assign mark_known = mark_bypass || mark_valid[exit_item.read];
  assign exit_mark = mark_bypass ? sync_units_mark : mark_store[exit_item.read];

  // Sector state of the read at the exit
  logic started;
  logic complete;
  logic [SECTOR_W-1:0] emitted;
  samples_t previous;
  logic pending_valid;
  logic pending_last;
  samples_t pending;

  logic found;
  logic mark_beat;
  logic form;
  logic form_last;
  logic whole_beat;
  samples_t formed;
  samples_t padded;

  assign found = mark_known && exit_mark.found;
  assign mark_beat = exit_beat && found && !started && exit_item.beat == exit_mark.beat;
  assign form = exit_beat && started && !complete;
  assign form_last = emitted == FINAL_BEAT;
  assign whole_beat = exit_mark.offset == WHOLE_BEAT;

  // Realignment
  // Output sample j is sample j + o + 1 of the previous beat and the current
  // one laid end to end.
  always_comb begin
    logic [2*SAMPLES_PER_BEAT-1:0][OUT_W-1:0] joined;
    logic [2*SAMPLES_PER_BEAT-1:0][OUT_W-1:0] tail;
    joined = {exit_samples, previous};
    tail = {samples_t'('0), previous};
    formed = '0;
    padded = '0;
    for (int offset = 0; offset < SAMPLES_PER_BEAT; offset++) begin
      if (exit_mark.offset == OFFSET_W'(offset)) begin
        for (int j = 0; j < SAMPLES_PER_BEAT; j++) begin
          formed[j] = joined[offset+1+j];
          padded[j] = tail[offset+1+j];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started  <= 1'b0;
      complete <= 1'b0;
      emitted  <= '0;
    end else if (exit_end) begin
      started  <= 1'b0;
      complete <= 1'b0;
      emitted  <= '0;
    end else if (mark_beat) begin
      started <= 1'b1;
    end else if (form) begin
      complete <= form_last;
      emitted  <= emitted + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (mark_beat || form) begin
      previous <= exit_samples;
    end
  end

  // Push stage
  // A beat of offset 7 is a whole FIR beat and can be the last of a short
  // sector, so it waits in the pending register for the next beat or the end
  // token. A pending beat that is known to be last goes out in the next
  // cycle, which never has a push of its own.
  logic push_next;
  logic push_valid;
  entry_t push_entry;
  logic push_from_pending;
  logic end_found;
  logic end_short;
  logic new_beat;

  assign end_found = exit_end && found;
  assign end_short = end_found && !complete;
  assign push_from_pending = pending_valid &&
      (pending_last || (form && whole_beat) || (end_short && whole_beat));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_valid <= 1'b0;
      pending_last  <= 1'b0;
    end else if (push_from_pending || (form && whole_beat)) begin
      pending_valid <= form && whole_beat;
      pending_last  <= form && form_last;
    end
  end

  always_ff @(posedge clk) begin
    if (form && whole_beat) begin
      pending <= formed;
    end
  end

  assign push_next = push_from_pending || (form && !whole_beat) || (exit_end && !complete);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_valid <= 1'b0;
    end else begin
      push_valid <= push_next;
    end
  end

  always_ff @(posedge clk) begin
    if (push_next) begin
      push_entry.read <= exit_item.read;
      if (push_from_pending) begin
        push_entry.samples <= pending;
        push_entry.last <= pending_last || end_short;
        push_entry.found <= 1'b1;
        push_entry.short_read <= end_short;
        push_entry.miss <= 1'b0;
      end else if (form) begin
        push_entry.samples <= formed;
        push_entry.last <= form_last;
        push_entry.found <= 1'b1;
        push_entry.short_read <= 1'b0;
        push_entry.miss <= 1'b0;
      end else begin
        push_entry.samples <= (end_short && !whole_beat) ? padded : '0;
        push_entry.last <= 1'b1;
        push_entry.found <= found;
        push_entry.short_read <= end_short;
        push_entry.miss <= !found;
      end
    end
  end

  // Credit
  // A beat or token that leaves the delay line without forming a new output
  // beat gives its credit back, and so does every beat taken from m_axis.
  logic [CREDIT_W-1:0] reserved;
  logic [CREDIT_W-1:0] reserved_next;
  logic credit;
  logic retire;
  logic fire;

  assign new_beat = form || (exit_end && !complete && !(found && whole_beat && pending_valid));
  assign retire = exit_valid && !new_beat;
  assign fire = m_axis_tvalid && m_axis_tready;
  assign reserved_next = reserved + CREDIT_W'(nco_out_issue) - CREDIT_W'(retire) -
      CREDIT_W'(fire);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved <= '0;
      credit <= 1'b0;
    end else begin
      reserved <= reserved_next;
      credit <= reserved_next < CREDIT_W'(DEPTH);
    end
  end

  // The flops come out of a random power-up state only at the reset's first
  // edge when the reset was already low, so the reset also masks the credit
  // and the output valid.
  assign out_nco_ready = rst_n && credit;

  // Output queue
  entry_t head;
  logic head_valid;

  assign m_axis_tvalid = rst_n && head_valid;

  brd_eq_out_fifo #(
      .DEPTH(DEPTH),
      .WIDTH($bits(entry_t))
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_entry(push_entry),
      .head_valid(head_valid),
      .head_entry(head),
      .head_ready(m_axis_tready)
  );

  assign m_axis_tdata = head.samples;
  assign m_axis_tlast = head.last;
  assign m_axis_tuser = in_units_params[head.read].tag;

  // Read-back values of the reads in flight
  logic [N_TAPS-1:0][COEF_W-1:0] coef_store[READ_SLOTS];
  logic [PERIOD_W-1:0] period_store[READ_SLOTS];
  logic [ANGLE_W-1:0] phase_store[READ_SLOTS];
  logic [ANGLE_W-1:0] delta_store[READ_SLOTS];

  for (genvar slot = 0; slot < READ_SLOTS; slot++) begin : gen_store
    always_ff @(posedge clk) begin
      if (zps_out_valid && zps_out_read == READ_ID_W'(slot)) begin
        phase_store[slot] <= zps_out_phase;
        delta_store[slot] <= zps_out_delta;
      end
    end

    // The last beat to write is beat m_d, the last that an output beat uses,
    // so the set is in place before the sector's last beat is queued.
    always_ff @(posedge clk) begin
      if ((mark_beat || form) && exit_item.read == READ_ID_W'(slot)) begin
        coef_store[slot]   <= exit_item.coef;
        period_store[slot] <= exit_item.period;
      end
    end
  end

  // Sector done
  assign out_regs_done = fire && head.last;
  assign out_regs_found = head.found;
  assign out_regs_short = head.short_read;
  assign out_regs_miss = head.miss;
  assign out_regs_coef = coef_store[head.read];
  assign out_regs_period = period_store[head.read];
  assign out_regs_phase = phase_store[head.read];
  assign out_regs_delta = delta_store[head.read];

  // Slot release
  // A sector that is complete can be taken before its read has closed, and
  // the slot is freed only once both have happened, so a read still being
  // drained never loses its parameters.
  logic [READ_SLOTS-1:0] closed;
  logic [READ_SLOTS-1:0] taken;
  logic release_on_take;
  logic release_on_close;

  assign release_on_take = out_regs_done &&
      (closed[head.read] || (exit_end && exit_item.read == head.read));
  assign release_on_close = exit_end && taken[exit_item.read];

  for (genvar slot = 0; slot < READ_SLOTS; slot++) begin : gen_release
    logic close_here;
    logic take_here;
    logic release_here;

    assign close_here = exit_end && exit_item.read == READ_ID_W'(slot);
    assign take_here = out_regs_done && head.read == READ_ID_W'(slot);
    assign release_here = out_in_release && out_in_release_read == READ_ID_W'(slot);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        closed[slot] <= 1'b0;
        taken[slot] <= 1'b0;
      end else begin
        if (release_here || close_here) begin
          closed[slot] <= !release_here;
        end
        if (release_here || take_here) begin
          taken[slot] <= !release_here;
        end
      end
    end
  end

  assign out_in_release = release_on_take || release_on_close;
  assign out_in_release_read = release_on_take ? head.read : exit_item.read;

endmodule
