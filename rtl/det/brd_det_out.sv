// In-order merge of the engines' output slots onto m_axis. Window g sits in
// engine g mod E, output slot (g div E) mod 2, and we read its beats one a
// cycle into a short queue whose head drives the stream. Reads are issued
// ahead against a count of queued beats plus the read in flight, so the queue
// never overflows and the stream runs at one beat a cycle when never held.
module brd_det_out
  import brd_det_pkg::*;
#(
    parameter int E = 8
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic            [         E-1:0][       1:0] engine_out_ready,
    input  brd_det_window_t [         E-1:0][       1:0] engine_out_window,
    output logic            [         E-1:0]             out_engine_rd_en,
    output logic                                         out_engine_rd_slot,
    output logic            [   BEATS_W-1:0]             out_engine_rd_beat,
    input  logic            [         E-1:0][PAIR_W-1:0] engine_out_rd_data,
    output logic            [         E-1:0]             out_engine_rd_done,
    output logic                                         out_regs_window_done,
    output logic                                         out_regs_window_bank,
    output logic                                         m_axis_tvalid,
    input  logic                                         m_axis_tready,
    output logic            [OUT_DATA_W-1:0]             m_axis_tdata,
    output logic                                         m_axis_tlast,
    output logic            [     TAG_W-1:0]             m_axis_tuser
);

  localparam int ENGINE_W = (E > 1) ? $clog2(E) : 1;
  localparam logic [ENGINE_W-1:0] LAST_ENGINE = ENGINE_W'(E - 1);
  localparam int PAD_W = OUT_DATA_W / 2 - SYMBOL_W;

  // Three entries cover the loop from a read to the pop that frees its
  // entry, and the fourth keeps the depth a power of two.
  localparam int DEPTH = 4;
  localparam int FILL_W = $clog2(DEPTH + 1);

  if (PAD_W < 0) begin : gen_pad
    $error("two symbols do not fit the output beat");
  end

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic tlast;
    logic window_end;
    logic bank;
  } beat_info_t;

  // Read pointer
  logic [ENGINE_W-1:0] read_engine;
  logic read_slot;
  logic [BEATS_W-1:0] read_beat;
  brd_det_window_t read_window;
  logic read_ready;
  logic read_last;
  logic read_issue;
  logic [FILL_W-1:0] reserved;

  assign read_window = engine_out_window[read_engine][read_slot];
  assign read_ready  = engine_out_ready[read_engine][read_slot];
  assign read_last   = read_beat + 1'b1 == read_window.beats;
  assign read_issue  = read_ready && reserved != FILL_W'(DEPTH);

  // rd_done goes out with the last read rather than with its data, because
  // out_engine_rd_slot names the next window's slot one cycle later.
  always_comb begin
    out_engine_rd_en = '0;
    out_engine_rd_done = '0;
    out_engine_rd_en[read_engine] = read_issue;
    out_engine_rd_done[read_engine] = read_issue && read_last;
  end

  assign out_engine_rd_slot = read_slot;
  assign out_engine_rd_beat = read_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_beat <= '0;
    end else if (read_issue) begin
      read_beat <= read_last ? '0 : read_beat + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_engine <= '0;
      read_slot   <= 1'b0;
    end else if (read_issue && read_last) begin
      read_engine <= (read_engine == LAST_ENGINE) ? '0 : read_engine + 1'b1;
      read_slot   <= read_slot ^ (read_engine == LAST_ENGINE);
    end
  end

  // Read in flight
  logic flight_valid;
  logic [ENGINE_W-1:0] flight_engine;
  beat_info_t flight_info;
  logic [PAIR_W-1:0] push_pair;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_valid  <= 1'b0;
      flight_engine <= '0;
      flight_info   <= '0;
    end else begin
      flight_valid <= read_issue;
      if (read_issue) begin
        flight_engine <= read_engine;
        flight_info.tag <= read_window.tag;
        flight_info.tlast <= read_last && read_window.last && read_window.tlast;
        flight_info.window_end <= read_last;
        flight_info.bank <= read_window.bank;
      end
    end
  end

  assign push_pair = engine_out_rd_data[flight_engine];

  // Output queue
  // Entry 0 is the head and drives the stream, so every output comes from a
  // flop. A pop shifts the entries down and a push lands behind the last one.
  logic [PAIR_W-1:0] queue_pair[DEPTH];
  beat_info_t queue_info[DEPTH];
  logic [FILL_W-1:0] fill;
  logic pop;
  logic [FILL_W-1:0] push_index;

  // tvalid is gated with the reset as well. A start from an arbitrary state
  // with rst_n already low gives the queue no falling edge to reset on, and
  // tvalid must still be low from the first cycle.
  assign m_axis_tvalid = rst_n && fill != '0;
  assign pop = m_axis_tvalid && m_axis_tready;
  assign push_index = pop ? fill - 1'b1 : fill;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill <= '0;
    end else if (flight_valid != pop) begin
      fill <= flight_valid ? fill + 1'b1 : fill - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved <= '0;
    end else if (read_issue != pop) begin
      reserved <= read_issue ? reserved + 1'b1 : reserved - 1'b1;
    end
  end

  for (genvar index = 0; index < DEPTH; index++) begin : gen_entry
    logic take_push;
    logic take_shift;
    logic [PAIR_W-1:0] next_pair;
    beat_info_t next_info;

    assign take_push  = flight_valid && push_index == FILL_W'(index);
    assign take_shift = pop && FILL_W'(index + 1) < fill;

    if (index == DEPTH - 1) begin : gen_tail
      assign next_pair = push_pair;
      assign next_info = flight_info;
    end else begin : gen_body
      assign next_pair = take_push ? push_pair : queue_pair[index+1];
      assign next_info = take_push ? flight_info : queue_info[index+1];
    end

    // Only the stream controls are reset. The symbols are unused until pushed.
    always_ff @(posedge clk) begin
      if (take_push || take_shift) begin
        queue_pair[index] <= next_pair;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        queue_info[index] <= '0;
      end else if (take_push || take_shift) begin
        queue_info[index] <= next_info;
      end
    end
  end

  // Stream
  assign m_axis_tdata = {
    PAD_W'(0), queue_pair[0][PAIR_W-1:SYMBOL_W], PAD_W'(0), queue_pair[0][SYMBOL_W-1:0]
  };
  assign m_axis_tlast = queue_info[0].tlast;
  assign m_axis_tuser = queue_info[0].tag;

  assign out_regs_window_done = pop && queue_info[0].window_end;
  assign out_regs_window_bank = queue_info[0].bank;

endmodule
