// Testbench types, sector records, scoreboard and reference model calls
// Class members and status fields are not followed through their uses by
// the linter, and the classes share one file, so those two lints are off.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off DECLFILENAME */
package brd_tb_pkg;
  import brd_pkg::*;

  `include "brd_dpi.svh"

  // Stream widths
  localparam int IN_W = 192;
  localparam int OUT_W = 64;
  localparam real QSCALE = 2.0;

  // Register map
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_CTRL = 12'h004;
  localparam logic [11:0] REG_OFFSET = 12'h008;
  localparam logic [11:0] REG_LIMIT = 12'h00C;
  localparam logic [11:0] REG_RETRY_OFFSET = 12'h010;
  localparam logic [11:0] REG_RETRY_LIMIT = 12'h014;
  localparam logic [11:0] REG_STATUS = 12'h018;
  localparam logic [11:0] REG_SECTOR_COUNT = 12'h01C;
  localparam logic [11:0] REG_FAILURE_COUNT = 12'h020;
  localparam logic [11:0] REG_LENGTH_ERROR_COUNT = 12'h024;
  localparam logic [31:0] ID_VALUE = 32'h4252_4430;
  localparam int CTRL_RETRY_EN_BIT = 0;
  localparam int CTRL_CLEAR_BIT = 1;
  localparam logic [31:0] CTRL_READ_MASK = 32'h1;
  localparam int REG_COUNT = 10;

  // Register accesses by target, in address order
  typedef enum int {
    ACCESS_ID,
    ACCESS_CTRL,
    ACCESS_OFFSET,
    ACCESS_LIMIT,
    ACCESS_RETRY_OFFSET,
    ACCESS_RETRY_LIMIT,
    ACCESS_STATUS,
    ACCESS_SECTOR_COUNT,
    ACCESS_FAILURE_COUNT,
    ACCESS_LENGTH_ERROR_COUNT,
    ACCESS_UNMAPPED,
    ACCESS_UNALIGNED
  } register_access_t;

  typedef enum int {
    LEGALITY_LEGAL,
    LEGALITY_ILLEGAL,
    LEGALITY_UNSPECIFIED
  } legality_t;

  typedef enum int {
    STROBES_FULL_LEGAL,
    STROBES_FULL_ILLEGAL,
    STROBES_PARTIAL_LEGAL,
    STROBES_PARTIAL_ILLEGAL,
    STROBES_ILLEGAL_MASKED,
    STROBES_NONE
  } strobe_merge_t;

  function automatic register_access_t access_of(input logic [11:0] address);
    if (address[1:0] != 2'b00) return ACCESS_UNALIGNED;
    if (address[11:2] < REG_COUNT) return register_access_t'(int'(address[11:2]));
    return ACCESS_UNMAPPED;
  endfunction

  // Reset values of the register map, by word index
  function automatic logic [31:0] register_reset_value(input int index);
    case (index)
      0: return ID_VALUE;
      3: return 32'd20;
      4: return 32'd1;
      5: return 32'd20;
      default: return 32'h0;
    endcase
  endfunction

  // ID and the read-write registers read back what the testbench can predict
  function automatic bit register_is_shadowed(input logic [11:0] address);
    return access_of(address) <= ACCESS_RETRY_LIMIT;
  endfunction

  function automatic bit register_is_writable(input logic [11:0] address);
    return access_of(address) inside {[ACCESS_CTRL : ACCESS_RETRY_LIMIT]};
  endfunction

  // Legality of the merged word of a write. The map gives a limit as bits 4:0
  // without saying what set bits above them do, so such a word is left
  // unchecked unless its limit field is 0.
  function automatic legality_t register_legality(input logic [11:0] address,
                                                  input logic [31:0] value);
    case (access_of(
        address
    ))
      ACCESS_CTRL: return value[31:2] == '0 ? LEGALITY_LEGAL : LEGALITY_ILLEGAL;
      ACCESS_OFFSET, ACCESS_RETRY_OFFSET:
      return (value >> W_M) == 0 ? LEGALITY_LEGAL : LEGALITY_ILLEGAL;
      ACCESS_LIMIT, ACCESS_RETRY_LIMIT: begin
        if (value[4:0] == 5'd0) return LEGALITY_ILLEGAL;
        return value[31:5] == '0 ? LEGALITY_LEGAL : LEGALITY_UNSPECIFIED;
      end
      default: return LEGALITY_ILLEGAL;
    endcase
  endfunction

  // Status beat
  typedef struct packed {
    logic [11:0]       reserved;
    logic [15:0]       changed;
    logic [11:0]       unsatisfied;
    logic              length_error;
    logic              retry;
    logic              converged;
    logic [ITER_W-1:0] iterations;
    logic [TAG_W-1:0]  tag;
  } status_t;

  // Register values a sector is decoded with
  typedef struct packed {
    int offset;
    int limit;
    int retry_enable;
    int retry_offset;
    int retry_limit;
  } setting_t;

  localparam setting_t RESET_SETTING = '{
      offset: DEFAULT_OFFSET,
      limit: DEFAULT_LIMIT,
      retry_enable: 0,
      retry_offset: DEFAULT_RETRY_OFFSET,
      retry_limit: DEFAULT_RETRY_LIMIT
  };

  // Outcome of a status beat against the limit of its reported attempt
  typedef enum int {
    RESULT_NOT_DECODED,
    RESULT_CONVERGED_IN_ONE,
    RESULT_CONVERGED_BETWEEN,
    RESULT_CONVERGED_AT_LIMIT,
    RESULT_FAILED_AT_ONE,
    RESULT_FAILED_BETWEEN,
    RESULT_FAILED_AT_MAXIMUM,
    RESULT_OTHER
  } status_outcome_t;

  typedef enum int {
    RETRY_DISABLED,
    RETRY_NOT_NEEDED,
    RETRY_CONVERGED,
    RETRY_FAILED,
    RETRY_OTHER
  } retry_result_t;

  typedef enum int {
    FRAMING_FULL,
    FRAMING_EARLY,
    FRAMING_ONE_BEAT,
    FRAMING_MISSING
  } framing_t;

  typedef enum int {
    BOUNDARY_DISTINCT,
    BOUNDARY_TIE,
    BOUNDARY_ZERO_TIE,
    BOUNDARY_SATURATED_TIE
  } boundary_t;

  localparam int LIMIT_MAX = 31;

  function automatic status_outcome_t status_outcome(input status_t status, input int limit);
    if (status.iterations == 0) return status.converged ? RESULT_NOT_DECODED : RESULT_OTHER;
    if (status.converged) begin
      if (int'(status.iterations) == limit) return RESULT_CONVERGED_AT_LIMIT;
      if (status.iterations == 1) return RESULT_CONVERGED_IN_ONE;
      return RESULT_CONVERGED_BETWEEN;
    end
    if (int'(status.iterations) != limit) return RESULT_OTHER;
    if (limit == 1) return RESULT_FAILED_AT_ONE;
    if (limit == LIMIT_MAX) return RESULT_FAILED_AT_MAXIMUM;
    return RESULT_FAILED_BETWEEN;
  endfunction

  // Values on both sides of the truncation boundary of a channel symbol: the
  // n_m - 1 smallest of its 15 reliabilities are kept, after saturation to
  // the message width
  function automatic boundary_t boundary_of(input logic [93:0] symbol);
    int values[15];
    int value;
    int position;
    foreach (values[eta]) begin
      value = int'(symbol[4+6*eta+:6]);
      if (value > MSG_MAX) value = MSG_MAX;
      position = eta;
      while (position > 0 && values[position-1] > value) begin
        values[position] = values[position-1];
        position--;
      end
      values[position] = value;
    end
    if (values[N_M-2] != values[N_M-1]) return BOUNDARY_DISTINCT;
    if (values[N_M-2] == 0) return BOUNDARY_ZERO_TIE;
    if (values[N_M-2] == MSG_MAX) return BOUNDARY_SATURATED_TIE;
    return BOUNDARY_TIE;
  endfunction

  // Wanted outcome of a generated sector
  typedef enum int {
    WANT_ANY,
    WANT_DECODED_CONVERGED,
    WANT_FAILED,
    WANT_NOT_DECODED,
    WANT_RETRY_CONVERGED,
    WANT_DECODED,
    WANT_RETRY
  } want_t;

  // Seeded generator for gaps, stalls and tags, so that every simulator sees
  // the same stream for a seed (splitmix64)
  class brd_tb_rng;
    local longint unsigned state;

    function new(longint unsigned seed);
      state = seed;
    endfunction

    function int unsigned next();
      longint unsigned mixed;
      state = state + 64'h9E37_79B9_7F4A_7C15;
      mixed = state;
      mixed = (mixed ^ (mixed >> 30)) * 64'hBF58_476D_1CE4_E5B9;
      mixed = (mixed ^ (mixed >> 27)) * 64'h94D0_49BB_1331_11EB;
      mixed = mixed ^ (mixed >> 31);
      return mixed[63:32];
    endfunction

    function int unsigned below(int unsigned limit);
      return next() % limit;
    endfunction

    function bit percent(int unsigned chance);
      return below(100) < chance;
    endfunction
  endclass

  // One sector: what the detector sends and what the model expects back
  class brd_tb_sector;
    int index;
    string kind_name;
    int kind;
    int seed;
    real ebn0_db;
    logic [TAG_W-1:0] tag;
    setting_t setting;
    int burst_start;
    int burst_length;
    int beats_sent;
    int tlast_beat;
    bit length_error;
    bit [IN_W-1:0] beats[];
    logic [OUT_W-1:0] data[];
    status_t status;

    function new();
      index = 0;
      kind_name = "";
      kind = 0;
      seed = 0;
      ebn0_db = 0.0;
      tag = '0;
      setting = RESET_SETTING;
      burst_start = 0;
      burst_length = 0;
      beats_sent = BEATS_IN;
      tlast_beat = BEATS_IN - 1;
      length_error = 1'b0;
      status = '0;
    endfunction

    function string describe();
      return $sformatf("sector %0d tag 0x%04h kind %s seed %0d", index, tag, kind_name, seed);
    endfunction
  endclass

  // Reference model
  function automatic string model_code_path(string override_path);
    if (override_path != "") return override_path;
    return $sformatf("dv/cfg/code_z%0d_c%0d.txt", Z, NB_COLS);
  endfunction

  // Builds a sector in a model slot
  function automatic int model_build(input brd_tb_sector sector, input int slot);
    return brd_model_build(
        slot,
        sector.kind,
        sector.seed,
        sector.ebn0_db,
        QSCALE,
        sector.burst_start,
        sector.burst_length
    );
  endfunction

  // Decodes the slot with the sector's setting and fills in the expected
  // data beats and status, leaving the input beats alone
  function automatic int model_expect(input brd_tb_sector sector, input int slot);
    int rc;
    brd_model_set_framing(slot, sector.beats_sent, int'(sector.length_error));
    rc = brd_model_decode(
        slot,
        sector.setting.offset,
        sector.setting.limit,
        sector.setting.retry_enable,
        sector.setting.retry_offset,
        sector.setting.retry_limit,
        int'(sector.tag)
    );
    if (rc < 0) return rc;

    sector.data = new[BEATS_OUT];
    foreach (sector.data[m]) sector.data[m] = brd_model_output_beat(slot, m);

    // The model's beat after the data is the status beat
    sector.status = status_t'(brd_model_output_beat(slot, BEATS_OUT));
    return 0;
  endfunction

  // Decodes the slot and also copies the input beats into the record. The
  // ignored bits of every input beat are filled from the generator to show
  // that the block ignores them.
  function automatic int model_decode(input brd_tb_sector sector, input int slot,
                                      input brd_tb_rng rng);
    bit [IN_W-1:0] beat;

    if (model_expect(sector, slot) < 0) return -1;
    sector.beats = new[sector.beats_sent];
    foreach (sector.beats[m]) begin
      brd_model_input_beat(slot, m, beat);
      beat[95:94] = 2'(rng.next());
      beat[191:190] = 2'(rng.next());
      sector.beats[m] = beat;
    end
    return 0;
  endfunction

  function automatic bit outcome_fits(input status_t status, input want_t want);
    case (want)
      WANT_DECODED_CONVERGED: return status.converged && status.iterations != 0 && !status.retry;
      WANT_FAILED: return !status.converged;
      WANT_NOT_DECODED: return status.converged && status.iterations == 0;
      WANT_RETRY_CONVERGED: return status.converged && status.retry;
      WANT_DECODED: return status.iterations != 0;
      WANT_RETRY: return status.retry;
      default: return 1'b1;
    endcase
  endfunction

  // In-order scoreboard of data and status beats
  class brd_tb_scoreboard;
    string run_name;
    brd_tb_sector expected[$];
    int beat_index;
    int sector_beat_errors;
    int error_count;
    int failed_sectors;
    int sectors_done;
    int failures_seen;
    int length_errors_seen;
    int iterations_seen;

    localparam int BEAT_REPORT_LIMIT = 4;

    function new(string name);
      run_name = name;
      beat_index = 0;
      sector_beat_errors = 0;
      error_count = 0;
      failed_sectors = 0;
      sectors_done = 0;
      failures_seen = 0;
      length_errors_seen = 0;
      iterations_seen = 0;
    endfunction

    function void push(brd_tb_sector sector);
      expected.push_back(sector);
    endfunction

    function bit empty();
      return expected.size() == 0;
    endfunction

    // Sectors in flight are lost at a reset
    function void flush();
      expected.delete();
      beat_index = 0;
      sector_beat_errors = 0;
    endfunction

    function void clear_counts();
      sectors_done = 0;
      failures_seen = 0;
      length_errors_seen = 0;
    endfunction

    function void mismatch(brd_tb_sector sector, string field, longint cycle, string want,
                           string seen);
      error_count++;
      sector_beat_errors++;
      if (sector_beat_errors <= BEAT_REPORT_LIMIT)
        $display(
            "MISMATCH %s %s beat %0d field %s cycle %0d expected %s seen %s",
            run_name,
            sector.describe(),
            beat_index,
            field,
            cycle,
            want,
            seen
        );
    endfunction

    function void check_status(brd_tb_sector sector, status_t seen, longint cycle);
      status_t want;
      want = sector.status;
      if (seen.tag !== want.tag)
        mismatch(sector, "tag", cycle, $sformatf("0x%04h", want.tag), $sformatf("0x%04h", seen.tag
                 ));
      if (seen.iterations !== want.iterations)
        mismatch(sector, "iterations", cycle, $sformatf("%0d", want.iterations), $sformatf(
                 "%0d", seen.iterations));
      if (seen.converged !== want.converged)
        mismatch(sector, "converged", cycle, $sformatf("%0d", want.converged), $sformatf(
                 "%0d", seen.converged));
      if (seen.retry !== want.retry)
        mismatch(sector, "retry", cycle, $sformatf("%0d", want.retry), $sformatf("%0d", seen.retry
                 ));
      if (seen.length_error !== want.length_error)
        mismatch(sector, "length_error", cycle, $sformatf("%0d", want.length_error), $sformatf(
                 "%0d", seen.length_error));
      if (seen.unsatisfied !== want.unsatisfied)
        mismatch(sector, "unsatisfied", cycle, $sformatf("%0d", want.unsatisfied), $sformatf(
                 "%0d", seen.unsatisfied));
      if (seen.changed !== want.changed)
        mismatch(sector, "changed", cycle, $sformatf("%0d", want.changed), $sformatf(
                 "%0d", seen.changed));
      if (seen.reserved !== '0)
        mismatch(sector, "reserved", cycle, "0", $sformatf("0x%03h", seen.reserved));
    endfunction

    // Checks one accepted output beat
    function void check_beat(logic [OUT_W-1:0] data, logic last, logic user, longint cycle);
      brd_tb_sector sector;
      bit is_status;
      string suffix;

      if (expected.size() == 0) begin
        error_count++;
        $display("MISMATCH %s unexpected output beat cycle %0d data 0x%016h last %b user %b",
                 run_name, cycle, data, last, user);
        return;
      end
      sector = expected[0];
      is_status = beat_index == BEATS_OUT;

      if (last !== is_status)
        mismatch(sector, "tlast", cycle, $sformatf("%0d", is_status), $sformatf("%b", last));
      if (user !== is_status)
        mismatch(sector, "tuser", cycle, $sformatf("%0d", is_status), $sformatf("%b", user));

      if (!is_status) begin
        if (data !== sector.data[beat_index])
          mismatch(sector, "data", cycle, $sformatf("0x%016h", sector.data[beat_index]), $sformatf(
                   "0x%016h", data));
        beat_index++;
        return;
      end

      check_status(sector, status_t'(data), cycle);
      if (sector_beat_errors > BEAT_REPORT_LIMIT)
        $display(
            "MISMATCH %s %s: %0d differences in all",
            run_name,
            sector.describe(),
            sector_beat_errors
        );
      if (sector_beat_errors != 0) failed_sectors++;
      suffix = "";
      if (sector_beat_errors != 0) suffix = " MISMATCH";
      $display(
          "sector %0d tag 0x%04h iterations %0d converged %0d unsatisfied %0d changed %0d retry %0d length_error %0d cycle %0d%s",
          sector.index, sector.status.tag, sector.status.iterations, sector.status.converged,
          sector.status.unsatisfied, sector.status.changed, sector.status.retry,
          sector.status.length_error, cycle, suffix);
      sectors_done++;
      iterations_seen += int'(sector.status.iterations);
      if (!sector.status.converged) failures_seen++;
      if (sector.status.length_error) length_errors_seen++;
      void'(expected.pop_front());
      beat_index = 0;
      sector_beat_errors = 0;
    endfunction
  endclass

  // Residue mod 15 of a row index by folding nibbles, since 16 = 1 mod 15
  function automatic logic [3:0] mod15(input logic [11:0] value);
    logic [5:0] sum1;
    logic [4:0] sum2;
    sum1 = 6'(value[3:0]) + 6'(value[7:4]) + 6'(value[11:8]);
    sum2 = 5'(sum1[3:0]) + 5'(sum1[5:4]);
    if (sum2 >= 5'd15) sum2 = sum2 - 5'd15;
    if (sum2 >= 5'd15) sum2 = sum2 - 5'd15;
    return sum2[3:0];
  endfunction

  // Edge coefficient alpha^((a + b*r) mod 15) of row r in block (layer, column)
  function automatic gf_t edge_coef(input layer_t layer, input col_t column, input row_t row);
    logic [3:0] exp_a;
    logic [3:0] exp_b;
    logic [3:0] row_mod;
    logic [7:0] product;
    logic [3:0] exponent;
    exp_a = 4'(brd_code_pkg::CODE_EXP_A[layer][column]);
    exp_b = 4'(brd_code_pkg::CODE_EXP_B[layer][column]);
    row_mod = mod15(12'(row));
    product = exp_b * row_mod;
    exponent = mod15(12'(product) + 12'(exp_a));
    return brd_gf_pkg::GF_EXP[exponent];
  endfunction

endpackage
/* verilator lint_on DECLFILENAME */
/* verilator lint_on UNUSEDSIGNAL */
