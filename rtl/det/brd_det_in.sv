// Input stream ingest and window slicer. Each accepted beat is written into
// the sample slot of its own window and, near a window edge, into the slot of
// the window before (its post rows) or after (its pre rows). We count beats,
// window offset and window index incrementally and keep the engine and slot of
// the previous, current and next window in registers, so no stage divides.
// The engine side sees every write, open and close one cycle after acceptance.
module brd_det_in
  import brd_det_pkg::*;
#(
    parameter int SAMPLE_W = 8,
    parameter int W = 192,
    parameter int A = 32,
    parameter int E = 8,
    parameter int N_BITS = 36480
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic                                                      s_axis_tvalid,
    output logic                                                      s_axis_tready,
    input  logic           [SAMPLES_PER_BEAT*SAMPLE_W-1:0]            s_axis_tdata,
    input  logic                                                      s_axis_tlast,
    input  logic           [                    TAG_W-1:0]            s_axis_tuser,
    input  logic                                                      regs_in_active_bank,
    output logic                                                      in_regs_open,
    output logic                                                      in_regs_open_bank,
    output logic                                                      in_regs_sector_done,
    output logic                                                      in_regs_length_error,
    output logic                                                      in_regs_busy,
    output logic           [                        E-1:0]            in_engine_wr_en,
    output logic           [                        E-1:0]            in_engine_wr_slot,
    output logic           [                        E-1:0][ROW_W-1:0] in_engine_wr_row,
    output logic           [SAMPLES_PER_BEAT*SAMPLE_W-1:0]            in_engine_wr_data,
    output logic           [                        E-1:0]            in_engine_open,
    output logic           [                        E-1:0]            in_engine_open_slot,
    output brd_det_open_t                                             in_engine_open_info,
    output logic           [                        E-1:0]            in_engine_close,
    output logic           [                        E-1:0]            in_engine_close_slot,
    output brd_det_close_t [                        E-1:0]            in_engine_close_info,
    input  logic           [                        E-1:0][      1:0] engine_in_release
);

  localparam int ENGINE_W = (E > 1) ? $clog2(E) : 1;
  localparam int PRE_ROWS = pre_samples(A) / SAMPLES_PER_BEAT;
  localparam int CORE_ROWS = W / SAMPLES_PER_BEAT;
  localparam int POST_ROWS = post_rows(A);
  localparam int PRE_START = CORE_ROWS - PRE_ROWS;
  localparam int SECTOR_BEATS = N_BITS / SAMPLES_PER_BEAT;
  localparam int NUM_WINDOWS = (N_BITS + W - 1) / W;
  localparam int SECTOR_BEAT_W = (SECTOR_BEATS > 1) ? $clog2(SECTOR_BEATS) : 1;
  localparam int WINDOW_W = (NUM_WINDOWS > 1) ? $clog2(NUM_WINDOWS) : 1;

  typedef logic [ENGINE_W-1:0] engine_t;
  typedef logic [BEATS_W-1:0] beats_t;
  typedef logic [ROW_W-1:0] row_t;

  // Where a window lives
  typedef struct packed {
    engine_t engine;
    logic slot;
  } place_t;

  // One slot write of a beat
  typedef struct packed {
    place_t place;
    row_t   row;
  } write_t;

  // One window close of a beat
  typedef struct packed {
    logic valid;
    place_t place;
    brd_det_close_t info;
  } close_t;

  logic accept;
  logic sector_active;
  logic [SECTOR_BEAT_W-1:0] sector_beat;
  beats_t window_offset;
  logic [WINDOW_W-1:0] window_index;
  logic sector_bank;
  logic [TAG_W-1:0] sector_tag;
  place_t open_place;
  place_t core_place;
  place_t post_place;
  place_t open_place_next;
  logic [E-1:0][1:0] slot_busy;

  logic first_beat;
  logic opening;
  logic window_end;
  logic sector_end;
  logic final_beat;
  logic has_next_window;
  logic needs_slot;
  logic open_slot_busy;
  logic slot_ready;
  logic take_slot;
  logic abandon_slot;
  logic beat_bank;
  logic [TAG_W-1:0] beat_tag;
  beats_t core_beats;
  logic [POST_W-1:0] post_samples;
  write_t core_write;
  write_t post_write;
  write_t pre_write;
  logic post_write_en;
  logic pre_write_en;
  close_t core_close;
  close_t post_close;

  // Beat position
  assign first_beat = !sector_active;
  assign opening = window_offset == '0;
  assign window_end = window_offset == beats_t'(CORE_ROWS - 1);
  assign final_beat = sector_beat == SECTOR_BEAT_W'(SECTOR_BEATS - 1);
  assign sector_end = s_axis_tlast || final_beat;
  assign has_next_window = window_index != WINDOW_W'(NUM_WINDOWS - 1);
  assign beat_bank = first_beat ? regs_in_active_bank : sector_bank;
  assign beat_tag = first_beat ? s_axis_tuser : sector_tag;

  // Stall rule
  // A beat that writes a slot for the first time (the first core beat of a
  // sector or the first pre row of the next window) always targets the next
  // window to open. The release is taken from the busy register only, so a
  // slot is free one cycle after its release pulse and tready comes from
  // local flops.
  assign needs_slot = first_beat || (window_offset == beats_t'(PRE_START) && has_next_window);
  assign open_slot_busy = slot_busy[open_place.engine][open_place.slot];

  // The rst_n term keeps tready low in reset, where the busy flops read as
  // free. It stays out of accept, so rst_n only ever drives flop resets.
  assign slot_ready = !(needs_slot && open_slot_busy);
  assign s_axis_tready = rst_n && slot_ready;
  assign accept = s_axis_tvalid && slot_ready;

  // Slot writes of the beat
  always_comb begin
    core_write.place = opening ? open_place : core_place;
    core_write.row = row_t'(PRE_ROWS) + row_t'(window_offset);

    post_write_en = window_index != '0 && window_offset < beats_t'(POST_ROWS);
    post_write.place = opening ? core_place : post_place;
    post_write.row = row_t'(PRE_ROWS + CORE_ROWS) + row_t'(window_offset);

    pre_write_en = has_next_window && window_offset >= beats_t'(PRE_START);
    pre_write.place = open_place;
    pre_write.row = row_t'(window_offset - beats_t'(PRE_START));
  end

  // Window closes of the beat
  // The window before closes once A samples of this one are in its post
  // rows, or with fewer at a sector end. This window closes only at a sector
  // end.
  assign core_beats = window_offset + beats_t'(1);
  assign post_samples = (window_offset == beats_t'(POST_ROWS - 1)) ? POST_W'(A) :
      POST_W'(SAMPLES_PER_BEAT) * POST_W'(core_beats);

  always_comb begin
    post_close.valid = post_write_en && (window_offset == beats_t'(POST_ROWS - 1) || sector_end);
    post_close.place = post_write.place;
    post_close.info = '{
        core_beats: beats_t'(CORE_ROWS),
        post_samples: post_samples,
        last: 1'b0,
        tlast: 1'b0
    };

    core_close.valid = sector_end;
    core_close.place = core_write.place;
    core_close.info = '{
        core_beats: core_beats,
        post_samples: '0,
        last: 1'b1,
        tlast: s_axis_tlast
    };
  end

  // Slot ownership
  // Pre rows of a window that never opens give its slot back at once, and
  // the first window of the next sector takes the same slot.
  assign take_slot = accept && needs_slot;
  assign abandon_slot = accept && sector_end && pre_write_en;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_busy <= '0;
    end else begin
      for (int engine = 0; engine < E; engine++) begin
        for (int slot = 0; slot < 2; slot++) begin
          if ((take_slot || abandon_slot) && open_place.engine == engine_t'(engine) &&
              open_place.slot == slot[0]) begin
            slot_busy[engine][slot] <= !abandon_slot;
          end else if (engine_in_release[engine][slot]) begin
            slot_busy[engine][slot] <= 1'b0;
          end
        end
      end
    end
  end

  // Sector framing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sector_active <= 1'b0;
      sector_beat   <= '0;
      window_offset <= '0;
      window_index  <= '0;
    end else if (accept) begin
      if (sector_end) begin
        sector_active <= 1'b0;
        sector_beat   <= '0;
        window_offset <= '0;
        window_index  <= '0;
      end else begin
        sector_active <= 1'b1;
        sector_beat   <= sector_beat + 1'b1;
        window_offset <= window_end ? '0 : window_offset + 1'b1;
        window_index  <= window_index + WINDOW_W'(window_end);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sector_bank <= 1'b0;
      sector_tag  <= '0;
    end else if (accept && first_beat) begin
      sector_bank <= regs_in_active_bank;
      sector_tag  <= s_axis_tuser;
    end
  end

  // Engine and slot of the windows around the beat
  always_comb begin
    open_place_next = open_place;
    if (open_place.engine == engine_t'(E - 1)) begin
      open_place_next.engine = '0;
      open_place_next.slot   = !open_place.slot;
    end else begin
      open_place_next.engine = open_place.engine + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_place <= '0;
      core_place <= '0;
      post_place <= '0;
    end else if (accept && opening) begin
      open_place <= open_place_next;
      core_place <= open_place;
      post_place <= core_place;
    end
  end

  // Register file side, in the acceptance cycle
  assign in_regs_open = accept && opening;
  assign in_regs_open_bank = beat_bank;
  assign in_regs_busy = sector_active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_regs_sector_done  <= 1'b0;
      in_regs_length_error <= 1'b0;
    end else begin
      in_regs_sector_done  <= accept && sector_end;
      in_regs_length_error <= accept && sector_end && !(s_axis_tlast && final_beat);
    end
  end

  // Engine side, one cycle after acceptance
  for (genvar engine = 0; engine < E; engine++) begin : gen_engine
    logic core_hit;
    logic post_hit;
    logic pre_hit;
    logic core_close_hit;
    logic post_close_hit;
    logic open_hit;

    assign core_hit = core_write.place.engine == engine_t'(engine);
    assign post_hit = post_write_en && post_write.place.engine == engine_t'(engine);
    assign pre_hit = pre_write_en && pre_write.place.engine == engine_t'(engine);
    assign core_close_hit = core_close.valid && core_close.place.engine == engine_t'(engine);
    assign post_close_hit = post_close.valid && post_close.place.engine == engine_t'(engine);
    assign open_hit = opening && open_place.engine == engine_t'(engine);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        in_engine_wr_en[engine] <= 1'b0;
        in_engine_open[engine]  <= 1'b0;
        in_engine_close[engine] <= 1'b0;
      end else begin
        in_engine_wr_en[engine] <= accept && (core_hit || post_hit || pre_hit);
        in_engine_open[engine]  <= accept && open_hit;
        in_engine_close[engine] <= accept && (core_close_hit || post_close_hit);
      end
    end

    always_ff @(posedge clk) begin
      if (accept && core_hit) begin
        in_engine_wr_slot[engine] <= core_write.place.slot;
        in_engine_wr_row[engine]  <= core_write.row;
      end else if (accept && post_hit) begin
        in_engine_wr_slot[engine] <= post_write.place.slot;
        in_engine_wr_row[engine]  <= post_write.row;
      end else if (accept && pre_hit) begin
        in_engine_wr_slot[engine] <= pre_write.place.slot;
        in_engine_wr_row[engine]  <= pre_write.row;
      end
    end

    always_ff @(posedge clk) begin
      if (accept && open_hit) begin
        in_engine_open_slot[engine] <= open_place.slot;
      end
    end

    always_ff @(posedge clk) begin
      if (accept && core_close_hit) begin
        in_engine_close_slot[engine] <= core_close.place.slot;
        in_engine_close_info[engine] <= core_close.info;
      end else if (accept && post_close_hit) begin
        in_engine_close_slot[engine] <= post_close.place.slot;
        in_engine_close_info[engine] <= post_close.info;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      in_engine_wr_data <= s_axis_tdata;
    end
  end

  always_ff @(posedge clk) begin
    if (accept && opening) begin
      in_engine_open_info <= '{tag: beat_tag, first: window_index == '0, bank: beat_bank};
    end
  end

endmodule
