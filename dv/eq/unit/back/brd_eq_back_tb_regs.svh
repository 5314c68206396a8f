// Registers through APB4

logic psel = 1'b0;
logic penable = 1'b0;
logic pwrite = 1'b0;
logic [11:0] paddr = '0;
logic [31:0] pwdata = '0;
logic [3:0] pstrb = '0;
logic [31:0] prdata;
logic pready;
logic pslverr;
brd_eq_params_t regs_params;
logic regs_load_pending;
logic [N_TAPS-1:0][COEF_W-1:0] regs_shadow;
logic load_taken = 1'b0;
logic read_open = 1'b0;
logic rdone = 1'b0;
logic rfound = 1'b0;
logic rshort = 1'b0;
logic rmiss = 1'b0;
logic rlength = 1'b0;
logic [N_TAPS-1:0][COEF_W-1:0] rcoef = '0;
logic [PERIOD_W-1:0] rperiod = '0;
logic signed [ANGLE_W-1:0] rphase = '0;
logic signed [ANGLE_W-1:0] rdelta = '0;

brd_eq_regs #(
    .OUT_W (OUT_W),
    .N_TAPS(N_TAPS),
    .N_BITS(36480)
) u_regs (
    .clk                  (clk),
    .rst_n                (rst_n),
    .apb_psel             (psel),
    .apb_penable          (penable),
    .apb_pwrite           (pwrite),
    .apb_paddr            (paddr),
    .apb_pwdata           (pwdata),
    .apb_pstrb            (pstrb),
    .apb_pprot            (3'b000),
    .apb_prdata           (prdata),
    .apb_pready           (pready),
    .apb_pslverr          (pslverr),
    .regs_in_params       (regs_params),
    .regs_in_load_pending (regs_load_pending),
    .regs_in_shadow       (regs_shadow),
    .in_regs_load_taken   (load_taken),
    .in_regs_read_open    (read_open),
    .in_regs_length_error (rlength),
    .out_regs_done        (rdone),
    .out_regs_found       (rfound),
    .out_regs_short       (rshort),
    .out_regs_miss        (rmiss),
    .out_regs_coef        (rcoef),
    .out_regs_period      (rperiod),
    .out_regs_phase       (rphase),
    .out_regs_delta       (rdelta)
);

task automatic apb(input bit write, input logic [11:0] address, input logic [31:0] data,
                   input logic [3:0] strobe, output logic [31:0] read_data, output bit error);
  psel <= 1'b1;
  pwrite <= write;
  paddr <= address;
  pwdata <= data;
  pstrb <= write ? strobe : 4'b0;
  @(posedge clk);
  penable <= 1'b1;
  @(posedge clk);
  while (!pready) @(posedge clk);
  read_data = prdata;
  error = pslverr;
  psel <= 1'b0;
  penable <= 1'b0;
  @(posedge clk);
endtask

task automatic expect_read(input logic [11:0] address, input logic [31:0] value, input bit error);
  logic [31:0] data;
  bit slverr;
  apb(1'b0, address, '0, '0, data, slverr);
  check(data == (error ? 32'h0 : value) && slverr == error, $sformatf(
        "read %h gave %h err %b, expected %h err %b", address, data, slverr, value, error));
endtask

task automatic expect_write(input logic [11:0] address, input logic [31:0] value,
                            input logic [3:0] strobe, input bit error);
  logic [31:0] data;
  bit slverr;
  apb(1'b1, address, value, strobe, data, slverr);
  check(slverr == error, $sformatf("write %h of %h strobe %b err %b, expected %b", address, value,
                                   strobe, slverr, error));
endtask

// One writable register: reset value, legal and illegal words, strobes
task automatic rw_case(input logic [11:0] address, input logic [31:0] reset_value,
                       input logic [31:0] legal, input logic [31:0] illegal[$]);
  expect_read(address, reset_value, 0);
  expect_write(address, legal, 4'hF, 0);
  expect_read(address, legal, 0);
  foreach (illegal[n]) begin
    expect_write(address, illegal[n], 4'hF, 1);
    expect_read(address, legal, 0);
  end
  // Strobed bytes merge with the held value
  expect_write(address, reset_value, 4'b0001, 0);
  expect_read(address, {legal[31:8], reset_value[7:0]}, 0);
  expect_write(address, reset_value, 4'hF, 0);
  expect_read(address, reset_value, 0);
endtask

task automatic pulse_done(input bit found, input bit short_read, input bit miss, input bit length);
  rdone <= 1'b1;
  rfound <= found;
  rshort <= short_read;
  rmiss <= miss;
  rlength <= length;
  @(posedge clk);
  rdone <= 1'b0;
  rfound <= 1'b0;
  rshort <= 1'b0;
  rmiss <= 1'b0;
  rlength <= 1'b0;
endtask

// Reset coefficients of the 14-tap MMSE set, centred on entry 6
localparam int RESET_COEF[14] = '{-4, -6, -1, 2, -112, 71, 364, 72, -112, 3, -2, -7, 0, -5};

task automatic test_regs();
  logic [31:0] data;
  bit slverr;
  logic [31:0] illegal[$];
  int cycle_before;

  check(pready, "pready after reset");
  expect_read(REG_ID, 32'h4244_4551, 0);
  expect_read(REG_STATUS, 0, 0);
  expect_read(REG_CTRL, 0, 0);
  expect_write(REG_ID, 1, 4'hF, 1);
  expect_write(REG_STATUS, 1, 4'hF, 1);
  expect_read(12'h048, 0, 1);
  expect_read(12'h00D, 0, 1);
  expect_write(12'h00E, 32'h100000, 4'hF, 1);
  expect_read(12'h0FC, 0, 1);
  expect_read(12'h100 + 4 * N_TAPS, 0, 1);
  expect_read(12'h200 + 4 * N_TAPS, 0, 1);
  expect_write(12'h300, 0, 4'hF, 1);

  illegal = '{32'h0020_0000, 32'h000E_FFFF, 32'h0011_0001, 32'h8010_0000};
  rw_case(REG_FREQ_INIT, 32'h0010_0000, 32'h000F_0000, illegal);
  expect_write(REG_FREQ_INIT, 32'h0011_0000, 4'hF, 0);
  expect_read(REG_FREQ_INIT, 32'h0011_0000, 0);
  expect_write(REG_FREQ_INIT, 32'h0010_0000, 4'hF, 0);
  illegal = '{32'h0000_0020, 32'h0000_2000, 32'h8000_0000, 32'h0020_0000};
  rw_case(REG_LOOP_GAIN, 32'h0B07_0A08, 32'h1F01_1F02, illegal);
  illegal = '{32'h0100_0000, 32'h8000_0000};
  rw_case(REG_TARGET, 32'h0014_2814, 32'h00EC_8101, illegal);
  illegal = '{32'h0000_0200, 32'h0000_0500, 32'h0000_0100, 32'h0000_0011 | 32'h700,
              32'h0000_0009 | 32'h200, 32'h0000_0020 | 32'h400, 32'h0100_0504, 32'h0000_0880};
  rw_case(REG_ZPS, 32'h0000_0610, 32'h00FF_0710, illegal);
  expect_write(REG_ZPS, 32'h0000_0204, 4'hF, 0);
  expect_read(REG_ZPS, 32'h0000_0204, 0);
  expect_write(REG_ZPS, 32'h0000_0610, 4'hF, 0);
  illegal = '{32'h0000_0400, 32'h03FF_0000 | 32'h0400_0000, 32'h0000_03FF};
  rw_case(REG_MODE, 32'h0040_0048, 32'h03FF_03FF, illegal);
  illegal = '{};
  rw_case(REG_SYNC_PATTERN, 32'hD363_8F33, 32'h1234_5678, illegal);
  illegal = '{32'h0001_0002, 32'h0001_0021, 32'h0000_0020, 32'h4001_0020, 32'h0001_0060,
              32'h0001_0420};
  rw_case(REG_SYNC_CTRL, 32'h044C_0020, 32'h3FFF_0003, illegal);
  illegal = '{32'h0000_0002, 32'h0000_1000, 32'h0000_0080};
  rw_case(REG_LMS, 32'h0000_0800, 32'h0000_0F01, illegal);
  illegal = '{32'h0000_0000, 32'h0001_0000};
  rw_case(REG_READ_BEATS_MAX, 32'd5584, 32'h0000_FFFF, illegal);
  for (int tap = 0; tap < N_TAPS; tap++) begin
    int reset_coef;
    reset_coef = RESET_COEF[tap+6-(N_TAPS-1)/2];
    illegal = '{32'h0000_0400, 32'hFFFF_FFFF};
    rw_case(REG_COEF + 12'(4 * tap), 32'(reset_coef) & 32'h3FF, 32'h3FF, illegal);
    expect_read(REG_COEF_LIVE + 12'(4 * tap), 32'(reset_coef), 0);
    expect_write(REG_COEF_LIVE + 12'(4 * tap), 0, 4'hF, 1);
  end

  // Live values reach the next read
  expect_write(REG_SYNC_CTRL, 32'h0123_0011, 4'hF, 0);
  check(regs_params.sm_len == 6'd17 && regs_params.sync_thresh == 14'h123 &&
        regs_params.freq_init == 21'h10_0000 && regs_params.kp_acq == 5'd8 &&
        regs_params.ki_trk == 5'd11 && regs_params.target1 == 8'd40 &&
        regs_params.zps_gap_log2 == 3'd6 && regs_params.sync_beats == 10'd64 &&
        regs_params.read_beats_max == 16'd5584 && regs_params.lms_mu == 4'd8,
        "live parameters");

  // Coefficient load, pending until a first beat takes it
  expect_write(REG_COEF + 12'(4 * 2), 32'h2AA, 4'hF, 0);
  check(regs_shadow[2] == 10'h2AA, "shadow coefficient");
  expect_write(REG_CTRL, 32'h1, 4'hF, 0);
  check(regs_load_pending, "load pending after the write");
  expect_read(REG_STATUS, 32'h1, 0);
  expect_write(REG_CTRL, 32'h1, 4'hF, 0);
  expect_write(REG_CTRL, 32'h4, 4'hF, 1);
  load_taken <= 1'b1;
  @(posedge clk);
  load_taken <= 1'b0;
  @(posedge clk);
  check(!regs_load_pending, "load taken");
  // A load written in the cycle of a first beat that takes the older one
  // stays for the next read
  expect_write(REG_CTRL, 32'h1, 4'hF, 0);
  psel <= 1'b1;
  pwrite <= 1'b1;
  paddr <= REG_CTRL;
  pwdata <= 32'h1;
  pstrb <= 4'hF;
  @(posedge clk);
  penable <= 1'b1;
  load_taken <= 1'b1;
  @(posedge clk);
  penable <= 1'b0;
  psel <= 1'b0;
  load_taken <= 1'b0;
  @(posedge clk);
  check(regs_load_pending, "load written with a first beat stays pending");
  load_taken <= 1'b1;
  @(posedge clk);
  load_taken <= 1'b0;
  @(posedge clk);
  read_open <= 1'b1;
  expect_read(REG_STATUS, 32'h2, 0);
  read_open <= 1'b0;

  // Counters, from the cycle after the done
  pulse_done(1, 0, 0, 0);
  pulse_done(1, 1, 0, 1);
  pulse_done(0, 0, 1, 0);
  pulse_done(0, 0, 0, 1);
  expect_read(REG_READ_COUNT, 2, 0);
  expect_read(REG_SHORT_READ_COUNT, 1, 0);
  expect_read(REG_SYNC_MISS_COUNT, 1, 0);
  expect_read(REG_LENGTH_ERROR_COUNT, 2, 0);
  // A done one cycle before the setup is not yet counted, two cycles before it is
  psel <= 1'b0;
  rdone <= 1'b1;
  rfound <= 1'b1;
  @(posedge clk);
  rdone <= 1'b0;
  rfound <= 1'b0;
  psel <= 1'b1;
  pwrite <= 1'b0;
  paddr <= REG_READ_COUNT;
  @(posedge clk);
  penable <= 1'b1;
  @(posedge clk);
  check(prdata == 2, $sformatf("read count %0d one cycle after the done", prdata));
  psel <= 1'b0;
  penable <= 1'b0;
  @(posedge clk);
  expect_read(REG_READ_COUNT, 3, 0);
  // A clear keeps the read counted in its own cycle, whose done was in the
  // setup cycle, and a done in the access cycle is counted after it
  psel <= 1'b1;
  pwrite <= 1'b1;
  paddr <= REG_CTRL;
  pwdata <= 32'h2;
  pstrb <= 4'hF;
  rdone <= 1'b1;
  rmiss <= 1'b1;
  @(posedge clk);
  penable <= 1'b1;
  rmiss <= 1'b0;
  rfound <= 1'b1;
  @(posedge clk);
  rdone <= 1'b0;
  rfound <= 1'b0;
  psel <= 1'b0;
  penable <= 1'b0;
  @(posedge clk);
  @(posedge clk);
  expect_read(REG_READ_COUNT, 1, 0);
  expect_read(REG_SYNC_MISS_COUNT, 1, 0);
  expect_read(REG_SHORT_READ_COUNT, 0, 0);
  expect_read(REG_LENGTH_ERROR_COUNT, 0, 0);
  pulse_done(0, 0, 1, 0);
  @(posedge clk);
  expect_write(REG_CTRL, 32'h2, 4'hF, 0);
  expect_read(REG_SYNC_MISS_COUNT, 0, 0);

  // Read-back of a read that found its mark, and not of a miss
  for (int tap = 0; tap < N_TAPS; tap++) rcoef[tap] = COEF_W'(tap * 77 + 512);
  rperiod <= 21'h0F_1234;
  rphase <= -12'sd5;
  rdelta <= 12'sd300;
  @(posedge clk);
  pulse_done(1, 0, 0, 0);
  rcoef <= '0;
  rperiod <= '0;
  rphase <= '0;
  rdelta <= '0;
  pulse_done(0, 0, 1, 0);
  expect_read(REG_FINAL_T, 32'h000F_1234, 0);
  expect_read(REG_ZPS_PHASE, {4'b0, 12'd300, 4'b0, 12'hFFB}, 0);
  for (int tap = 0; tap < N_TAPS; tap++) begin
    expect_read(REG_COEF_LIVE + 12'(4 * tap), 32'(signed'(COEF_W'(tap * 77 + 512))), 0);
  end
  expect_write(REG_CTRL, 32'h2, 4'hF, 0);
  expect_read(REG_FINAL_T, 32'h000F_1234, 0);

  // Reset in the middle of an access, answered from the reset state
  psel <= 1'b1;
  pwrite <= 1'b0;
  paddr <= REG_FINAL_T;
  @(posedge clk);
  penable <= 1'b1;
  rst_n <= 1'b0;
  @(posedge clk);
  check(!pready, "pready low in reset");
  @(posedge clk);
  rst_n <= 1'b1;
  @(posedge clk);
  check(pready && prdata == 32'h0010_0000, $sformatf("access across reset read %h", prdata));
  psel <= 1'b0;
  penable <= 1'b0;
  @(posedge clk);
  expect_read(REG_COEF + 12'(4 * 2), 32'(RESET_COEF[2+6-(N_TAPS-1)/2]) & 32'h3FF, 0);
  expect_read(REG_READ_COUNT, 0, 0);
endtask

initial begin
  @(sync_done);
  test_regs();
  $display("registers done: %0d checks, %0d errors", checks, errors);
  -> regs_done;
end
