// APB4 register file and parameter banks of the detector, without wait states.
// Software writes a shadow parameter set, and a commit copies it into the idle
// bank once no window of that bank is in flight, after which that bank is the
// one new sectors take. The response is decoded in the setup phase and answered
// from flops, and a write that the response accepted lands at the end of its
// access phase.
module brd_det_regs
  import brd_det_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   apb_psel,
    input  logic                   apb_penable,
    input  logic                   apb_pwrite,
    input  logic            [11:0] apb_paddr,
    input  logic            [31:0] apb_pwdata,
    input  logic            [ 3:0] apb_pstrb,
    // Protection types are accepted and ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic            [ 2:0] apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic            [31:0] apb_prdata,
    output logic                   apb_pready,
    output logic                   apb_pslverr,
    input  logic                   in_regs_open,
    input  logic                   in_regs_open_bank,
    input  logic                   in_regs_sector_done,
    input  logic                   in_regs_length_error,
    input  logic                   in_regs_busy,
    input  logic                   out_regs_window_done,
    input  logic                   out_regs_window_bank,
    output logic                   regs_in_active_bank,
    output brd_det_params_t        regs_engine_params  [2]
);

  localparam int NUM_BANKS = 2;
  localparam int COUNT_W = 32;
  localparam int FLIGHT_W = 8;
  localparam int SET_INDEX_W = $clog2(NUM_SETS);
  localparam int MEAN_INDEX_W = $clog2(NUM_BRANCHES);
  localparam int SET_LSB = 2 + SET_INDEX_W;
  localparam int MEAN_LSB = 2 + MEAN_INDEX_W;

  // Fields
  localparam int CTRL_COMMIT = 0;
  localparam int CTRL_CLEAR = 1;
  localparam int STATUS_PENDING = 0;
  localparam int STATUS_ACTIVE_BANK = 1;
  localparam int STATUS_SECTOR_OPEN = 2;
  localparam int STATUS_FLIGHT_LSB = 8;
  localparam int GAIN_SHIFT_LSB = 8;
  localparam int GAIN_FIELDS_W = GAIN_SHIFT_LSB + GAIN_SHIFT_W;
  localparam int BIAS_LSB = NUM_TAPS * COEF_W;
  localparam logic [GAIN_W-1:0] GAIN_RESET = 1;

  if (GAIN_W > GAIN_SHIFT_LSB || BIAS_LSB + BIAS_W > 32 || MEAN_W > 16) begin : gen_formats
    $error("parameter fields do not fit the register formats");
  end
  if (REG_SET_BASE[SET_LSB-1:0] != '0 || REG_MEAN_BASE[MEAN_LSB-1:0] != '0) begin : gen_bases
    $error("SET and MEAN bases must be aligned to their arrays");
  end

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [FLIGHT_W-1:0] flight_t;

  // Shadow set
  logic [GAIN_W-1:0] shadow_gain;
  logic [GAIN_SHIFT_W-1:0] shadow_gain_shift;
  logic [NUM_SETS-1:0][BIAS_W-1:0] shadow_bias;
  logic [NUM_SETS-1:0][NUM_TAPS-1:0][COEF_W-1:0] shadow_coef;
  logic [NUM_BRANCHES-1:0][MEAN_W-1:0] shadow_mean;
  brd_det_params_t shadow;

  // Banks and commit
  brd_det_params_t bank_params[NUM_BANKS];
  logic active_bank;
  logic idle_bank;
  logic commit_pending;
  logic bank_copy;
  flight_t window_count[NUM_BANKS];

  // Counters
  count_t sector_count;
  count_t length_error_count;

  // Address decode
  logic access;
  logic response_load;
  logic misc_hit;
  logic gain_hit;
  logic ctrl_hit;
  logic set_hit;
  logic mean_hit;
  logic param_hit;
  logic mapped;
  logic writable;
  logic [SET_INDEX_W-1:0] set_index;
  logic [MEAN_INDEX_W-1:0] mean_index;
  logic [31:0] misc_word;
  logic [31:0] read_word;
  logic [31:0] strobe_mask;
  logic [31:0] strobed_data;
  logic write_legal;
  logic write_refused;

  assign response_load = apb_psel && !(apb_penable && apb_pready);
  assign access = apb_psel && apb_penable && apb_pready;

  assign set_hit = apb_paddr[11:SET_LSB] == REG_SET_BASE[11:SET_LSB] && apb_paddr[1:0] == '0;
  assign mean_hit = apb_paddr[11:MEAN_LSB] == REG_MEAN_BASE[11:MEAN_LSB] && apb_paddr[1:0] == '0;
  assign set_index = apb_paddr[2+:SET_INDEX_W];
  assign mean_index = apb_paddr[2+:MEAN_INDEX_W];
  assign gain_hit = apb_paddr == REG_GAIN;
  assign ctrl_hit = apb_paddr == REG_CTRL;
  assign param_hit = gain_hit || set_hit || mean_hit;

  always_comb begin
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      strobe_mask[8*byte_index+:8] = {8{apb_pstrb[byte_index]}};
    end
  end

  assign strobed_data = apb_pwdata & strobe_mask;

  // Read words
  always_comb begin
    misc_hit  = 1'b1;
    misc_word = '0;
    case (apb_paddr)
      REG_ID: misc_word = ID_VALUE;
      REG_CTRL: ;
      REG_STATUS: begin
        misc_word[STATUS_PENDING] = commit_pending;
        misc_word[STATUS_ACTIVE_BANK] = active_bank;
        misc_word[STATUS_SECTOR_OPEN] = in_regs_busy;
        misc_word[STATUS_FLIGHT_LSB+:FLIGHT_W] = window_count[0];
        misc_word[STATUS_FLIGHT_LSB+FLIGHT_W+:FLIGHT_W] = window_count[1];
      end
      REG_GAIN: misc_word[GAIN_FIELDS_W-1:0] = {shadow_gain_shift, shadow_gain};
      REG_SECTOR_COUNT: misc_word = sector_count;
      REG_LENGTH_ERROR_COUNT: misc_word = length_error_count;
      default: misc_hit = 1'b0;
    endcase
  end

  // The hits are exclusive, so the three groups merge with an OR.
  assign read_word = (misc_hit ? misc_word : '0) |
      (set_hit ? {shadow_bias[set_index], shadow_coef[set_index]} : '0) |
      (mean_hit ? 32'(shadow_mean[mean_index]) : '0);

  assign mapped = misc_hit || set_hit || mean_hit;
  assign writable = ctrl_hit || param_hit;

  // Legal values
  // Every writable register reads zero above its fields, so the merged word
  // there is the strobed write data.
  always_comb begin
    write_legal = 1'b1;
    if (ctrl_hit) begin
      write_legal = strobed_data[31:CTRL_CLEAR+1] == '0;
    end else if (gain_hit) begin
      write_legal = strobed_data[31:GAIN_FIELDS_W] == '0;
    end else if (mean_hit) begin
      write_legal = strobed_data[31:MEAN_W] == '0;
    end
  end

  assign write_refused = !writable || !write_legal ||
      (commit_pending && (param_hit || (ctrl_hit && strobed_data[CTRL_COMMIT])));

  // Response
  assign apb_pready = rst_n;

  // These two flops have no reset and load in every cycle. An access held up
  // by reset is then answered from the reset state, and between accesses both
  // read zero.
  always_ff @(posedge clk) begin
    apb_pslverr <= response_load && (!mapped || (apb_pwrite && write_refused));
    apb_prdata  <= (response_load && !apb_pwrite && mapped) ? read_word : '0;
  end

  // Accepted writes
  // The refusal was decided in the setup phase and is held in PSLVERR. A copy
  // at the end of the setup cycle can end a pending commit before the access
  // phase, and the write must still be refused as answered.
  logic write_accept;
  logic commit_write;
  logic counter_clear;
  logic gain_write;
  logic [NUM_SETS-1:0] set_write;
  logic [NUM_BRANCHES-1:0] mean_write;

  assign write_accept = access && apb_pwrite && !apb_pslverr;
  assign commit_write = write_accept && ctrl_hit && strobed_data[CTRL_COMMIT];
  assign counter_clear = write_accept && ctrl_hit && strobed_data[CTRL_CLEAR];
  assign gain_write = write_accept && gain_hit;

  always_comb begin
    for (int set = 0; set < NUM_SETS; set++) begin
      set_write[set] = write_accept && set_hit && set_index == SET_INDEX_W'(set);
    end
    for (int branch = 0; branch < NUM_BRANCHES; branch++) begin
      mean_write[branch] = write_accept && mean_hit && mean_index == MEAN_INDEX_W'(branch);
    end
  end

  // Shadow registers, byte by byte
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_gain <= GAIN_RESET;
    end else if (gain_write && apb_pstrb[0]) begin
      shadow_gain <= apb_pwdata[GAIN_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_gain_shift <= '0;
    end else if (gain_write && apb_pstrb[1]) begin
      shadow_gain_shift <= apb_pwdata[GAIN_SHIFT_LSB+:GAIN_SHIFT_W];
    end
  end

  for (genvar set = 0; set < NUM_SETS; set++) begin : gen_set
    for (genvar tap = 0; tap < NUM_TAPS; tap++) begin : gen_tap
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          shadow_coef[set][tap] <= '0;
        end else if (set_write[set] && apb_pstrb[tap]) begin
          shadow_coef[set][tap] <= apb_pwdata[COEF_W*tap+:COEF_W];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        shadow_bias[set] <= '0;
      end else if (set_write[set] && apb_pstrb[NUM_TAPS]) begin
        shadow_bias[set] <= apb_pwdata[BIAS_LSB+:BIAS_W];
      end
    end
  end

  for (genvar branch = 0; branch < NUM_BRANCHES; branch++) begin : gen_mean
    for (genvar half = 0; half < MEAN_W / 8; half++) begin : gen_byte
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          shadow_mean[branch][8*half+:8] <= '0;
        end else if (mean_write[branch] && apb_pstrb[half]) begin
          shadow_mean[branch][8*half+:8] <= apb_pwdata[8*half+:8];
        end
      end
    end
  end

  always_comb begin
    shadow.gain = shadow_gain;
    shadow.gain_shift = shadow_gain_shift;
    shadow.bias = shadow_bias;
    shadow.coef = shadow_coef;
    shadow.mean = shadow_mean;
  end

  // Commit and bank copy
  assign idle_bank = !active_bank;
  assign bank_copy = commit_pending && window_count[idle_bank] == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_pending <= 1'b0;
    end else if (commit_write || bank_copy) begin
      commit_pending <= commit_write;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_bank <= 1'b0;
    end else if (bank_copy) begin
      active_bank <= idle_bank;
    end
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : gen_bank
    logic opened;
    logic retired;

    assign opened  = in_regs_open && in_regs_open_bank == 1'(bank);
    assign retired = out_regs_window_done && out_regs_window_bank == 1'(bank);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_params[bank].gain <= GAIN_RESET;
        bank_params[bank].gain_shift <= '0;
        bank_params[bank].bias <= '0;
        bank_params[bank].coef <= '0;
        bank_params[bank].mean <= '0;
      end else if (bank_copy && idle_bank == 1'(bank)) begin
        bank_params[bank] <= shadow;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        window_count[bank] <= '0;
      end else if (opened != retired) begin
        window_count[bank] <= opened ? window_count[bank] + 1'b1 : window_count[bank] - 1'b1;
      end
    end

    assign regs_engine_params[bank] = bank_params[bank];
  end

  assign regs_in_active_bank = active_bank;

  // Sector counters
  // A clear keeps the sector counted in its own cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sector_count <= '0;
    end else if (counter_clear || in_regs_sector_done) begin
      sector_count <= counter_clear ? count_t'(in_regs_sector_done) : sector_count + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      length_error_count <= '0;
    end else if (counter_clear || in_regs_length_error) begin
      length_error_count <= counter_clear ? count_t'(in_regs_length_error) :
          length_error_count + 1'b1;
    end
  end

endmodule
