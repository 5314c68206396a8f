// Assertions and cover points of brd_det_in: input stream, slicing, slot owners
module brd_det_in_checker
  import brd_det_pkg::*;
#(
    parameter int SAMPLE_W = 8,
    parameter int W = 192,
    parameter int A = 32,
    parameter int E = 8,
    parameter int N_BITS = 36480
) (
    input logic                                                      clk,
    input logic                                                      rst_n,
    input logic                                                      s_axis_tvalid,
    input logic                                                      s_axis_tready,
    input logic           [SAMPLES_PER_BEAT*SAMPLE_W-1:0]            s_axis_tdata,
    input logic                                                      s_axis_tlast,
    input logic           [                    TAG_W-1:0]            s_axis_tuser,
    input logic                                                      regs_in_active_bank,
    input logic                                                      in_regs_open,
    input logic                                                      in_regs_open_bank,
    input logic                                                      in_regs_sector_done,
    input logic                                                      in_regs_length_error,
    input logic                                                      in_regs_busy,
    input logic           [                        E-1:0]            in_engine_wr_en,
    input logic           [                        E-1:0]            in_engine_wr_slot,
    input logic           [                        E-1:0][ROW_W-1:0] in_engine_wr_row,
    input logic           [SAMPLES_PER_BEAT*SAMPLE_W-1:0]            in_engine_wr_data,
    input logic           [                        E-1:0]            in_engine_open,
    input logic           [                        E-1:0]            in_engine_open_slot,
    input brd_det_open_t                                             in_engine_open_info,
    input logic           [                        E-1:0]            in_engine_close,
    input logic           [                        E-1:0]            in_engine_close_slot,
    input brd_det_close_t [                        E-1:0]            in_engine_close_info,
    input logic           [                        E-1:0][      1:0] engine_in_release
);

  localparam int PRE = pre_samples(A);
  localparam int CORE_ROWS = W / SAMPLES_PER_BEAT;
  localparam int SECTOR_BEATS = N_BITS / SAMPLES_PER_BEAT;
  localparam int DATA_W = SAMPLES_PER_BEAT * SAMPLE_W;

  // Engine-side view of one accepted beat, checked in the next cycle
  typedef struct {
    logic beat;
    logic [DATA_W-1:0] data;
    logic [E-1:0] wr_en;
    logic [E-1:0] wr_slot;
    logic [E-1:0][ROW_W-1:0] wr_row;
    int wr_window[E];
    logic [E-1:0] wr_first;
    logic [E-1:0] open;
    logic open_slot;
    brd_det_open_t open_info;
    logic [E-1:0] close;
    logic [E-1:0] close_slot;
    brd_det_close_t close_info[E];
    logic abandon;
    int abandon_window;
    int writes;
    logic write_clash;
  } beat_view_t;

  // Slot owner, the global window count of the window in it
  typedef struct {
    logic taken;
    int   window;
  } owner_t;

  // Window state of each engine slot
  typedef enum logic [1:0] {
    SLOT_IDLE,
    SLOT_OPEN,
    SLOT_CLOSED
  } slot_state_t;

  logic accept;
  int sector_beat;
  int sector_base;
  logic sector_open;
  logic sector_bank;
  logic [TAG_W-1:0] sector_tag;
  int next_open;
  beat_view_t view;
  owner_t owner[E][2];
  slot_state_t slot_state[E][2];
  int open_windows;

  logic beat_first;
  logic beat_end;
  logic beat_opens;
  int beat_window;
  int beat_offset;
  logic beat_pre;
  logic beat_bank;

  function automatic int engine_of(input int window);
    return window % E;
  endfunction

  function automatic logic slot_of(input int window);
    return 1'((window / E) % 2);
  endfunction

  assign accept = s_axis_tvalid && s_axis_tready;

  // Position of the beat on offer
  always_comb begin
    beat_first = !sector_open;
    beat_window = SAMPLES_PER_BEAT * sector_beat / W;
    beat_offset = sector_beat - beat_window * CORE_ROWS;
    beat_opens = beat_offset == 0;
    beat_end = s_axis_tlast || sector_beat == SECTOR_BEATS - 1;
    beat_pre = (beat_window + 1) * W < N_BITS &&
        sector_beat >= (beat_window + 1) * CORE_ROWS - PRE / SAMPLES_PER_BEAT;
    beat_bank = beat_first ? regs_in_active_bank : sector_bank;
  end

  // Reference slicer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sector_beat <= 0;
      sector_base <= 0;
      sector_open <= 1'b0;
      sector_bank <= 1'b0;
      sector_tag  <= '0;
      view        <= '{default: '0};
    end else begin
      view <= '{default: '0};
      if (accept) begin
        beat_view_t next;
        int window;
        int engine;
        next = '{default: '0};
        next.beat = 1'b1;
        next.data = s_axis_tdata;
        window = sector_base + beat_window;

        // Core write
        engine = engine_of(window);
        next.wr_en[engine] = 1'b1;
        next.wr_slot[engine] = slot_of(window);
        next.wr_row[engine] = ROW_W'(PRE / SAMPLES_PER_BEAT + beat_offset);
        next.wr_window[engine] = window;
        next.wr_first[engine] = beat_window == 0 && beat_offset == 0;
        next.writes = 1;

        // Post write into the window before
        if (beat_window >= 1 && SAMPLES_PER_BEAT * sector_beat < beat_window * W + A) begin
          engine = engine_of(window - 1);
          next.write_clash |= next.wr_en[engine];
          next.wr_en[engine] = 1'b1;
          next.wr_slot[engine] = slot_of(window - 1);
          next.wr_row[engine] = ROW_W'(PRE / SAMPLES_PER_BEAT + CORE_ROWS + beat_offset);
          next.wr_window[engine] = window - 1;
          next.writes++;
          if (beat_end || SAMPLES_PER_BEAT * (sector_beat + 1) >= beat_window * W + A) begin
            next.close[engine] = 1'b1;
            next.close_slot[engine] = slot_of(window - 1);
            next.close_info[engine] = '{
                core_beats: BEATS_W'(CORE_ROWS),
                post_samples:
                POST_W
                '(
                (
                SAMPLES_PER_BEAT * (beat_offset + 1) < A
                ) ?
                SAMPLES_PER_BEAT * (beat_offset + 1)
                :
                A
                ),
                last: 1'b0,
                tlast: 1'b0
            };
          end
        end

        // Pre write into the window after
        if (beat_pre) begin
          engine = engine_of(window + 1);
          next.write_clash |= next.wr_en[engine];
          next.wr_en[engine] = 1'b1;
          next.wr_slot[engine] = slot_of(window + 1);
          next.wr_row[engine] = ROW_W'(sector_beat - ((beat_window + 1) * CORE_ROWS -
                                                      PRE / SAMPLES_PER_BEAT));
          next.wr_window[engine] = window + 1;
          next.wr_first[engine] = sector_beat ==
              (beat_window + 1) * CORE_ROWS - PRE / SAMPLES_PER_BEAT;
          next.writes++;
          if (beat_end) begin
            next.abandon = 1'b1;
            next.abandon_window = window + 1;
          end
        end

        // Open
        if (beat_opens) begin
          engine = engine_of(window);
          next.open[engine] = 1'b1;
          next.open_slot = slot_of(window);
          next.open_info = '{
              tag: beat_first ? s_axis_tuser : sector_tag,
              first: beat_window == 0,
              bank: beat_bank
          };
        end

        // Close of the last window
        if (beat_end) begin
          engine = engine_of(window);
          next.close[engine] = 1'b1;
          next.close_slot[engine] = slot_of(window);
          next.close_info[engine] = '{
              core_beats: BEATS_W'(beat_offset + 1),
              post_samples: '0,
              last: 1'b1,
              tlast: s_axis_tlast
          };
        end
        view <= next;

        if (beat_first) begin
          sector_bank <= regs_in_active_bank;
          sector_tag  <= s_axis_tuser;
        end
        if (beat_end) begin
          sector_beat <= 0;
          sector_base <= window + 1;
          sector_open <= 1'b0;
        end else begin
          sector_beat <= sector_beat + 1;
          sector_open <= 1'b1;
        end
      end
    end
  end

  // Input stream rules
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready)
  else $error("s_axis_tready high in reset");

  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid && $stable(
      s_axis_tdata
  ) && $stable(
      s_axis_tlast
  ) && $stable(
      s_axis_tuser
  ))
  else $error("input beat changed or withdrawn while held");

  // Register side, in the acceptance cycle
  assert property (@(posedge clk) disable iff (!rst_n) in_regs_open == (accept && beat_opens))
  else $error("in_regs_open %0d outside the first core beat of a window", in_regs_open);

  assert property (@(posedge clk) disable iff (!rst_n)
      in_regs_open |-> in_regs_open_bank == beat_bank)
  else $error("window opened on bank %0d, the sector has the other", in_regs_open_bank);

  assert property (@(posedge clk) disable iff (!rst_n) in_regs_busy == sector_open)
  else
    $error(
        "in_regs_busy %0d while the sector is %0s", in_regs_busy, sector_open ? "open" : "closed"
    );

  assert property (@(posedge clk) disable iff (!rst_n) in_regs_sector_done == $past(
      accept && beat_end
  ))
  else $error("sector done pulse not in the cycle after the last beat");

  assert property (@(posedge clk) disable iff (!rst_n) in_regs_length_error == $past(
      accept && beat_end && !(s_axis_tlast && sector_beat == SECTOR_BEATS - 1)
  ))
  else $error("length error pulse wrong");

  // Engine side against the reference slicer
  logic [E-1:0] wr_slot_bad;
  logic [E-1:0] close_bad;

  always_comb begin
    for (int engine = 0; engine < E; engine++) begin
      wr_slot_bad[engine] = view.wr_en[engine] &&
          (in_engine_wr_slot[engine] != view.wr_slot[engine] ||
           in_engine_wr_row[engine] != view.wr_row[engine]);
      close_bad[engine] = view.close[engine] &&
          (in_engine_close_slot[engine] != view.close_slot[engine] ||
           in_engine_close_info[engine] != view.close_info[engine]);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) in_engine_wr_en == view.wr_en)
  else $error("writes to engines %b, expected %b", in_engine_wr_en, view.wr_en);

  assert property (@(posedge clk) disable iff (!rst_n) wr_slot_bad == '0)
  else $error("write slot or row wrong on engines %b", wr_slot_bad);

  assert property (@(posedge clk) disable iff (!rst_n) view.beat |-> in_engine_wr_data == view.data)
  else $error("write data differs from the accepted beat");

  assert property (@(posedge clk) disable iff (!rst_n) in_engine_open == view.open)
  else $error("opens on engines %b, expected %b", in_engine_open, view.open);

  logic open_bad;

  always_comb begin
    open_bad = 1'b0;
    for (int engine = 0; engine < E; engine++) begin
      if (view.open[engine] && (in_engine_open_slot[engine] != view.open_slot ||
                                in_engine_open_info != view.open_info)) begin
        open_bad = 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !open_bad)
  else $error("open slot or record wrong");

  assert property (@(posedge clk) disable iff (!rst_n) in_engine_close == view.close)
  else $error("closes on engines %b, expected %b", in_engine_close, view.close);

  assert property (@(posedge clk) disable iff (!rst_n) close_bad == '0)
  else $error("close slot or record wrong on engines %b", close_bad);

  // Write count of a beat
  assert property (@(posedge clk) disable iff (!rst_n) $countones(in_engine_wr_en) <= 2)
  else $error("%0d writes in one beat", $countones(in_engine_wr_en));

  assert property (@(posedge clk) disable iff (!rst_n) view.beat |-> view.writes <= 2)
  else $error("the window size lets one beat write %0d slots", view.writes);

  assert property (@(posedge clk) disable iff (!rst_n) view.beat |-> !view.write_clash)
  else $error("two writes of one beat to one engine");

  // Close records in range
  logic [E-1:0] close_range_bad;

  always_comb begin
    for (int engine = 0; engine < E; engine++) begin
      close_range_bad[engine] = in_engine_close[engine] &&
          (int'(in_engine_close_info[engine].post_samples) > A ||
           int'(in_engine_close_info[engine].core_beats) > CORE_ROWS ||
           in_engine_close_info[engine].core_beats == '0);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) close_range_bad == '0)
  else $error("close record out of range on engines %b", close_range_bad);

  // Opens in order of the global window count
  logic open_order_bad;

  always_comb begin
    open_order_bad = 1'b0;
    for (int engine = 0; engine < E; engine++) begin
      if (in_engine_open[engine] && (engine != engine_of(
              next_open
          ) || in_engine_open_slot[engine] != slot_of(
              next_open
          ))) begin
        open_order_bad = 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) $countones(in_engine_open) <= 1)
  else $error("two opens in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) !open_order_bad)
  else $error("open out of order, window %0d expected", next_open);

  // Slot owners and window states
  // A write takes a free slot only as the first write of its window and
  // must otherwise land in a slot that its own window holds.
  logic [E-1:0] owner_bad;
  logic [E-1:0] state_bad;
  logic [E-1:0] release_bad;

  always_comb begin
    for (int engine = 0; engine < E; engine++) begin
      owner_t target;
      target = owner[engine][in_engine_wr_slot[engine]];
      owner_bad[engine] = 1'b0;
      if (in_engine_wr_en[engine] && view.wr_en[engine]) begin
        owner_bad[engine] = view.wr_first[engine] ? target.taken :
            !target.taken || target.window != view.wr_window[engine];
      end
      state_bad[engine] =
          (in_engine_open[engine] &&
           slot_state[engine][in_engine_open_slot[engine]] == SLOT_OPEN) ||
          (in_engine_close[engine] &&
           slot_state[engine][in_engine_close_slot[engine]] != SLOT_OPEN &&
           !(in_engine_open[engine] && in_engine_open_slot[engine] == in_engine_close_slot[engine]));
      release_bad[engine] = 1'b0;
      for (int slot = 0; slot < 2; slot++) begin
        if (engine_in_release[engine][slot] &&
            (!owner[engine][slot].taken || slot_state[engine][slot] != SLOT_CLOSED)) begin
          release_bad[engine] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_open <= 0;
      open_windows <= 0;
      for (int engine = 0; engine < E; engine++) begin
        for (int slot = 0; slot < 2; slot++) begin
          owner[engine][slot] <= '{taken: 1'b0, window: 0};
          slot_state[engine][slot] <= SLOT_IDLE;
        end
      end
    end else begin
      int opened;
      opened = open_windows;
      for (int engine = 0; engine < E; engine++) begin
        for (int slot = 0; slot < 2; slot++) begin
          if (engine_in_release[engine][slot]) begin
            owner[engine][slot].taken <= 1'b0;
            slot_state[engine][slot]  <= SLOT_IDLE;
          end
        end
        if (view.wr_en[engine] && view.wr_first[engine]) begin
          owner[engine][view.wr_slot[engine]] <= '{taken: 1'b1, window: view.wr_window[engine]};
        end
        if (in_engine_open[engine]) begin
          slot_state[engine][in_engine_open_slot[engine]] <= SLOT_OPEN;
          opened++;
        end
        if (in_engine_close[engine]) begin
          slot_state[engine][in_engine_close_slot[engine]] <= SLOT_CLOSED;
          opened--;
        end
      end
      if (view.abandon) begin
        owner[engine_of(view.abandon_window)][slot_of(view.abandon_window)].taken <= 1'b0;
      end
      if (in_engine_open != '0) next_open <= next_open + 1;
      open_windows <= opened;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) owner_bad == '0)
  else $error("write into a slot that its window does not hold, engines %b", owner_bad);

  assert property (@(posedge clk) disable iff (!rst_n) state_bad == '0)
  else $error("open of an open slot or close of a window not open, engines %b", state_bad);

  assert property (@(posedge clk) disable iff (!rst_n) release_bad == '0)
  else $error("release of a slot not held by a closed window, engines %b", release_bad);

  // Every window of a sector is closed once its last beat is through
  assert property (@(posedge clk) disable iff (!rst_n) in_regs_sector_done |=> open_windows == 0)
  else $error("%0d windows left open after the sector end", open_windows);

  // Stalls only on a slot still held
  logic beat_slot_held;

  always_comb begin
    int window;
    window = sector_base + beat_window + (beat_first ? 0 : 1);
    beat_slot_held = owner[engine_of(window)][slot_of(window)].taken;
  end

  // The rst_n term covers the edge that ends reset, where tready was still
  // held low
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && !s_axis_tready |-> (beat_first || (beat_pre && beat_offset == CORE_ROWS - PRE / SAMPLES_PER_BEAT))
      && beat_slot_held)
  else $error("stall without a held slot");

  // Framing and slot cases
  cover property (@(posedge clk) disable iff (!rst_n) accept && beat_first && beat_end);

  cover property (@(posedge clk) disable iff (!rst_n)
      accept && s_axis_tlast && sector_beat != SECTOR_BEATS - 1);

  cover property (@(posedge clk) disable iff (!rst_n)
      accept && !s_axis_tlast && sector_beat == SECTOR_BEATS - 1);

  cover property (@(posedge clk) disable iff (!rst_n) accept && beat_end && beat_pre);

  cover property (@(posedge clk) disable iff (!rst_n) rst_n && s_axis_tvalid && !s_axis_tready);

  cover property (@(posedge clk) disable iff (!rst_n)
      rst_n && s_axis_tvalid && !s_axis_tready && !beat_first);

endmodule
