// Unit testbench of brd_eq_zps, brd_eq_sync with brd_eq_out, and brd_eq_regs
module brd_eq_back_tb
  import brd_eq_pkg::*;
;

  localparam int OUT_W = 8;
  localparam int N_TAPS = 10;
  localparam int N_BITS = 64;
  localparam int SECTOR_BEATS = N_BITS / 8;
  localparam int PIPE = 20;
  localparam int WATCHDOG = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int errors = 0;
  int checks = 0;
  int cycle = 0;
  localparam int ZPS_LATENCY = 15;

  always @(posedge clk) cycle <= cycle + 1;

  always #1 clk = !clk;

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "cycle watchdog");
  end

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endtask

  brd_eq_params_t [READ_SLOTS-1:0] params;
  logic fir_valid;
  brd_eq_beat_t fir_beat;
  logic [7:0][OUT_W-1:0] fir_y;

  initial begin
    params = '0;
    fir_valid = 1'b0;
    fir_beat = '0;
    fir_y = '0;
  end

  // ---------------------------------------------------------------- ZPS
  logic zps_nco_valid;
  logic [READ_ID_W-1:0] zps_nco_read;
  logic signed [FREQ_W-1:0] zps_nco_freq;
  logic signed [PERIOD_W-1:0] zps_nco_phase;
  logic zps_out_valid;
  logic [READ_ID_W-1:0] zps_out_read;
  logic signed [ANGLE_W-1:0] zps_out_phase;
  logic signed [ANGLE_W-1:0] zps_out_delta;

  brd_eq_zps #(
      .OUT_W(OUT_W)
  ) u_zps (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_units_params(params),
      .fir_units_valid(fir_valid),
      .fir_units_beat (fir_beat),
      .fir_units_y    (fir_y),
      .zps_nco_valid  (zps_nco_valid),
      .zps_nco_read   (zps_nco_read),
      .zps_nco_freq   (zps_nco_freq),
      .zps_nco_phase  (zps_nco_phase),
      .zps_out_valid  (zps_out_valid),
      .zps_out_read   (zps_out_read),
      .zps_out_phase  (zps_out_phase),
      .zps_out_delta  (zps_out_delta)
  );

  // The angle as the specification defines it
  function automatic int cordic(input int i_sum, input int q_sum);
    int x, y, z, xn, yn;
    int table_a[10] = '{512, 302, 160, 81, 41, 20, 10, 5, 3, 1};
    x = 4 * i_sum;
    y = 4 * q_sum;
    z = 0;
    if (i_sum < 0 && q_sum >= 0) begin
      x = 4 * q_sum;
      y = -4 * i_sum;
      z = 1024;
    end else if (i_sum < 0) begin
      x = -4 * q_sum;
      y = 4 * i_sum;
      z = 3072;
    end
    for (int s = 0; s < 10; s++) begin
      if (y >= 0) begin
        xn = x + (y >>> s);
        yn = y - (x >>> s);
        z  = z + table_a[s];
      end else begin
        xn = x - (y >>> s);
        yn = y + (x >>> s);
        z  = z - table_a[s];
      end
      x = xn;
      y = yn;
    end
    return ((z % 4096) + 4096) % 4096;
  endfunction

  function automatic int wrap(input int value, input int modulus);
    return ((value % modulus) + modulus) % modulus;
  endfunction

  // Stimulus changes at the falling edge
  task automatic send_beat(input brd_eq_beat_t beat, input logic [7:0][OUT_W-1:0] y);
    @(negedge clk);
    fir_valid = 1'b1;
    fir_beat  = beat;
    fir_y     = y;
    @(posedge clk);
  endtask

  task automatic idle_beat();
    @(negedge clk);
    fir_valid = 1'b0;
    @(posedge clk);
  endtask

  // One read through ZPS with given window sums per beat
  task automatic zps_case(input int read, input int start, input int beats, input int gap_log2,
                          input int ia, input int qa, input int ib, input int qb,
                          input bit random_samples);
    int gap = 1 << gap_log2;
    int sum_i[2];
    int sum_q[2];
    int theta_a, theta_b, delta, phase;
    int last_cycle, seen_cycle;
    brd_eq_beat_t beat;
    logic [7:0][OUT_W-1:0] y;
    params[read].zps_start = 8'(start);
    params[read].zps_beats = 5'(beats);
    params[read].zps_gap_log2 = 3'(gap_log2);
    sum_i = '{0, 0};
    sum_q = '{0, 0};
    for (int m = 0; m < start + gap + beats; m++) begin
      beat = '0;
      beat.read = READ_ID_W'(read);
      beat.beat = BEAT_W'(m);
      beat.first = m == 0;
      beat.zps_a = m >= start && m < start + beats;
      beat.zps_b = m >= start + gap && m < start + gap + beats;
      for (int j = 0; j < 8; j++) y[j] = random_samples ? OUT_W'($urandom) : '0;
      if (!random_samples) begin
        y[0] = OUT_W'(beat.zps_b ? ib : ia);
        y[3] = OUT_W'(beat.zps_b ? qb : qa);
      end
      if (beat.zps_a || beat.zps_b) begin
        int w = beat.zps_b ? 1 : 0;
        sum_i[w] += int'(signed'(y[0])) - int'(signed'(y[2])) + int'(signed'(y[4])) -
            int'(signed'(y[6]));
        sum_q[w] += int'(signed'(y[3])) - int'(signed'(y[1])) + int'(signed'(y[7])) -
            int'(signed'(y[5]));
      end
      send_beat(beat, y);
      if (beat.zps_b) last_cycle = cycle;
      if ($urandom_range(3) == 0) idle_beat();
    end
    idle_beat();
    theta_a = cordic(sum_i[0], sum_q[0]);
    theta_b = cordic(sum_i[1], sum_q[1]);
    delta = wrap(theta_b - theta_a + 2048, 4096) - 2048;
    phase = wrap(theta_b + delta, 4096) % 1024 - 512;
    while (!zps_nco_valid) @(posedge clk);
    seen_cycle = cycle;
    check(seen_cycle - last_cycle == ZPS_LATENCY, $sformatf(
          "ZPS latency %0d", seen_cycle - last_cycle));
    check(zps_nco_read == READ_ID_W'(read) && zps_out_read == READ_ID_W'(read) && zps_out_valid,
          "ZPS read");
    check(int'(zps_out_delta) == delta, $sformatf(
          "delta %0d, expected %0d (I %0d %0d Q %0d %0d)",
          zps_out_delta, delta, sum_i[0], sum_i[1], sum_q[0], sum_q[1]));
    check(int'(zps_out_phase) == phase, $sformatf("phase %0d, expected %0d", zps_out_phase, phase));
    check(longint'(zps_nco_freq) == -longint'(delta) * (longint'(1) << (15 - gap_log2)),
          $sformatf("dT %0d for delta %0d", zps_nco_freq, delta));
    check(int'(zps_nco_phase) == -phase * 1024, $sformatf("dP %0d for phase %0d", zps_nco_phase,
                                                          phase));
    @(posedge clk);
    check(!zps_nco_valid, "ZPS gives one result a read");
  endtask

  task automatic test_zps();
    int known[8][2] = '{
        '{100, 0},
        '{70, 70},
        '{0, 100},
        '{-70, 70},
        '{-100, 0},
        '{-70, -70},
        '{0, -100},
        '{70, -70}
    };
    int expect_angle[8] = '{0, 512, 1024, 1536, 2048, 2560, 3072, 3584};
    // The reference CORDIC on the eight compass points, within its last step
    for (int k = 0; k < 8; k++) begin
      int angle = cordic(known[k][0], known[k][1]);
      int error = wrap(angle - expect_angle[k] + 2048, 4096) - 2048;
      check(error >= -2 && error <= 2, $sformatf("reference angle %0d at point %0d", angle, k));
    end
    // Window A and B at every pair of compass points, windows 1 to 16 beats
    for (int a = 0; a < 8; a++) begin
      for (int b = 0; b < 8; b++) begin
        zps_case((a + b) % 4, a, 1 + (a * 8 + b) % 16, 4 + b % 4, known[a][0] / 4,
                 known[a][1] / 4, known[b][0] / 4, known[b][1] / 4, 1'b0);
      end
    end
    // Extremes and random samples
    zps_case(1, 0, 16, 4, 127, -128, -128, 127, 1'b0);
    zps_case(2, 3, 16, 7, -128, -128, 0, 0, 1'b0);
    zps_case(3, 0, 4, 2, 0, 0, -1, 0, 1'b0);
    for (int n = 0; n < 60; n++) begin
      int gap_log2 = $urandom_range(7, 2);
      zps_case(n % 4, $urandom_range(20), $urandom_range((1 << gap_log2) > 16 ? 16 :
                                                         (1 << gap_log2), 1), gap_log2, 0, 0, 0,
               0, 1'b1);
    end
  endtask

  event zps_done;
  event sync_done;
  event regs_done;

  initial begin
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    test_zps();
    $display("zps: %0d checks, %0d errors", checks, errors);
    -> zps_done;
  end

  `include "brd_eq_back_tb_sector.svh"
  `include "brd_eq_back_tb_regs.svh"

  initial begin
    @(regs_done);
    $display("back unit tests: %0d checks, %0d errors", checks, errors);
    if (errors != 0) begin
      $display("TEST FAILED");
      $fatal(1, "back unit tests failed");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
