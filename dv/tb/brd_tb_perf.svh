// Performance runs, included in brd_tb

// Channel quality of the performance sectors, in Eb/N0 dB. At the default
// code the model averages about three iterations at 4.4 dB, and exactly
// four or exactly two iterations are common at 4.3 and 5.0 dB.
localparam real EBN0_PERF = 4.4;
localparam real EBN0_FOUR = 4.3;
localparam real EBN0_TWO = 5.0;

localparam int PERF_SECTORS = 200;
localparam int PERF_AHEAD = 2;
localparam real CYCLES_PER_ITERATION_MAX = 1900.0;
localparam longint OUTPUT_LATENCY_MAX = 700;
localparam real THROUGHPUT_MIN_GBPS = 3.0;
localparam real CLOCK_GHZ = 0.48;
localparam int CODED_BITS = GF_W * N;

// Measurement state
bit perf_active;
brd_tb_sector perf_expected[$];
longint perf_status_cycles[$];
int perf_iterations[$];
longint perf_first_input;
longint perf_input_idle;
longint perf_output_held;
longint perf_latency_worst;
int perf_latency_worst_sector;
int perf_latency_failures;
int perf_beats_total;

// The input stream counts as idle in a cycle with no valid beat between the
// first beat and the last beat of the run. Every decoded sector's status
// beat is timed from the stop decision of its last attempt.
initial begin
  brd_tb_sector sector;
  longint stop_cycle;
  longint latency;
  int attempts;
  perf_active = 1'b0;
  perf_first_input = -1;
  perf_input_idle = 0;
  perf_output_held = 0;
  perf_latency_worst = -1;
  perf_latency_worst_sector = -1;
  perf_latency_failures = 0;
  perf_beats_total = 0;
  stop_cycle = -1;
  forever begin
    @(posedge clk);
    if (perf_active && reset_stage[1]) begin
      if (s_axis_tvalid === 1'b1 && s_axis_tready === 1'b1 && perf_first_input < 0)
        perf_first_input = cycle;
      if (perf_first_input >= 0 && s_axis_tvalid !== 1'b1 && beats_accepted < perf_beats_total)
        perf_input_idle++;
      if (m_axis_tvalid === 1'b1 && m_axis_tready !== 1'b1) perf_output_held++;

      if (m_axis_tvalid === 1'b1 && m_axis_tready === 1'b1 && m_axis_tlast === 1'b1 &&
          perf_expected.size() != 0) begin
        sector = perf_expected.pop_front();
        perf_status_cycles.push_back(cycle);
        perf_iterations.push_back(int'(sector.status.iterations));
        if (sector.status.iterations != 0) begin
          attempts = sector.status.retry ? 2 : 1;
          if (stop_cycles.size() < attempts)
            test_fail($sformatf("status beat of sector %0d before its stop decision", sector.index
                      ));
          repeat (attempts) stop_cycle = stop_cycles.pop_front();
          latency = cycle - stop_cycle;
          if (latency > perf_latency_worst) begin
            perf_latency_worst = latency;
            perf_latency_worst_sector = sector.index;
          end
          if (latency > OUTPUT_LATENCY_MAX) begin
            perf_latency_failures++;
            $display(
                "PERF %s sector %0d: last beat in cycle %0d, %0d cycles after the stop in cycle %0d",
                test_name, sector.index, cycle, latency, stop_cycle);
          end
        end
      end
    end
  end
end

// The performance targets are those of the default code
task automatic perf_start(input int sectors);
  if (Z != 304 || P != 16 || NB_COLS != 30)
    test_fail("performance runs are defined at the default configuration only");
  perf_beats_total = sectors * BEATS_IN;
  perf_active = 1'b1;
  start_run(0, 0);
  program_setting(RESET_SETTING);
endtask

// Keeps PERF_AHEAD sectors queued, so the input never runs dry
task automatic perf_send(input brd_tb_sector sector);
  while (source_queue.size() >= PERF_AHEAD) @(posedge clk);
  perf_expected.push_back(sector);
  send(sector);
endtask

// Figures of the run over one of two windows. The full window runs from the
// first input beat to the last status beat and counts every sector. The
// steady window runs from the first status beat to the last one and counts
// the sectors after the first, so it leaves out the first sector's load.
typedef struct {
  string  name;
  longint cycles;
  int     sectors;
  int     iterations;
} perf_window_t;

function automatic perf_window_t perf_window();
  perf_window_t window;
  string choice;
  int last;
  if (!$value$plusargs("PERF_WINDOW=%s", choice)) choice = "full";
  last = perf_status_cycles.size() - 1;
  window.iterations = 0;
  if (choice == "steady") begin
    window.name = "first to last status beat";
    window.cycles = perf_status_cycles[last] - perf_status_cycles[0];
    window.sectors = last;
    for (int s = 1; s <= last; s++) window.iterations += perf_iterations[s];
  end else begin
    if (choice != "full") test_fail_now($sformatf("unknown PERF_WINDOW %s", choice));
    window.name = "first input beat to last status beat";
    window.cycles = perf_status_cycles[last] - perf_first_input + 1;
    window.sectors = last + 1;
    foreach (perf_iterations[s]) window.iterations += perf_iterations[s];
  end
  return window;
endfunction

function automatic real throughput_gbps(input perf_window_t window);
  return real'(window.sectors) * real'(CODED_BITS) * CLOCK_GHZ / real'(window.cycles);
endfunction

// Stream conditions and output latency of every run
task automatic perf_report();
  $display("PERF %s stream: %0d idle input cycles, %0d held output cycles", test_name,
           perf_input_idle, perf_output_held);
  $display(
      "PERF %s latency: worst %0d cycles from the last stop decision to the last beat (sector %0d), limit %0d",
      test_name, perf_latency_worst, perf_latency_worst_sector, OUTPUT_LATENCY_MAX);
endtask

task automatic perf_finish();
  if (perf_input_idle != 0 || perf_output_held != 0)
    test_fail("the input went idle or the output was held in a performance run");
  if (perf_latency_failures != 0)
    test_fail($sformatf(
              "%0d sectors left later than %0d cycles after their stop decision",
              perf_latency_failures,
              OUTPUT_LATENCY_MAX
              ));
  if (perf_latency_worst < 0) test_fail("no decoded sector was timed");
  finish_test();
endtask

function automatic void perf_check_window(input perf_window_t window);
  if (window.sectors < 1 || window.cycles <= 0 || window.iterations < 1)
    test_fail_now("performance window holds no decoded sector");
endfunction

// Sectors of exactly three iterations, for cycles per iteration
task automatic test_perf_fixed();
  perf_window_t window;
  real per_iteration;
  int sectors;
  sectors = sectors_or(PERF_SECTORS);
  perf_start(sectors);
  for (int s = 0; s < sectors; s++)
    perf_send(make_sector(
              "awgn_3", BRD_SECTOR_AWGN, EBN0_PERF, RESET_SETTING, WANT_DECODED_CONVERGED, 3));
  wait_done();
  window = perf_window();
  perf_check_window(window);
  per_iteration = real'(window.cycles) / real'(window.iterations);
  $display(
      "PERF %s cycles per iteration: %0.1f (%0d cycles, %0d iterations, %0d sectors, %s), limit %0.0f",
      test_name, per_iteration, window.cycles, window.iterations, window.sectors, window.name,
      CYCLES_PER_ITERATION_MAX);
  perf_report();
  if (per_iteration > CYCLES_PER_ITERATION_MAX)
    test_fail($sformatf(
              "%0.1f cycles per iteration, above %0.0f", per_iteration, CYCLES_PER_ITERATION_MAX));
  perf_finish();
endtask

// Sectors as the channel gives them, for the sustained throughput
task automatic test_perf_mixed();
  perf_window_t window;
  int sectors;
  sectors = sectors_or(PERF_SECTORS);
  perf_start(sectors);
  for (int s = 0; s < sectors; s++)
    perf_send(make_sector("awgn_any", BRD_SECTOR_AWGN, EBN0_PERF, RESET_SETTING, WANT_ANY));
  wait_done();
  window = perf_window();
  perf_check_window(window);
  $display(
      "PERF %s throughput: %0.3f Gb/s at %0.2f iterations a sector (%0d cycles, %0d sectors at %0.1f dB, %s)",
      test_name, throughput_gbps(window), real'(window.iterations) / real'(window.sectors),
      window.cycles, window.sectors, EBN0_PERF, window.name);
  perf_report();
  perf_finish();
endtask

// Sectors of exactly four and exactly two iterations in turn, which needs
// the third channel buffer to keep the decoder busy
task automatic test_perf_alternating();
  perf_window_t window;
  real gbps;
  int sectors;
  sectors = sectors_or(PERF_SECTORS);
  perf_start(sectors);
  for (int s = 0; s < sectors; s++) begin
    if (s % 2 == 0)
      perf_send(make_sector(
                "awgn_4", BRD_SECTOR_AWGN, EBN0_FOUR, RESET_SETTING, WANT_DECODED_CONVERGED, 4));
    else
      perf_send(make_sector(
                "awgn_2", BRD_SECTOR_AWGN, EBN0_TWO, RESET_SETTING, WANT_DECODED_CONVERGED, 2));
  end
  wait_done();
  window = perf_window();
  perf_check_window(window);
  gbps = throughput_gbps(window);
  $display(
      "PERF %s throughput: %0.3f Gb/s at %0.2f iterations a sector (%0d cycles, %0d sectors, %s), limit %0.1f",
      test_name, gbps, real'(window.iterations) / real'(window.sectors), window.cycles,
      window.sectors, window.name, THROUGHPUT_MIN_GBPS);
  perf_report();
  if (gbps < THROUGHPUT_MIN_GBPS)
    test_fail($sformatf("%0.3f Gb/s, below %0.1f", gbps, THROUGHPUT_MIN_GBPS));
  perf_finish();
endtask
