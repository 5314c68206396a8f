// Assertions and cover points of brd_out: output stream, status order,
// staging banks and the APB responses
module brd_out_checker
  import brd_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 m_axis_tvalid,
    input logic                                 m_axis_tready,
    input logic           [          63:0]      m_axis_tdata,
    input logic                                 m_axis_tlast,
    input logic                                 m_axis_tuser,
    input logic                                 apb_psel,
    input logic                                 apb_penable,
    input logic                                 apb_pwrite,
    input logic           [          11:0]      apb_paddr,
    input logic           [          31:0]      apb_pwdata,
    input logic           [           3:0]      apb_pstrb,
    input logic                                 apb_pready,
    input logic                                 apb_pslverr,
    input logic                                 term_out_valid,
    input sector_result_t                       term_out_result,
    input logic                                 out_term_ready,
    input logic                                 out_in_rd_valid,
    input buf_t                                 out_in_rd_buffer,
    input logic                                 out_in_release_valid,
    input buf_t                                 out_in_release_buffer,
    input logic           [NUM_CH_BUF-1:0]      in_out_buffer_busy,
    input logic                                 out_sched_staging_free,
    // Internal state
    input logic                                 staging_write_s4,
    input logic           [         P-1:0][3:0] staging_lane_bank_s4,
    input logic                                 staging_read_valid,
    input logic           [STG_ADDR_W-1:0]      staging_read_word
);

  localparam int LAST_BEAT = BEATS_OUT - 1;
  localparam int TAIL_SYMBOLS = K - CH_BANKS * LAST_BEAT;
  localparam int LIMIT_W = 5;

  function automatic logic [63:0] above_k_mask();
    logic [63:0] mask;
    for (int bit_index = 0; bit_index < 64; bit_index++) begin
      mask[bit_index] = bit_index >= 4 * TAIL_SYMBOLS;
    end
    return mask;
  endfunction

  localparam logic [63:0] ABOVE_K_MASK = above_k_mask();

  // Register map
  localparam logic [11:0] REG_CTRL = 12'h004;
  localparam logic [11:0] REG_OFFSET = 12'h008;
  localparam logic [11:0] REG_LIMIT = 12'h00C;
  localparam logic [11:0] REG_RETRY_OFFSET = 12'h010;
  localparam logic [11:0] REG_RETRY_LIMIT = 12'h014;
  localparam logic [11:0] REG_LAST = 12'h024;

  logic result_take;
  logic stream_fire;
  logic status_fire;
  logic pending;
  sector_result_t pending_result;
  int data_beats;
  buf_t released_buffer;

  assign result_take = term_out_valid && out_term_ready;
  assign stream_fire = m_axis_tvalid && m_axis_tready;
  assign status_fire = stream_fire && m_axis_tlast;

  // Output stream rules
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ) && $stable(
      m_axis_tuser
  ))
  else $error("output beat changed or withdrawn while held");

  assert property (@(posedge clk) !rst_n |-> !m_axis_tvalid)
  else $error("m_axis_tvalid high in reset");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid |-> m_axis_tuser == m_axis_tlast)
  else $error("tuser and tlast differ on an output beat");

  // Result handshake rules, held by brd_term
  assert property (@(posedge clk) disable iff (!rst_n)
      term_out_valid && !out_term_ready |=> term_out_valid && $stable(
      term_out_result
  ))
  else $error("sector result changed or withdrawn while held");

  // One status beat for each result, in order, after all data beats
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= 1'b0;
      data_beats <= 0;
    end else begin
      if (result_take) begin
        pending <= 1'b1;
        pending_result <= term_out_result;
        data_beats <= 0;
      end else if (status_fire) begin
        pending <= 1'b0;
      end else if (stream_fire) begin
        data_beats <= data_beats + 1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) result_take |-> !pending)
  else $error("result taken while sector %0h is still in output", pending_result.tag);

  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> pending)
  else $error("output beat without a sector");

  assert property (@(posedge clk) disable iff (!rst_n) status_fire |-> data_beats == BEATS_OUT)
  else $error("status beat after %0d data beats", data_beats);

  assert property (@(posedge clk) disable iff (!rst_n)
      stream_fire && !m_axis_tlast |-> data_beats < BEATS_OUT)
  else $error("more than %0d data beats", BEATS_OUT);

  assert property (@(posedge clk) disable iff (!rst_n)
      status_fire |-> m_axis_tdata[15:0] == pending_result.tag &&
      m_axis_tdata[20:16] == pending_result.iterations &&
      m_axis_tdata[21] == pending_result.converged && m_axis_tdata[22] == pending_result.retry &&
      m_axis_tdata[23] == pending_result.length_error &&
      m_axis_tdata[35:24] == pending_result.unsatisfied && m_axis_tdata[63:52] == '0 &&
      int'(m_axis_tdata[51:36]) <= K)
  else
    $error(
        "status beat %016h does not match result of sector %0h", m_axis_tdata, pending_result.tag
    );

  assert property (@(posedge clk) disable iff (!rst_n)
      status_fire && !pending_result.from_staging |-> m_axis_tdata[51:36] == '0)
  else $error("changed symbols counted on a sector output from the channel");

  // Last data beat zero at and above K
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tlast && data_beats == LAST_BEAT |->
      (m_axis_tdata & ABOVE_K_MASK) == '0)
  else $error("symbols at or above K are not zero");

  // Buffer reads and release
  assert property (@(posedge clk) disable iff (!rst_n)
      out_in_rd_valid |-> pending && out_in_rd_buffer == pending_result.buffer &&
      in_out_buffer_busy[out_in_rd_buffer])
  else $error("output read of buffer %0d outside its sector", out_in_rd_buffer);

  always_ff @(posedge clk) begin
    if (status_fire) begin
      released_buffer <= pending_result.buffer;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) status_fire |=> out_in_release_valid)
  else $error("no release after the status beat");

  assert property (@(posedge clk) disable iff (!rst_n) out_in_release_valid |-> $past(
      status_fire
  ) && out_in_release_buffer == released_buffer)
  else $error("release of buffer %0d without its status beat", out_in_release_buffer);

  // Output latency while the output is not held, as out_order proves it at
  // BEATS_OUT = 1. A result offered, which happens in the cycle of the stop
  // decision, is taken within OFFER_TO_TAKE cycles and has its status beat out
  // within OFFER_TO_STATUS, and the staging is free again TAKE_TO_STAGING
  // cycles after the take. The windows start at the take before, because the
  // sector still in output delays the offer.
  localparam int OFFER_TO_TAKE = BEATS_OUT + 8;
  localparam int OFFER_TO_STATUS = 2 * BEATS_OUT + 15;
  localparam int TAKE_TO_STAGING = BEATS_OUT + 1;

  logic stall;
  logic clean;
  logic clean_before;
  logic offer_seen;
  longint cycle;
  longint offer_cycle;
  longint take_cycle;

  assign stall = m_axis_tvalid && !m_axis_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
      clean <= 1'b1;
      clean_before <= 1'b1;
      offer_seen <= 1'b0;
      offer_cycle <= 0;
      take_cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (result_take) begin
        clean <= !stall;
        clean_before <= clean && !stall;
        take_cycle <= cycle;
      end else if (stall) begin
        clean <= 1'b0;
        clean_before <= 1'b0;
      end
      if (result_take) begin
        offer_seen <= 1'b0;
      end else if (term_out_valid && !offer_seen) begin
        offer_seen <= 1'b1;
        offer_cycle <= cycle;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      term_out_valid && offer_seen && clean |-> cycle - offer_cycle < OFFER_TO_TAKE)
  else $error("result not taken %0d cycles after its offer", OFFER_TO_TAKE);

  longint sector_offer_cycle;

  always_ff @(posedge clk) begin
    if (result_take) sector_offer_cycle <= offer_seen ? offer_cycle : cycle;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      pending && clean_before |-> cycle - sector_offer_cycle < OFFER_TO_STATUS)
  else $error("no status beat %0d cycles after the result offer", OFFER_TO_STATUS);

  assert property (@(posedge clk) disable iff (!rst_n)
      pending && !out_sched_staging_free && clean |->
      cycle - take_cycle <= TAKE_TO_STAGING)
  else $error("staging still held %0d cycles after the take", TAKE_TO_STAGING);

  // Staging held while a staged sector reads it
  assert property (@(posedge clk) disable iff (!rst_n)
      out_in_rd_valid && pending_result.from_staging |-> !out_sched_staging_free)
  else $error("staging reported free while it is read");

  // Staging banks written at most once a cycle, design-review row R1
  logic bank_clash;

  always_comb begin
    bank_clash = 1'b0;
    for (int lane = 0; lane < P; lane++) begin
      for (int other = lane + 1; other < P; other++) begin
        if (staging_lane_bank_s4[lane] == staging_lane_bank_s4[other]) bank_clash = 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) staging_write_s4 |-> !bank_clash)
  else $error("two lanes write one staging bank in one cycle");

  // Staging reads within its depth
  // STG_DEPTH is no power of two at the default, and a word past it reads as
  // zero. Only reads in reset are left out, because read_valid_r2 is cleared
  // there and their data never reaches a beat.
  staging_read_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      staging_read_valid |-> int'(staging_read_word) < STG_DEPTH)
  else
    $error("staging read of word %0d, past its %0d words", $sampled(staging_read_word), STG_DEPTH);

  // APB responses
  assert property (@(posedge clk) !rst_n |-> !apb_pready)
  else $error("PREADY high in reset");

  assert property (@(posedge clk) rst_n |-> apb_pready)
  else $error("PREADY low outside reset");

  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_psel && apb_penable)
  else $error("PSLVERR outside the access phase");

  // PSLVERR causes
  logic access;
  logic mapped;
  logic read_only;
  logic [31:0] low_mask;

  assign access = apb_psel && apb_penable && apb_pready;
  assign mapped = apb_paddr <= REG_LAST && apb_paddr[1:0] == 2'b00;
  assign read_only = mapped && !(apb_paddr inside {REG_CTRL, REG_OFFSET, REG_LIMIT,
      REG_RETRY_OFFSET, REG_RETRY_LIMIT});
  assign low_mask = (apb_paddr inside {REG_OFFSET, REG_RETRY_OFFSET}) ? 32'(MSG_MAX) :
      (apb_paddr inside {REG_LIMIT, REG_RETRY_LIMIT}) ? 32'((1 << LIMIT_W) - 1) : 32'h3;

  assert property (@(posedge clk) disable iff (!rst_n)
      access && (!mapped || (apb_pwrite && read_only)) |-> apb_pslverr)
  else $error("access to 0x%03h not refused", apb_paddr);

  assert property (@(posedge clk) disable iff (!rst_n)
      access && !apb_pwrite && mapped |-> !apb_pslverr)
  else $error("read of 0x%03h refused", apb_paddr);

  cover property (@(posedge clk) disable iff (!rst_n) access && !apb_pwrite && !mapped);

  cover property (@(posedge clk) disable iff (!rst_n) access && apb_pwrite && !mapped);

  cover property (@(posedge clk) disable iff (!rst_n) access && apb_pwrite && read_only);

  cover property (@(posedge clk) disable iff (!rst_n)
      access && apb_pwrite && apb_pslverr && apb_pstrb == 4'hF &&
      (apb_paddr inside {REG_LIMIT, REG_RETRY_LIMIT}) && apb_pwdata == '0);

  cover property (@(posedge clk) disable iff (!rst_n)
      access && apb_pwrite && apb_pslverr && apb_pstrb == 4'hF &&
      (apb_paddr inside {REG_OFFSET, REG_RETRY_OFFSET}) && apb_pwdata > 32'(MSG_MAX));

  cover property (@(posedge clk) disable iff (!rst_n)
      access && apb_pwrite && apb_pslverr && apb_pstrb == 4'hF && mapped && !read_only &&
      (apb_pwdata & ~low_mask) != '0);

  // Back-pressure on the status beat
  cover property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && m_axis_tlast && !m_axis_tready);

endmodule
