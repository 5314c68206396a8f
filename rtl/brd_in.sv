// Input stream ingest. Every accepted beat is saturated, registered and
// written to two banks of the loading buffer, and its two hard decisions go
// to brd_term with their block column and position. A sector closes at tlast
// or after BEATS_IN beats, and an early tlast fills the rest of the buffer
// with erasures, one beat a cycle, before the sector is reported loaded.
module brd_in
  import brd_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    s_axis_tvalid,
    output logic                                    s_axis_tready,
    // The top two bits of each symbol slot are unused
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic    [         191:0]                s_axis_tdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                    s_axis_tlast,
    input  logic    [          15:0]                s_axis_tuser,
    input  logic                                    mem_in_rd_valid,
    input  buf_t                                    mem_in_rd_buffer,
    input  logic    [  CH_BANKS-1:0]                mem_in_rd_bank_en,
    input  logic    [  CH_BANKS-1:0][CH_ADDR_W-1:0] mem_in_rd_addr,
    output ch_sym_t [  CH_BANKS-1:0]                in_mem_rd_data,
    input  logic                                    out_in_rd_valid,
    input  buf_t                                    out_in_rd_buffer,
    input  logic    [ CH_ADDR_W-1:0]                out_in_rd_addr,
    output gf_t     [  CH_BANKS-1:0]                in_out_rd_hd,
    input  logic                                    out_in_release_valid,
    input  buf_t                                    out_in_release_buffer,
    output logic    [NUM_CH_BUF-1:0]                in_out_buffer_busy,
    output logic                                    in_term_load_valid,
    output buf_t                                    in_term_load_buffer,
    output logic                                    in_term_load_first,
    output col_t                                    in_term_load_column,
    output row_t                                    in_term_load_offset,
    output gf_t     [           1:0]                in_term_load_hd,
    output logic                                    in_term_ready_valid,
    output buf_t                                    in_term_ready_buffer,
    output tag_t                                    in_term_ready_tag,
    output logic                                    in_term_ready_length_error
);

  localparam int SLOT_W = 96;
  localparam int SYM_IN_W = GF_W + NUM_DEV * W_IN;
  localparam int PAIR_W = $clog2(CH_BANKS / 2);
  localparam int LAST_BUFFER = NUM_CH_BUF - 1;

  if (BEATS_IN < CH_BANKS / 2) begin : gen_bad_sector
    $error("brd_in: a sector must fill at least one channel word");
  end
  if (Z % 2 != 0) begin : gen_odd_z
    $error("brd_in: Z must be even so that a beat stays in one block column");
  end

  typedef logic [BEAT_IN_W-1:0] beat_t;

  // Saturation of one input symbol slot
  function automatic ch_sym_t saturate_symbol(input logic [SYM_IN_W-1:0] raw);
    ch_sym_t symbol;
    logic [W_IN-1:0] value;
    symbol.hd = raw[GF_W-1:0];
    for (int eta = 1; eta <= NUM_DEV; eta++) begin
      value = raw[GF_W+W_IN*(eta-1)+:W_IN];
      if (int'(value) > MSG_MAX) begin
        symbol.rel[eta] = msg_t'(MSG_MAX);
      end else begin
        symbol.rel[eta] = msg_t'(value);
      end
    end
    return symbol;
  endfunction

  // Sector state
  logic load_active;
  logic fill_active;
  buf_t load_buffer;
  beat_t beat_count;
  col_t beat_column;
  row_t beat_position;
  tag_t sector_tag;
  logic [NUM_CH_BUF-1:0] buffer_busy;
  logic load_buffer_busy;

  logic ingest_fire;
  logic beat_first;
  logic beat_last;
  logic sector_close;
  logic close_length_error;
  tag_t close_tag;
  logic beat_step;
  logic [NUM_CH_BUF-1:0] busy_set;
  logic [NUM_CH_BUF-1:0] busy_clear;
  ch_sym_t [1:0] ingest_symbol;

  // Write stage of each buffer
  logic [NUM_CH_BUF-1:0] write_valid_s1;
  logic [NUM_CH_BUF-1:0][CH_ADDR_W-1:0] write_word_s1;
  logic [NUM_CH_BUF-1:0][PAIR_W-1:0] write_pair_s1;
  ch_sym_t [NUM_CH_BUF-1:0][1:0] write_symbol_s1;
  logic close_valid_s1;
  buf_t close_buffer_s1;
  tag_t close_tag_s1;
  logic close_length_error_s1;

  always_comb begin
    load_buffer_busy = 1'b0;
    for (int buffer = 0; buffer < NUM_CH_BUF; buffer++) begin
      if (load_buffer == buf_t'(buffer)) begin
        load_buffer_busy = buffer_busy[buffer];
      end
    end
  end

  // Beat acceptance
  // The rst_n term keeps tready low in reset, where the flops below would
  // otherwise already allow a beat.
  assign s_axis_tready = rst_n && !fill_active && (load_active || !load_buffer_busy);
  assign ingest_fire = s_axis_tvalid && s_axis_tready;
  assign beat_first = !load_active;
  assign beat_last = beat_count == beat_t'(BEATS_IN - 1);
  assign beat_step = ingest_fire || fill_active;
  assign sector_close = beat_step && beat_last;
  assign close_length_error = fill_active || !s_axis_tlast;
  assign close_tag = (ingest_fire && beat_first) ? s_axis_tuser : sector_tag;

  for (genvar slot = 0; slot < 2; slot++) begin : gen_slot
    assign ingest_symbol[slot] = saturate_symbol(s_axis_tdata[slot*SLOT_W+:SYM_IN_W]);
  end

  // Sector framing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_active <= 1'b0;
      fill_active <= 1'b0;
      load_buffer <= '0;
      beat_count <= '0;
      beat_column <= '0;
      beat_position <= '0;
    end else if (beat_step) begin
      if (beat_last) begin
        load_active <= 1'b0;
        fill_active <= 1'b0;
        load_buffer <= (load_buffer == buf_t'(LAST_BUFFER)) ? '0 : load_buffer + 1'b1;
        beat_count <= '0;
        beat_column <= '0;
        beat_position <= '0;
      end else begin
        load_active <= 1'b1;
        fill_active <= fill_active || s_axis_tlast;
        beat_count  <= beat_count + 1'b1;
        if (beat_position == row_t'(Z - 2)) begin
          beat_column   <= beat_column + 1'b1;
          beat_position <= '0;
        end else begin
          beat_position <= beat_position + row_t'(2);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ingest_fire && beat_first) begin
      sector_tag <= s_axis_tuser;
    end
  end

  // Buffers in use, from the first beat to the release
  always_comb begin
    for (int buffer = 0; buffer < NUM_CH_BUF; buffer++) begin
      busy_set[buffer]   = ingest_fire && beat_first && load_buffer == buf_t'(buffer);
      busy_clear[buffer] = out_in_release_valid && out_in_release_buffer == buf_t'(buffer);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_busy <= '0;
    end else if (|(busy_set | busy_clear)) begin
      buffer_busy <= (buffer_busy | busy_set) & ~busy_clear;
    end
  end

  assign in_out_buffer_busy = buffer_busy;

  // Stage valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_valid_s1 <= 1'b0;
      in_term_load_valid <= 1'b0;
      in_term_ready_valid <= 1'b0;
    end else begin
      close_valid_s1 <= sector_close;
      in_term_load_valid <= ingest_fire;
      in_term_ready_valid <= close_valid_s1;
    end
  end

  // Bank write, erasures during the fill
  // Each buffer has its own write registers so that no write net spans the
  // macros of two buffers, which the layout places as separate groups. A copy
  // loads only on beats to its own buffer, so the copies are not equivalent
  // and synthesis keeps them apart.
  for (genvar buffer = 0; buffer < NUM_CH_BUF; buffer++) begin : gen_write
    logic load;
    logic valid_s1;
    logic [CH_ADDR_W-1:0] word_s1;
    logic [PAIR_W-1:0] pair_s1;
    ch_sym_t [1:0] symbol_s1;

    assign load = beat_step && load_buffer == buf_t'(buffer);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_s1 <= 1'b0;
      end else begin
        valid_s1 <= load;
      end
    end

    always_ff @(posedge clk) begin
      if (load) begin
        word_s1   <= CH_ADDR_W'(beat_count >> PAIR_W);
        pair_s1   <= beat_count[PAIR_W-1:0];
        symbol_s1 <= fill_active ? '0 : ingest_symbol;
      end
    end

    assign write_valid_s1[buffer]  = valid_s1;
    assign write_word_s1[buffer]   = word_s1;
    assign write_pair_s1[buffer]   = pair_s1;
    assign write_symbol_s1[buffer] = symbol_s1;
  end

  // Ingest hard decisions
  always_ff @(posedge clk) begin
    if (ingest_fire) begin
      in_term_load_buffer <= load_buffer;
      in_term_load_first  <= beat_first;
      in_term_load_column <= beat_column;
      in_term_load_offset <= beat_position;
      in_term_load_hd[0]  <= ingest_symbol[0].hd;
      in_term_load_hd[1]  <= ingest_symbol[1].hd;
    end
  end

  // Sector report, one cycle after its last write
  always_ff @(posedge clk) begin
    if (sector_close) begin
      close_buffer_s1 <= load_buffer;
      close_tag_s1 <= close_tag;
      close_length_error_s1 <= close_length_error;
    end
  end

  always_ff @(posedge clk) begin
    if (close_valid_s1) begin
      in_term_ready_buffer <= close_buffer_s1;
      in_term_ready_tag <= close_tag_s1;
      in_term_ready_length_error <= close_length_error_s1;
    end
  end

  brd_in_buffers u_buffers (
      .clk              (clk),
      .write_valid      (write_valid_s1),
      .write_word       (write_word_s1),
      .write_pair       (write_pair_s1),
      .write_symbol     (write_symbol_s1),
      .mem_in_rd_valid  (mem_in_rd_valid),
      .mem_in_rd_buffer (mem_in_rd_buffer),
      .mem_in_rd_bank_en(mem_in_rd_bank_en),
      .mem_in_rd_addr   (mem_in_rd_addr),
      .in_mem_rd_data   (in_mem_rd_data),
      .out_in_rd_valid  (out_in_rd_valid),
      .out_in_rd_buffer (out_in_rd_buffer),
      .out_in_rd_addr   (out_in_rd_addr),
      .in_out_rd_hd     (in_out_rd_hd)
  );

endmodule
