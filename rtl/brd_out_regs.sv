// APB4 register file without wait states. The response is decoded in the setup phase and
// answered from flops, and a write is merged under PSTRB, checked and stored at the end of the
// access phase. The counters count status beats, and a clear that meets an increment leaves one.
module brd_out_regs
  import brd_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          apb_psel,
    input  logic                          apb_penable,
    input  logic                          apb_pwrite,
    input  logic         [          11:0] apb_paddr,
    input  logic         [          31:0] apb_pwdata,
    input  logic         [           3:0] apb_pstrb,
    // Protection types are accepted and ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [           2:0] apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         [          31:0] apb_prdata,
    output logic                          apb_pready,
    output logic                          apb_pslverr,
    input  logic                          decode_active,
    input  logic                          output_active,
    input  logic         [NUM_CH_BUF-1:0] buffer_busy,
    input  logic                          status_done,
    input  logic                          status_failed,
    input  logic                          status_length_error,
    output decode_regs_t                  out_term_regs
);

  localparam int INDEX_W = 10;
  localparam int LIMIT_W = 5;
  localparam logic [31:0] ID_VALUE = 32'h4252_4430;

  typedef enum logic [INDEX_W-1:0] {
    REG_ID = 10'h000,
    REG_CTRL = 10'h001,
    REG_OFFSET = 10'h002,
    REG_LIMIT = 10'h003,
    REG_RETRY_OFFSET = 10'h004,
    REG_RETRY_LIMIT = 10'h005,
    REG_STATUS = 10'h006,
    REG_SECTOR_COUNT = 10'h007,
    REG_FAILURE_COUNT = 10'h008,
    REG_LENGTH_ERROR_COUNT = 10'h009
  } reg_index_t;

  localparam int CTRL_RETRY_EN = 0;
  localparam int CTRL_CLEAR = 1;
  localparam int STATUS_DECODING = 0;
  localparam int STATUS_OUTPUT = 1;
  localparam int STATUS_BUSY_LSB = 8;
  localparam int NUM_COUNTERS = 3, HALF_W = COUNT_W / 2;
  localparam int SECTORS = 0, FAILURES = 1, LENGTH_ERRORS = 2;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [HALF_W-1:0] half_t;

  // Held values
  logic retry_enable;
  msg_t offset;
  iter_t limit;
  msg_t retry_offset;
  iter_t retry_limit;
  half_t count_low[NUM_COUNTERS];
  half_t count_high[NUM_COUNTERS];
  count_t count_ahead[NUM_COUNTERS];

  logic access;
  logic aligned;
  reg_index_t index;
  logic mapped;
  logic writable;
  logic [31:0] merged_word;
  logic merged_legal;
  logic write_accept;
  logic counter_clear;
  logic [31:0] read_word;
  logic [31:0] status_word;

  assign access  = apb_psel && apb_penable;
  assign aligned = apb_paddr[1:0] == 2'b00;
  assign index   = reg_index_t'(apb_paddr[11:2]);

  always_comb begin
    status_word = '0;
    status_word[STATUS_DECODING] = decode_active;
    status_word[STATUS_OUTPUT] = output_active;
    status_word[STATUS_BUSY_LSB+:NUM_CH_BUF] = buffer_busy;
  end

  // Decode and held value of the addressed register
  always_comb begin
    mapped = aligned;
    writable = 1'b0;
    read_word = '0;
    case (index)
      REG_ID: read_word = ID_VALUE;
      REG_CTRL: begin
        writable = 1'b1;
        read_word[CTRL_RETRY_EN] = retry_enable;
      end
      REG_OFFSET: begin
        writable  = 1'b1;
        read_word = 32'(offset);
      end
      REG_LIMIT: begin
        writable  = 1'b1;
        read_word = 32'(limit);
      end
      REG_RETRY_OFFSET: begin
        writable  = 1'b1;
        read_word = 32'(retry_offset);
      end
      REG_RETRY_LIMIT: begin
        writable  = 1'b1;
        read_word = 32'(retry_limit);
      end
      REG_STATUS: read_word = status_word;
      REG_SECTOR_COUNT: read_word = count_ahead[SECTORS];
      REG_FAILURE_COUNT: read_word = count_ahead[FAILURES];
      REG_LENGTH_ERROR_COUNT: read_word = count_ahead[LENGTH_ERRORS];
      default: mapped = 1'b0;
    endcase
  end

  logic [31:0] strobe_mask;
  logic [31:0] strobed_data;
  logic ctrl_legal;

  always_comb begin
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      strobe_mask[8*byte_index+:8] = {8{apb_pstrb[byte_index]}};
    end
  end

  assign strobed_data = apb_pwdata & strobe_mask;
  assign merged_word  = strobed_data | (read_word & ~strobe_mask);

  // Legal values
  // CTRL reads zero above RETRY_EN, so there its merged word is the strobed
  // write data. We decode the clear from that and the address alone, because
  // the merged word waits on the read select of the counters, and the clear
  // must still reach every counter bit in the access phase.
  assign ctrl_legal = strobed_data[31:CTRL_CLEAR+1] == '0;

  always_comb begin
    case (index)
      REG_CTRL: merged_legal = ctrl_legal;
      REG_OFFSET, REG_RETRY_OFFSET: merged_legal = merged_word[31:W_M] == '0;
      REG_LIMIT, REG_RETRY_LIMIT:
      merged_legal = merged_word[31:LIMIT_W] == '0 && merged_word[LIMIT_W-1:0] != '0;
      default: merged_legal = 1'b0;
    endcase
  end

  assign write_accept = access && apb_pwrite && mapped && writable && merged_legal;
  assign counter_clear = access && apb_pwrite && aligned && index == REG_CTRL && ctrl_legal &&
      strobed_data[CTRL_CLEAR];

  // Response
  // PREADY follows the synchronized reset, so an access completes from the
  // first cycle out of reset.
  assign apb_pready = rst_n;

  // The response flops have no reset and load in every cycle, reset included,
  // so an access that waits out a reset still answers with the reset values.
  // They hold zero outside the access phase.
  logic response_capture;

  assign response_capture = apb_psel && !(apb_penable && apb_pready);

  always_ff @(posedge clk) begin
    apb_pslverr <= response_capture && (!mapped || (apb_pwrite && !(writable && merged_legal)));
    apb_prdata  <= (response_capture && !apb_pwrite && mapped) ? read_word : '0;
  end

  // Counters
  // A read answers with the count of the access phase. A clear needs an access
  // phase, so the count ahead of the setup phase only adds the status beat.
  // Each counter is two halves of 16 bits, because a 32-bit increment misses
  // the clock. The low half keeps a flag that it is all ones, set from a
  // compare with all ones but one as it counts, so the carry into the high half
  // comes from a flop and the count never lags.
  logic [NUM_COUNTERS-1:0] count_step;
  logic [NUM_COUNTERS-1:0] count_low_full;

  assign count_step[SECTORS] = status_done;
  assign count_step[FAILURES] = status_done && status_failed;
  assign count_step[LENGTH_ERRORS] = status_done && status_length_error;

  for (genvar counter = 0; counter < NUM_COUNTERS; counter++) begin : gen_counter
    logic carry;

    assign carry = count_step[counter] && count_low_full[counter];
    assign count_ahead[counter] = {
      carry ? count_high[counter] + 1'b1 : count_high[counter],
      count_step[counter] ? count_low[counter] + 1'b1 : count_low[counter]
    };

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_low[counter] <= '0;
        count_high[counter] <= '0;
        count_low_full[counter] <= 1'b0;
      end else if (counter_clear) begin
        count_low[counter] <= half_t'(count_step[counter]);
        count_high[counter] <= '0;
        count_low_full[counter] <= 1'b0;
      end else if (count_step[counter]) begin
        count_low[counter] <= count_ahead[counter][HALF_W-1:0];
        count_high[counter] <= count_ahead[counter][COUNT_W-1:HALF_W];
        count_low_full[counter] <= count_low[counter] == ~half_t'(1);
      end
    end
  end

  // Control registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_enable <= 1'b0;
      offset <= msg_t'(DEFAULT_OFFSET);
      limit <= iter_t'(DEFAULT_LIMIT);
      retry_offset <= msg_t'(DEFAULT_RETRY_OFFSET);
      retry_limit <= iter_t'(DEFAULT_RETRY_LIMIT);
    end else if (write_accept) begin
      case (index)
        REG_CTRL: retry_enable <= merged_word[CTRL_RETRY_EN];
        REG_OFFSET: offset <= merged_word[W_M-1:0];
        REG_LIMIT: limit <= merged_word[LIMIT_W-1:0];
        REG_RETRY_OFFSET: retry_offset <= merged_word[W_M-1:0];
        REG_RETRY_LIMIT: retry_limit <= merged_word[LIMIT_W-1:0];
        default: ;
      endcase
    end
  end

  assign out_term_regs.offset = offset;
  assign out_term_regs.limit = limit;
  assign out_term_regs.retry_enable = retry_enable;
  assign out_term_regs.retry_offset = retry_offset;
  assign out_term_regs.retry_limit = retry_limit;

endmodule
