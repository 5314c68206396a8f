// Top-level testbench of brd_top against the C reference model
module brd_tb;
  import brd_pkg::*;
  import brd_tb_pkg::*;

  localparam int HALF_PERIOD = 5;
  localparam int RESET_CYCLES = 8;
  localparam int APB_WAIT_LIMIT = 16;
  localparam int MODEL_SLOT = 0;
  localparam int MISMATCH_SECTOR_LIMIT = 3;

  // Ports
  logic clk;
  logic rst_n;
  logic s_axis_tvalid;
  logic s_axis_tready;
  logic [IN_W-1:0] s_axis_tdata;
  logic s_axis_tlast;
  logic [TAG_W-1:0] s_axis_tuser;
  logic m_axis_tvalid;
  logic m_axis_tready;
  logic [OUT_W-1:0] m_axis_tdata;
  logic m_axis_tlast;
  logic m_axis_tuser;
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [11:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [3:0] apb_pstrb;
  logic [2:0] apb_pprot;
  logic [31:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;

  brd_top u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tlast(s_axis_tlast),
      .s_axis_tuser(s_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tuser(m_axis_tuser),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_pprot(apb_pprot),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr)
  );

  // Run options
  string test_name;
  string cfg_name;
  string code_path;
  int seed;
  int idle_pct;
  int stall_pct;
  int sector_override;
  bit options_ready = 1'b0;
  brd_tb_scoreboard scoreboard;
  brd_tb_rng test_rng;
  brd_tb_rng source_rng;
  brd_tb_rng sink_rng;
  int protocol_errors;
  int sector_count;
  int model_seed;

  // Clock
  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  longint cycle;
  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // The block leaves reset on the second rising edge after rst_n rises.
  // reset_stage[1] is high in every cycle in which the block is out of
  // reset, and active_next tells at an edge whether the coming cycle is.
  logic [1:0] reset_stage;
  logic active_next;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_stage <= 2'b00;
    else reset_stage <= {reset_stage[0], 1'b1};
  end
  assign active_next = rst_n && reset_stage[0];

  // Failure exit
  task automatic test_fail(input string reason);
    $display("TEST FAILED: %s (test %s cfg %s seed %0d cycle %0d)", reason, test_name, cfg_name,
             seed, cycle);
    $fatal(1, "TEST FAILED");
  endtask

  function automatic void protocol_error(input string message);
    protocol_errors++;
    if (protocol_errors <= 20) $display("PROTOCOL %s cycle %0d: %s", test_name, cycle, message);
  endfunction

  // Watchdog
  longint watchdog_limit;
  initial watchdog_limit = 100_000;
  always @(posedge clk) begin
    if (cycle > watchdog_limit) test_fail("watchdog");
  end

  // Detector model
  brd_tb_sector source_queue[$];
  brd_tb_sector source_sector;
  int source_beat;
  int beats_accepted;
  initial begin
    s_axis_tvalid = 1'b0;
    s_axis_tdata = '0;
    s_axis_tlast = 1'b0;
    s_axis_tuser = '0;
    source_sector = null;
    source_beat = 0;
    beats_accepted = 0;
    wait (options_ready);
    forever begin
      @(posedge clk);
      if (s_axis_tvalid && s_axis_tready && reset_stage[1]) begin
        beats_accepted++;
        source_beat++;
        if (source_beat == source_sector.beats_sent) source_sector = null;
      end
      if (!active_next) begin
        // Sectors in flight are dropped by a reset
        source_sector = null;
        s_axis_tvalid <= 1'b0;
      end else if (!s_axis_tvalid || s_axis_tready) begin
        if (source_sector == null && source_queue.size() != 0) begin
          source_sector = source_queue.pop_front();
          source_beat   = 0;
        end
        if (source_sector == null || source_rng.percent(idle_pct)) begin
          s_axis_tvalid <= 1'b0;
        end else begin
          s_axis_tvalid <= 1'b1;
          s_axis_tdata  <= source_sector.beats[source_beat];
          s_axis_tlast  <= source_beat == source_sector.tlast_beat;
          s_axis_tuser  <= source_beat == 0 ? source_sector.tag : TAG_W'(source_rng.next());
        end
      end
    end
  end

  // Output monitor. In SINK_HOLD_STATUS mode data beats are taken one at a
  // time and a status beat waits until sink_release_cycle, so a test can
  // place its acceptance on an exact cycle.
  typedef enum int {
    SINK_RANDOM,
    SINK_HOLD_STATUS,
    SINK_READY
  } sink_mode_t;
  sink_mode_t sink_mode = SINK_RANDOM;
  longint sink_release_cycle = -1;
  longint last_status_cycle = -1;
  logic held_valid;
  logic [OUT_W-1:0] held_data;
  logic held_last;
  logic held_user;
  initial begin
    m_axis_tready = 1'b0;
    held_valid = 1'b0;
    held_data = '0;
    held_last = 1'b0;
    held_user = 1'b0;
    wait (options_ready);
    forever begin
      @(posedge clk);
      if (!reset_stage[1]) begin
        if (s_axis_tready !== 1'b0) protocol_error("s_axis_tready not low in reset");
        if (m_axis_tvalid !== 1'b0) protocol_error("m_axis_tvalid not low in reset");
        if (apb_pready !== 1'b0) protocol_error("apb_pready not low in reset");
        held_valid = 1'b0;
      end else begin
        if ($isunknown(m_axis_tvalid) || $isunknown(s_axis_tready))
          protocol_error("unknown valid or ready");
        if (held_valid && !(m_axis_tvalid === 1'b1 && m_axis_tdata === held_data &&
                            m_axis_tlast === held_last && m_axis_tuser === held_user))
          protocol_error("output beat changed or withdrawn while stalled");
        if (m_axis_tvalid === 1'b1 && $isunknown({m_axis_tdata, m_axis_tlast, m_axis_tuser}))
          protocol_error("unknown bits in a valid output beat");
        if (m_axis_tvalid && m_axis_tready) begin
          if (m_axis_tlast === 1'b1) begin
            last_status_cycle = cycle;
            cover_status_beat(m_axis_tdata);
          end
          scoreboard.check_beat(m_axis_tdata, m_axis_tlast, m_axis_tuser, cycle);
          if (scoreboard.failed_sectors >= MISMATCH_SECTOR_LIMIT) test_fail("output mismatch");
        end
        held_valid = m_axis_tvalid && !m_axis_tready;
        held_data  = m_axis_tdata;
        held_last  = m_axis_tlast;
        held_user  = m_axis_tuser;
      end
      if (sink_mode == SINK_RANDOM) m_axis_tready <= !sink_rng.percent(stall_pct);
      else if (sink_mode == SINK_READY) m_axis_tready <= 1'b1;
      else
        m_axis_tready <= cycle == sink_release_cycle ||
            (m_axis_tvalid === 1'b1 && !m_axis_tready && m_axis_tlast !== 1'b1);
    end
  end

  // Attempt starts and stop decisions at the ports of brd_term, with the
  // cycle of each pulse
  longint start_cycles[$];
  longint stop_cycles[$];
  int start_count;
  int stop_count;
  initial begin
    start_count = 0;
    stop_count  = 0;
    forever begin
      @(posedge clk);
      if (reset_stage[1]) begin
        if (u_dut.u_term.term_sched_start === 1'b1) begin
          start_cycles.push_back(cycle);
          start_count++;
        end
        if (u_dut.u_term.term_sched_stop === 1'b1) begin
          stop_cycles.push_back(cycle);
          stop_count++;
        end
      end
    end
  end

  // Reset, asserted and released away from the clock edge. Everything in
  // flight is forgotten once rst_n is low. A sector given as first is queued
  // during the reset, so its first beat is offered in the first cycle out
  // of reset.
  task automatic apply_reset(input int cycles, input brd_tb_sector first = null);
    @(posedge clk);
    #2 rst_n = 1'b0;
    scoreboard.flush();
    scoreboard.clear_counts();
    source_queue.delete();
    start_cycles.delete();
    stop_cycles.delete();
    if (first != null) send(first);
    repeat (cycles) @(posedge clk);
    #2 rst_n = 1'b1;
    @(posedge clk);
    @(posedge clk);
  endtask

  // APB master. A transfer starts at the edge the task is called on, so
  // calling it right after apply_reset gives an access in the first cycle
  // out of reset.
  task automatic apb_access(input bit write, input logic [11:0] address, input logic [31:0] wdata,
                            input logic [3:0] strobe, output logic [31:0] rdata,
                            output logic error);
    int waits;
    apb_psel <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite <= write;
    apb_paddr <= address;
    apb_pwdata <= wdata;
    apb_pstrb <= write ? strobe : 4'h0;
    apb_pprot <= 3'b000;
    @(posedge clk);
    apb_penable <= 1'b1;
    @(posedge clk);
    waits = 0;
    while (apb_pready !== 1'b1) begin
      waits++;
      if (waits > APB_WAIT_LIMIT)
        test_fail($sformatf("APB access to 0x%03h never completed", address));
      @(posedge clk);
    end
    if (waits != 0)
      protocol_error($sformatf("APB access to 0x%03h took %0d wait states", address, waits));
    rdata = apb_prdata;
    error = apb_pslverr;
    if ($isunknown(error) || (!write && $isunknown(rdata)))
      protocol_error($sformatf("unknown APB response at 0x%03h", address));
    apb_psel <= 1'b0;
    apb_penable <= 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] address, input logic [31:0] wdata,
                           output logic error);
    logic [31:0] unused_rdata;
    @(posedge clk);
    apb_access(1'b1, address, wdata, 4'hF, unused_rdata, error);
  endtask

  task automatic apb_write_strobe(input logic [11:0] address, input logic [31:0] wdata,
                                  input logic [3:0] strobe, output logic error);
    logic [31:0] unused_rdata;
    @(posedge clk);
    apb_access(1'b1, address, wdata, strobe, unused_rdata, error);
  endtask

  task automatic apb_read(input logic [11:0] address, output logic [31:0] rdata,
                          output logic error);
    @(posedge clk);
    apb_access(1'b0, address, '0, 4'h0, rdata, error);
  endtask

  // Register checks
  task automatic expect_read(input logic [11:0] address, input logic [31:0] want,
                             input logic want_error, input string what);
    logic [31:0] rdata;
    logic error;
    apb_read(address, rdata, error);
    if (rdata !== want || error !== want_error)
      protocol_error($sformatf(
                     "%s: read 0x%03h expected 0x%08h pslverr %0d, seen 0x%08h pslverr %0d",
                     what,
                     address,
                     want,
                     want_error,
                     rdata,
                     error
                     ));
  endtask

  task automatic expect_write(input logic [11:0] address, input logic [31:0] wdata,
                              input logic want_error, input string what);
    logic error;
    apb_write(address, wdata, error);
    if (error !== want_error)
      protocol_error($sformatf(
                     "%s: write 0x%08h to 0x%03h expected pslverr %0d, seen %0d",
                     what,
                     wdata,
                     address,
                     want_error,
                     error
                     ));
  endtask

  task automatic program_setting(input setting_t setting);
    logic [31:0] ctrl;
    ctrl = '0;
    ctrl[CTRL_RETRY_EN_BIT] = setting.retry_enable != 0;
    expect_write(REG_OFFSET, setting.offset, 1'b0, "OFFSET");
    expect_write(REG_LIMIT, setting.limit, 1'b0, "LIMIT");
    expect_write(REG_RETRY_OFFSET, setting.retry_offset, 1'b0, "RETRY_OFFSET");
    expect_write(REG_RETRY_LIMIT, setting.retry_limit, 1'b0, "RETRY_LIMIT");
    expect_write(REG_CTRL, ctrl, 1'b0, "CTRL");
    expect_read(REG_OFFSET, setting.offset, 1'b0, "OFFSET");
    expect_read(REG_LIMIT, setting.limit, 1'b0, "LIMIT");
    expect_read(REG_RETRY_OFFSET, setting.retry_offset, 1'b0, "RETRY_OFFSET");
    expect_read(REG_RETRY_LIMIT, setting.retry_limit, 1'b0, "RETRY_LIMIT");
    expect_read(REG_CTRL, ctrl, 1'b0, "CTRL");
  endtask

  task automatic check_counters();
    expect_read(REG_SECTOR_COUNT, scoreboard.sectors_done, 1'b0, "SECTOR_COUNT");
    expect_read(REG_FAILURE_COUNT, scoreboard.failures_seen, 1'b0, "FAILURE_COUNT");
    expect_read(REG_LENGTH_ERROR_COUNT, scoreboard.length_errors_seen, 1'b0, "LENGTH_ERROR_COUNT");
  endtask

  // Sector generation. Seeds are drawn until the model gives the wanted
  // outcome, so a test keeps its purpose at every configuration.
  localparam int BUILD_TRIES = 40;

  function automatic brd_tb_sector make_sector(input string kind_name, input int kind,
                                               input real ebn0_db, input setting_t setting,
                                               input want_t want, input int iterations = -1);
    brd_tb_sector sector;
    bit fits;
    sector = new();
    sector.kind_name = kind_name;
    sector.kind = kind;
    sector.ebn0_db = ebn0_db;
    sector.setting = setting;
    sector.beats_sent = BEATS_IN;
    sector.tlast_beat = BEATS_IN - 1;
    for (int attempt = 0; attempt < BUILD_TRIES; attempt++) begin
      sector.seed = model_seed;
      model_seed++;
      sector.tag = TAG_W'(test_rng.next());
      if (model_build(sector, MODEL_SLOT) < 0) begin
        $display("TEST FAILED: model refused sector kind %s", kind_name);
        $fatal(1, "TEST FAILED");
      end
      if (model_decode(sector, MODEL_SLOT, test_rng) < 0) begin
        $display("TEST FAILED: model failed to decode sector kind %s", kind_name);
        $fatal(1, "TEST FAILED");
      end
      fits = outcome_fits(sector.status, want);
      if (iterations >= 0 && int'(sector.status.iterations) != iterations) fits = 1'b0;
      if (fits) return sector;
    end
    $display("TEST FAILED: no %s sector at %0.2f dB gave the wanted outcome in %0d seeds",
             kind_name, ebn0_db, BUILD_TRIES);
    $fatal(1, "TEST FAILED");
    return null;
  endfunction

  // Rebuilds a sector after its channel symbols were changed in the slot
  function automatic void redecode_sector(input brd_tb_sector sector);
    if (model_decode(sector, MODEL_SLOT, test_rng) < 0) begin
      $display("TEST FAILED: model failed to decode sector kind %s", sector.kind_name);
      $fatal(1, "TEST FAILED");
    end
  endfunction

  // Cycle budget of one sector: its share of the latency bound of the formal
  // proofs, plus its load and unload stretched by the input idles and output
  // stalls of the test and room for the gaps between test phases. A sector
  // holds brd_term for at most (L + R) * (I + S) + G + W + 3 cycles.
  localparam int ITERATION_DRAIN = ROUND_TRIP + LAT_CMD_TO_RAM + 2;
  localparam int ITERATION_BOUND = NB_ROWS * (GROUPS * (NB_COLS + 1) + 1 + ITERATION_DRAIN) - 1;
  localparam int SETTLE_BOUND = 12;
  localparam int TAKE_TO_STAGING = BEATS_OUT + 1;
  localparam int OFFER_TO_TAKE = BEATS_OUT + 8;
  localparam int SECTOR_GAP = 2000;

  function automatic longint sector_budget(input brd_tb_sector sector);
    longint iterations;
    longint decode;
    longint load;
    longint unload;
    iterations = sector.setting.limit;
    if (sector.setting.retry_enable != 0) iterations += sector.setting.retry_limit;
    decode = iterations * (ITERATION_BOUND + SETTLE_BOUND) + TAKE_TO_STAGING + OFFER_TO_TAKE + 3;
    load = BEATS_IN * 100 / (100 - idle_pct);
    unload = (BEATS_OUT + 1) * 100 / (100 - stall_pct);
    return load + decode + unload + SECTOR_GAP;
  endfunction

  // Queues a sector for the detector and the scoreboard
  task automatic send(input brd_tb_sector sector);
    sector.index = sector_count;
    sector_count++;
    watchdog_limit += sector_budget(sector);
    scoreboard.push(sector);
    source_queue.push_back(sector);
  endtask

  // Waits until every queued sector has been reported
  task automatic wait_done();
    while (!scoreboard.empty() || source_queue.size() != 0) @(posedge clk);
    repeat (20) @(posedge clk);
  endtask

  task automatic finish_test();
    wait_done();
    check_counters();
    if (scoreboard.error_count != 0)
      test_fail(
          $sformatf(
          "%0d output mismatches in %0d sectors", scoreboard.error_count, scoreboard.failed_sectors
          ));
    if (protocol_errors != 0) test_fail($sformatf("%0d protocol errors", protocol_errors));
    $display("%0d sectors, %0d iterations, %0d cycles", scoreboard.sectors_done,
             scoreboard.iterations_seen, cycle);
    $display("TEST PASSED");
    $finish;
  endtask

  // Test start: stream options, then a reset that ends with the block
  // active in the next cycle
  task automatic start_run(input int idle_default, input int stall_default);
    if (idle_pct < 0) idle_pct = idle_default;
    if (stall_pct < 0) stall_pct = stall_default;
    if (idle_pct > 90) idle_pct = 90;
    if (stall_pct > 90) stall_pct = 90;
    $display("idle %0d%% stall %0d%%", idle_pct, stall_pct);
    options_ready = 1'b1;
    apply_reset(RESET_CYCLES);
  endtask

  // Number of sectors of a test, from +SECTORS= when given
  function automatic int sectors_or(input int default_sectors);
    return sector_override > 0 ? sector_override : default_sectors;
  endfunction

  `include "brd_tb_cover.svh"
  `include "brd_tb_tests.svh"
  `include "brd_tb_cases.svh"
  `include "brd_tb_perf.svh"

  // Main sequence
  initial begin
    int model_rc;
    rst_n = 1'b1;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    apb_pprot = '0;
    protocol_errors = 0;
    sector_count = 0;
    #1 rst_n = 1'b0;

    if (!$value$plusargs("TEST=%s", test_name) && !$value$plusargs("test=%s", test_name))
      test_name = "converge";
    if (!$value$plusargs("CFG=%s", cfg_name)) cfg_name = $sformatf("z%0d_p%0d", Z, P);
    if (!$value$plusargs("CODE_FILE=%s", code_path)) code_path = "";
    if (!$value$plusargs("SEED=%d", seed) && !$value$plusargs("seed=%d", seed))
      seed = int'($urandom);
    if (!$value$plusargs("IDLE_PCT=%d", idle_pct)) idle_pct = -1;
    if (!$value$plusargs("STALL_PCT=%d", stall_pct)) stall_pct = -1;
    if (!$value$plusargs("SECTORS=%d", sector_override)) sector_override = 0;

    test_rng   = new(longint'(seed) * 3 + 1);
    source_rng = new(longint'(seed) * 3 + 2);
    sink_rng   = new(longint'(seed) * 3 + 3);
    model_seed = seed * 1000;
    scoreboard = new($sformatf("cfg %s test %s seed %0d", cfg_name, test_name, seed));

    model_rc   = brd_model_init(model_code_path(code_path), Z, P, NB_COLS, N_M, W_M);
    if (model_rc != 0)
      test_fail($sformatf("model init failed (%0d) with %s", model_rc, model_code_path(code_path)));
    check_model_code();

    $display("test %s cfg %s seed %0d Z %0d P %0d NB_COLS %0d N_M %0d W_M %0d", test_name,
             cfg_name, seed, Z, P, NB_COLS, N_M, W_M);
    run_test();
  end

  // The model's code table must be the one the design was built with
  task automatic check_model_code();
    int rows;
    rows = Z < 16 ? Z : 16;
    if (brd_model_beats_in() != BEATS_IN || brd_model_beats_out() != BEATS_OUT + 1)
      test_fail("model sector size differs from the package");
    for (int layer = 0; layer < NB_ROWS; layer++) begin
      for (int column = 0; column < NB_COLS; column++) begin
        for (int row = 0; row < rows; row++) begin
          if (brd_model_edge_coef(
                  layer, column, row
              ) != int'(edge_coef(
                  layer_t'(layer), col_t'(column), row_t'(row)
              )))
            test_fail(
                $sformatf(
                "model coefficient differs at layer %0d column %0d row %0d", layer, column, row));
        end
      end
    end
  endtask

endmodule
