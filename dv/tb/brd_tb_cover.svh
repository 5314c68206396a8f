// Port monitor, register shadow and cover points of the test plan, included in brd_tb

// Stream state seen at the ports
int input_position;
int sectors_in_block;
int output_data_beats;
bit attempt_running;
bit block_active;
bit first_active_cycle;
longint status_cycle;
bit last_status_failed;
bit last_status_length_error;
bit reset_idle;
bit reset_loading;
bit reset_decoding;
bit reset_outputting;

// Register shadow
logic [31:0] shadow_registers[REG_COUNT];
bit setup_first_cycle;

// Sample values of the cover groups
status_outcome_t cover_result;
retry_result_t cover_retry;
framing_t cover_framing;
boundary_t cover_boundary;
register_access_t cover_register;
bit cover_write;
bit cover_refused;
strobe_merge_t cover_strobes;
int cover_counter;
longint cover_delay;

// Iteration counts and retries of every status beat, with the limit of the
// reported attempt. Verilator ignores binsof, so pairs that cannot occur
// (a failed sector below its limit, say) are left out by naming the legal
// pairs as bins of one coverpoint rather than crossing two.
covergroup sector_status_group;
  iterations_and_outcome: coverpoint cover_result {
    bins not_decoded = {RESULT_NOT_DECODED};
    bins converged_in_one = {RESULT_CONVERGED_IN_ONE};
    bins converged_between = {RESULT_CONVERGED_BETWEEN};
    bins converged_at_limit = {RESULT_CONVERGED_AT_LIMIT};
    bins failed_at_one = {RESULT_FAILED_AT_ONE};
    bins failed_between = {RESULT_FAILED_BETWEEN};
    bins failed_at_maximum = {RESULT_FAILED_AT_MAXIMUM};
  }
  retry: coverpoint cover_retry {
    bins disabled = {RETRY_DISABLED};
    bins not_needed = {RETRY_NOT_NEEDED};
    bins converged = {RETRY_CONVERGED};
    bins failed = {RETRY_FAILED};
  }
endgroup

covergroup input_framing_group;
  framing: coverpoint cover_framing {
    bins full = {FRAMING_FULL};
    bins early_tlast = {FRAMING_EARLY};
    bins one_beat = {FRAMING_ONE_BEAT};
    bins missing_tlast = {FRAMING_MISSING};
  }
endgroup

covergroup input_symbol_group;
  truncation_boundary: coverpoint cover_boundary {
    bins distinct = {BOUNDARY_DISTINCT};
    bins tie = {BOUNDARY_TIE};
    bins zero_tie = {BOUNDARY_ZERO_TIE};
    bins saturated_tie = {BOUNDARY_SATURATED_TIE};
  }
endgroup

covergroup reset_group;
  idle: coverpoint reset_idle {bins asserted = {1};}
  loading: coverpoint reset_loading {bins asserted = {1};}
  decoding: coverpoint reset_decoding {bins asserted = {1};}
  outputting: coverpoint reset_outputting {bins asserted = {1};}
endgroup

// Every register read and written. Unaligned writes are left out because
// the register map gives no outcome for them.
covergroup register_access_group;
  register: coverpoint cover_register {
    bins id = {ACCESS_ID};
    bins ctrl = {ACCESS_CTRL};
    bins offset = {ACCESS_OFFSET};
    bins limit = {ACCESS_LIMIT};
    bins retry_offset = {ACCESS_RETRY_OFFSET};
    bins retry_limit = {ACCESS_RETRY_LIMIT};
    bins status = {ACCESS_STATUS};
    bins sector_count = {ACCESS_SECTOR_COUNT};
    bins failure_count = {ACCESS_FAILURE_COUNT};
    bins length_error_count = {ACCESS_LENGTH_ERROR_COUNT};
    bins unmapped = {ACCESS_UNMAPPED};
  }
  direction: coverpoint cover_write {bins read = {0}; bins write = {1};}
  register_by_direction: cross register, direction;
  unaligned: coverpoint cover_register iff (!cover_write) {bins read = {ACCESS_UNALIGNED};}
endgroup

covergroup register_write_group;
  register: coverpoint cover_register {
    bins ctrl = {ACCESS_CTRL};
    bins offset = {ACCESS_OFFSET};
    bins limit = {ACCESS_LIMIT};
    bins retry_offset = {ACCESS_RETRY_OFFSET};
    bins retry_limit = {ACCESS_RETRY_LIMIT};
  }
  response: coverpoint cover_refused {bins accepted = {0}; bins refused = {1};}
  register_by_response: cross register, response;
  strobes: coverpoint cover_strobes {
    bins full_legal = {STROBES_FULL_LEGAL};
    bins full_illegal = {STROBES_FULL_ILLEGAL};
    bins partial_legal = {STROBES_PARTIAL_LEGAL};
    bins partial_illegal = {STROBES_PARTIAL_ILLEGAL};
    bins illegal_bytes_masked = {STROBES_ILLEGAL_MASKED};
    bins none = {STROBES_NONE};
  }
endgroup

covergroup first_cycle_access_group;
  register: coverpoint cover_register {
    bins id = {ACCESS_ID};
    bins ctrl = {ACCESS_CTRL};
    bins offset = {ACCESS_OFFSET};
    bins limit = {ACCESS_LIMIT};
    bins retry_offset = {ACCESS_RETRY_OFFSET};
    bins retry_limit = {ACCESS_RETRY_LIMIT};
    bins status = {ACCESS_STATUS};
    bins sector_count = {ACCESS_SECTOR_COUNT};
    bins failure_count = {ACCESS_FAILURE_COUNT};
    bins length_error_count = {ACCESS_LENGTH_ERROR_COUNT};
  }
  direction: coverpoint cover_write {bins read = {0}; bins write = {1};}
  register_by_direction: cross register, direction;
endgroup

// Counter reads in the cycles after a status beat that moves the counter,
// and clears in the cycles around its increment, counted from the cycle in
// which the status beat is accepted
covergroup counter_read_group;
  counter: coverpoint cover_counter {
    bins sector = {0};
    bins failure = {1};
    bins length_error = {2};
  }
  delay: coverpoint cover_delay {
    bins acceptance = {0};
    bins first = {1};
    bins second = {2};
    bins third = {3};
  }
  counter_by_delay: cross counter, delay;
endgroup

covergroup counter_clear_group;
  delay: coverpoint cover_delay {
    bins acceptance = {0};
    bins increment = {1};
    bins after_increment = {2};
  }
  outcome: coverpoint last_status_failed {bins converged = {0}; bins failed = {1};}
  delay_by_outcome: cross delay, outcome;
endgroup

sector_status_group sector_status_cover = new();
input_framing_group input_framing_cover = new();
input_symbol_group input_symbol_cover = new();
reset_group reset_cover = new();
register_access_group register_access_cover = new();
register_write_group register_write_cover = new();
first_cycle_access_group first_cycle_access_cover = new();
counter_read_group counter_read_cover = new();
counter_clear_group counter_clear_cover = new();

// Stream cover points
input_idle_in_sector: cover property (@(posedge clk)
    reset_stage[1] && input_position > 0 && s_axis_tvalid === 1'b0);
input_held_three_sectors: cover property (@(posedge clk)
    reset_stage[1] && input_position == 0 && sectors_in_block == 3 &&
    s_axis_tvalid === 1'b1 && s_axis_tready === 1'b0);
output_data_back_pressure: cover property (@(posedge clk)
    reset_stage[1] && m_axis_tvalid === 1'b1 && m_axis_tready === 1'b0 && m_axis_tlast === 1'b0);
output_status_back_pressure: cover property (@(posedge clk)
    reset_stage[1] && m_axis_tvalid === 1'b1 && m_axis_tready === 1'b0 && m_axis_tlast === 1'b1);

// Called by the output monitor for every accepted status beat, while its
// sector is still at the head of the scoreboard
function automatic void cover_status_beat(input logic [OUT_W-1:0] data);
  status_t status;
  setting_t setting;
  int limit;
  if (scoreboard.empty()) return;
  status  = status_t'(data);
  setting = scoreboard.expected[0].setting;
  limit   = status.retry ? setting.retry_limit : setting.limit;
  cover_result = status_outcome(status, limit);
  if (status.retry) cover_retry = status.converged ? RETRY_CONVERGED : RETRY_FAILED;
  else if (status.iterations == 0) cover_retry = RETRY_OTHER;
  else if (setting.retry_enable == 0) cover_retry = status.converged ? RETRY_OTHER : RETRY_DISABLED;
  else cover_retry = status.converged ? RETRY_NOT_NEEDED : RETRY_OTHER;
  sector_status_cover.sample();
endfunction

// Both symbols of an accepted input beat
function automatic void cover_input_beat(input logic [IN_W-1:0] beat);
  cover_boundary = boundary_of(beat[93:0]);
  input_symbol_cover.sample();
  cover_boundary = boundary_of(beat[189:96]);
  input_symbol_cover.sample();
endfunction

// Register access, checked against the shadow once its access phase ends
function automatic void check_access(input bit write, input logic [11:0] address,
                                     input logic [31:0] wdata, input logic [3:0] strobe,
                                     input logic [31:0] rdata, input logic error);
  int index;
  logic [31:0] merged;
  logic [31:0] mask;
  legality_t legality;
  bit want_error;

  cover_register = access_of(address);
  cover_write = write;
  index = address[11:2];
  if (cover_register == ACCESS_UNALIGNED && write) return;
  register_access_cover.sample();
  if (setup_first_cycle) first_cycle_access_cover.sample();

  // Reads
  if (!write) begin
    if (cover_register == ACCESS_UNMAPPED || cover_register == ACCESS_UNALIGNED) begin
      if (rdata !== 32'h0 || error !== 1'b1)
        protocol_error($sformatf("read of 0x%03h gave 0x%08h pslverr %0d, expected 0 with pslverr",
                                 address, rdata, error));
    end else if (error !== 1'b0) begin
      protocol_error($sformatf("read of 0x%03h refused", address));
    end else if (register_is_shadowed(address) && rdata !== shadow_registers[index]) begin
      protocol_error($sformatf("read of 0x%03h gave 0x%08h, expected 0x%08h", address, rdata,
                               shadow_registers[index]));
    end
    return;
  end

  // Writes to read-only and unmapped registers
  if (!register_is_writable(address)) begin
    if (error !== 1'b1)
      protocol_error($sformatf("write of 0x%08h to 0x%03h not refused", wdata, address));
    return;
  end

  // Writes merge the strobed bytes into the held value before the check
  for (int byte_index = 0; byte_index < 4; byte_index++)
    mask[8*byte_index+:8] = {8{strobe[byte_index]}};
  merged = (shadow_registers[index] & ~mask) | (wdata & mask);
  legality = register_legality(address, merged);
  want_error = legality == LEGALITY_ILLEGAL;
  cover_refused = want_error;
  if (strobe == 4'h0) cover_strobes = STROBES_NONE;
  else if (strobe == 4'hF) cover_strobes = want_error ? STROBES_FULL_ILLEGAL : STROBES_FULL_LEGAL;
  else if (want_error) cover_strobes = STROBES_PARTIAL_ILLEGAL;
  else if (register_legality(address, wdata) != LEGALITY_LEGAL)
    cover_strobes = STROBES_ILLEGAL_MASKED;
  else cover_strobes = STROBES_PARTIAL_LEGAL;
  if (legality != LEGALITY_UNSPECIFIED) register_write_cover.sample();

  if (legality != LEGALITY_UNSPECIFIED && error !== want_error)
    protocol_error($sformatf("write of 0x%08h strobes %b to 0x%03h gave pslverr %0d, expected %0d",
                             wdata, strobe, address, error, want_error));

  // The shadow follows the block's answer, so one refused write is reported
  // once and not again at every later read
  if (error === 1'b0) begin
    shadow_registers[index] = address == REG_CTRL ? (merged & CTRL_READ_MASK) : merged;
    if (address == REG_CTRL && merged[CTRL_CLEAR_BIT]) begin
      cover_delay = cycle - status_cycle;
      counter_clear_cover.sample();
    end
  end
endfunction

// Counter reads near a status beat that moves the counter
function automatic void cover_counter_read(input logic [11:0] address);
  cover_delay = cycle - status_cycle;
  case (address)
    REG_SECTOR_COUNT: cover_counter = 0;
    REG_FAILURE_COUNT: cover_counter = last_status_failed ? 1 : -1;
    REG_LENGTH_ERROR_COUNT: cover_counter = last_status_length_error ? 2 : -1;
    default: cover_counter = -1;
  endcase
  if (cover_counter >= 0) counter_read_cover.sample();
endfunction

task automatic reset_shadow();
  foreach (shadow_registers[index]) shadow_registers[index] = register_reset_value(index);
endtask

// Everything above is sampled on the edge that ends the cycle it describes,
// before the edge's own updates
initial begin
  status_t status;
  input_position = 0;
  sectors_in_block = 0;
  output_data_beats = 0;
  attempt_running = 1'b0;
  block_active = 1'b0;
  first_active_cycle = 1'b0;
  status_cycle = -1;
  last_status_failed = 1'b0;
  last_status_length_error = 1'b0;
  setup_first_cycle = 1'b0;
  reset_shadow();
  forever begin
    @(posedge clk);
    if (reset_stage[1] !== 1'b1) begin
      input_position = 0;
      sectors_in_block = 0;
      output_data_beats = 0;
      attempt_running = 1'b0;
      setup_first_cycle = 1'b0;
      reset_shadow();
      block_active = 1'b0;
      first_active_cycle = 1'b1;
      continue;
    end
    block_active = 1'b1;

    // Input framing and the sectors held by the block
    if (s_axis_tvalid === 1'b1 && s_axis_tready === 1'b1) begin
      cover_input_beat(s_axis_tdata);
      input_position++;
      if (s_axis_tlast === 1'b1 || input_position == BEATS_IN) begin
        if (s_axis_tlast !== 1'b1) cover_framing = FRAMING_MISSING;
        else if (input_position == BEATS_IN) cover_framing = FRAMING_FULL;
        else if (input_position == 1) cover_framing = FRAMING_ONE_BEAT;
        else cover_framing = FRAMING_EARLY;
        input_framing_cover.sample();
        input_position = 0;
        sectors_in_block++;
      end
    end
    if (m_axis_tvalid === 1'b1 && m_axis_tready === 1'b1) begin
      if (m_axis_tlast === 1'b1) begin
        status = status_t'(m_axis_tdata);
        status_cycle = cycle;
        last_status_failed = !status.converged;
        last_status_length_error = status.length_error;
        output_data_beats = 0;
        sectors_in_block--;
      end else begin
        output_data_beats++;
      end
    end
    if (u_dut.u_term.term_sched_start === 1'b1) attempt_running = 1'b1;
    if (u_dut.u_term.term_sched_stop === 1'b1) attempt_running = 1'b0;

    // APB setup and access phases
    if (apb_psel === 1'b1 && apb_penable !== 1'b1) setup_first_cycle = first_active_cycle;
    if (apb_psel === 1'b1 && apb_penable === 1'b1 && apb_pready === 1'b1) begin
      check_access(apb_pwrite, apb_paddr, apb_pwdata, apb_pstrb, apb_prdata, apb_pslverr);
      if (apb_pwrite !== 1'b1) cover_counter_read(apb_paddr);
    end
    first_active_cycle = 1'b0;
  end
end

// Block state at each reset asserted after the block has run for a cycle.
// The reset at the start finds the synchronizer at its random start value,
// so it is not counted.
always @(negedge rst_n) begin
  if (block_active) begin
    reset_outputting = output_data_beats > 0 || m_axis_tvalid === 1'b1;
    reset_decoding = attempt_running;
    reset_loading = input_position > 0;
    reset_idle = sectors_in_block == 0 && input_position == 0 && !attempt_running &&
        m_axis_tvalid !== 1'b1;
    reset_cover.sample();
  end
end
