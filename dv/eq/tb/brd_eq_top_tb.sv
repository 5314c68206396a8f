// Top-level testbench of brd_eq_top against the equalizer's C reference model
module brd_eq_top_tb;
  import brd_eq_pkg::*;
  import brd_eq_tb_cfg_pkg::*;
  import brd_eq_tb_pkg::*;

  localparam int HALF_PERIOD = 5;
  localparam int RESET_CYCLES = 6;
  localparam int APB_WAIT_LIMIT = 16;
  localparam int PROTOCOL_REPORT_LIMIT = 30;
  localparam int READS_AHEAD = 4;
  localparam longint GAP_LIMIT = 4000;
  localparam bit SHIPPED = CFG_ADC_W == 7 && CFG_OUT_W == 8 && CFG_N_TAPS == 10 &&
      CFG_INTERP_TAPS == 6 && CFG_N_BITS == 36480;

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
  logic [OUT_DATA_W-1:0] m_axis_tdata;
  logic m_axis_tlast;
  logic [TAG_W-1:0] m_axis_tuser;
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

  brd_eq_top #(
      .ADC_W(CFG_ADC_W),
      .OUT_W(CFG_OUT_W),
      .N_TAPS(CFG_N_TAPS),
      .INTERP_TAPS(CFG_INTERP_TAPS),
      .N_BITS(CFG_N_BITS)
  ) u_dut (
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
  int seed;
  int idle_pct;
  int stall_pct;
  int read_override;
  int mismatch_limit;
  real pw50;
  real snr_db;
  real jitter_share;
  int model_seed;
  bit options_ready = 1'b0;
  brd_eq_tb_rng test_rng;
  brd_eq_tb_rng source_rng;
  brd_eq_tb_rng sink_rng;
  int mismatches;
  int protocol_errors;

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

  // Failure reports
  function automatic void test_fail(input string reason);
    $display("TEST FAILED: %s (test %s seed %0d cycle %0d)", reason, test_name, seed, cycle);
    $fatal(1, "TEST FAILED");
  endfunction

  function automatic void protocol_error(input string message);
    protocol_errors++;
    if (protocol_errors <= PROTOCOL_REPORT_LIMIT) $display("PROTOCOL %s cycle %0d: %s", test_name, cycle, message);
  endfunction

  function automatic void mismatch(input string message);
    mismatches++;
    if (mismatches <= 30) $display("MISMATCH %s cycle %0d: %s", test_name, cycle, message);
  endfunction

  // Model slots, each owned by a planned read or a sector until counted
  bit slot_busy[BRD_EQ_SLOTS];

  function automatic int free_slots();
    int count;
    count = 0;
    foreach (slot_busy[i]) if (!slot_busy[i]) count++;
    return count;
  endfunction

  function automatic int take_slot();
    foreach (slot_busy[i]) begin
      if (!slot_busy[i]) begin
        slot_busy[i] = 1'b1;
        return i;
      end
    end
    test_fail("no free model slot");
    return -1;
  endfunction

  // Planned reads by index, the ones waiting for the driver, and the reads
  // of the block (sectors)
  brd_eq_tb_read reads[$];
  int source_queue[$];
  brd_eq_tb_sector sectors[$];
  int started[$];

  // Input driver. drive_index and drive_beat name the offered beat and move
  // with the port, so the monitor reads them at the same edge as tvalid.
  int drive_index;
  int drive_beat;
  int source_current;
  int source_beat;
  initial begin
    brd_eq_tb_read read;
    s_axis_tvalid = 1'b0;
    s_axis_tdata = '0;
    s_axis_tlast = 1'b0;
    s_axis_tuser = '0;
    drive_index = -1;
    drive_beat = 0;
    source_current = -1;
    source_beat = 0;
    wait (options_ready);
    forever begin
      @(posedge clk);
      if (s_axis_tvalid && s_axis_tready && reset_stage[1]) begin
        source_beat++;
        if (source_beat == reads[source_current].beats) source_current = -1;
      end
      if (!active_next) begin
        source_current = -1;
        s_axis_tvalid <= 1'b0;
      end else if (!s_axis_tvalid || s_axis_tready) begin
        if (source_current < 0 && source_queue.size() != 0) begin
          source_current = source_queue.pop_front();
          source_beat = 0;
        end
        read = source_current < 0 ? null : reads[source_current];
        if (read == null || (read.hold_beat == source_beat && !read.released) ||
            source_rng.percent(idle_pct)) begin
          s_axis_tvalid <= 1'b0;
          s_axis_tdata  <= IN_W'({source_rng.next(), source_rng.next()});
          s_axis_tlast  <= source_rng.percent(50);
          s_axis_tuser  <= TAG_W'(source_rng.next());
        end else begin
          s_axis_tvalid <= 1'b1;
          s_axis_tdata  <= read.data[source_beat];
          s_axis_tlast  <= read.tlast && source_beat == read.beats - 1;
          s_axis_tuser  <= source_beat == 0 ? read.tag : TAG_W'(source_rng.next());
          drive_index   <= source_current;
          drive_beat    <= source_beat;
        end
      end
    end
  end

  // Output sink. In SINK_MANUAL a test drives tready itself, between edges.
  typedef enum int {
    SINK_RANDOM,
    SINK_READY,
    SINK_HOLD,
    SINK_PULSE,
    SINK_MANUAL
  } sink_mode_t;
  sink_mode_t sink_mode = SINK_RANDOM;
  initial begin
    m_axis_tready = 1'b0;
    wait (options_ready);
    forever begin
      @(posedge clk);
      case (sink_mode)
        SINK_READY: m_axis_tready <= 1'b1;
        SINK_HOLD: m_axis_tready <= 1'b0;
        SINK_PULSE: begin
          m_axis_tready <= 1'b1;
          sink_mode = SINK_HOLD;
        end
        SINK_MANUAL: ;
        default: m_axis_tready <= !sink_rng.percent(stall_pct);
      endcase
    end
  end

  // Scoreboard state, as values in the current cycle
  int in_sector;
  int in_beat;
  bit read_open;
  int out_beat;
  longint beats_in;
  longint beats_out;
  int sectors_done;
  int sectors_dropped;
  int count_slot;
  bit count_length;
  longint input_idle_cycles;
  longint output_held_cycles;
  longint ready_low_cycles;
  longint valid_low_cycles;
  bit measure_latency;
  bit output_held_seen;
  bit quiet;
  longint latency_worst;
  longint latency_beats;
  longint latency_over;
  longint perf_offered;
  longint perf_ready;
  longint perf_span;
  longint perf_valid;
  longint apb_cycle;

  // Events of the cycle, for tests and cover points
  longint load_cycle;
  longint clear_cycle;
  longint first_beat_cycle;
  longint count_cycle;
  bit load_pending_seen;

  // APB access under way, as predicted at its setup cycle
  bit apb_setup_seen;
  bit apb_repredict;
  logic [31:0] apb_want_rdata;
  bit apb_want_error;

  // Held output beat
  bit out_held;
  logic [OUT_DATA_W-1:0] out_held_data;
  logic out_held_last;
  logic [TAG_W-1:0] out_held_user;

  // Watchdog
  longint watchdog_limit;
  longint gap_cycles;
  bit watchdog_paused;

  function automatic void clear_tracking();
    in_sector = -1;
    in_beat = 0;
    read_open = 1'b0;
    out_beat = 0;
    beats_in = 0;
    beats_out = 0;
    count_slot = -1;
    count_length = 1'b0;
    apb_setup_seen = 1'b0;
    out_held = 1'b0;
    output_held_seen = 1'b0;
    started.delete();
  endfunction

  // Model register read, without a port access
  function automatic logic [31:0] model_register(input logic [11:0] address);
    int data;
    void'(brd_eq_dpi_read(int'(address), data));
    return data;
  endfunction

  `include "brd_eq_tb_cover.svh"

  // Opens a read of the block at an accepted first beat. The registers are
  // those of this cycle before its write, as the model is called in the
  // order its header gives.
  function automatic void open_sector(input int read_index, input int first_beat,
                                      input logic [TAG_W-1:0] tag);
    brd_eq_tb_read read;
    brd_eq_tb_sector sector;
    int limit;
    int remaining;
    int samples[8];
    logic [31:0] zps;
    logic [31:0] mode;
    logic [31:0] sync_ctrl;
    int count;
    bit load_taken;

    read = reads[read_index];
    sector = new();
    sector.index = sectors.size();
    sector.read_index = read_index;
    sector.first_beat = first_beat;
    sector.tag = tag;
    sector.first_cycle = cycle;
    limit = int'(model_register(REG_READ_BEATS_MAX) & 32'hFFFF);
    remaining = read.beats - first_beat;
    if (read.tlast && remaining <= limit) begin
      sector.beats = remaining;
      sector.tlast_at_limit = remaining == limit;
    end else if (remaining >= limit) begin
      sector.beats = limit;
      sector.length_error = 1'b1;
    end else begin
      test_fail($sformatf("%s has no tlast and ends before READ_BEATS_MAX %0d", read.describe(),
                          limit));
    end

    // Mode boundaries and mark of the read, for cover points
    zps = model_register(REG_ZPS);
    mode = model_register(REG_MODE);
    sync_ctrl = model_register(REG_SYNC_CTRL);
    sector.sync_end_beat = int'(zps[23:16]) + 2 * (1 << zps[10:8]) + int'(zps[4:0]) / 2 +
        int'(mode[9:0]) + int'(mode[25:16]);
    sector.sm_len = int'(sync_ctrl[5:0]);
    sector.sync_pattern = model_register(REG_SYNC_PATTERN);

    // A read cut at READ_BEATS_MAX goes on in a slot of its own
    if (first_beat == 0) begin
      sector.slot = read.slot;
    end else begin
      sector.slot = take_slot();
      for (int b = 0; b < sector.beats; b++) begin
        for (int i = 0; i < SAMPLES_PER_BEAT; i++)
          samples[i] = sign_extend(32'(read.data[first_beat+b][CFG_ADC_W*i+:CFG_ADC_W]),
                                   CFG_ADC_W);
        void'(brd_eq_dpi_set_adc_beat(sector.slot, b, samples));
      end
    end

    load_taken = (model_register(REG_STATUS) & 32'h1) != 0;
    if (brd_eq_dpi_start(sector.slot, int'(tag)) < 0)
      test_fail($sformatf("model refused the start of %s", sector.describe()));
    count = brd_eq_dpi_run(sector.slot, sector.beats, int'(sector.length_error));
    sector.fetch_expected();
    if (count != sector.out_beats)
      test_fail($sformatf("model run gave %0d beats, its outcome %0d", count, sector.out_beats));
    sector.in_cycles = new[sector.beats];
    sectors.push_back(sector);
    started.push_back(sector.index);
    if (read.first_cycle < 0) read.first_cycle = cycle;
    first_beat_cycle = cycle;
    if (!quiet)
      $display("cycle %0d: %s %s, %0d output beats, %0d formed beats, mark beat %0d%s", cycle,
               sector.describe(), sector.kind().name(), sector.out_beats,
               sector.outcome[BRD_EQ_OUT_FORMED], sector.outcome[BRD_EQ_OUT_MARK_BEAT],
               load_taken ? ", takes a load" : "");
    cover_sector(sector);
    if (load_taken) begin
      cover_load(LOAD_EVENT_TAKEN);
      if (sector.outcome[BRD_EQ_OUT_FORMED] == 0) cover_load(LOAD_EVENT_PASSED_ON);
    end
  endfunction

  // Latency of every data beat of a finished sector, from the acceptance of
  // the input beat that completes the last interpolated beat it takes
  // samples from. The limit holds only while the output has never been
  // held since reset. Two kinds of beat are exempt, because their tlast
  // waits for the end of the read: the last beat of a short read, and with
  // the mark at offset 7 every beat but the N_BITS/8-th.
  function automatic void measure_sector_latency(input brd_eq_tb_sector sector);
    int beat;
    int formed;
    longint latency;
    if (output_held_seen || !sector.found()) return;
    for (int b = 0; b < sector.out_beats && 8 * b < sector.data_samples(); b++) begin
      if (b == sector.out_beats - 1 && sector.outcome[BRD_EQ_OUT_SHORT] != 0) continue;
      if (sector.k_end() % 8 == 7 && b != SECTOR_BEATS - 1) continue;
      beat = sector.last_data_beat(b);
      formed = sector.beat_input_beat(beat);
      if (formed < 0 || formed >= sector.beats) begin
        test_fail($sformatf("%s beat %0d takes interpolated beat %0d, completed by input beat %0d of %0d",
                            sector.describe(), b, beat, formed, sector.beats));
      end
      latency = sector.out_cycles[b] - sector.in_cycles[formed];
      latency_beats++;
      if (latency > latency_worst) latency_worst = latency;
      if (latency <= 64) continue;
      latency_over++;
      if (latency_over <= 20)
        $display("LATENCY %s beat %0d of %0d: out in cycle %0d, %0d cycles after input beat %0d in cycle %0d, which completes interpolated beat %0d, limit 64",
                 sector.describe(), b, sector.out_beats, sector.out_cycles[b], latency, formed,
                 sector.in_cycles[formed], beat);
    end
  endfunction

  // Monitor: every port event of the cycle that the edge ends, with the
  // model called in the order of its header: APB read, latch, start, APB
  // write, count
  initial begin
    brd_eq_tb_sector sector;
    brd_eq_tb_read read;
    bit in_fire;
    bit out_fire;
    bit first_fire;
    int finished_slot;
    bit closed_length;
    int error;
    int data;

    mismatches = 0;
    protocol_errors = 0;
    sectors_done = 0;
    sectors_dropped = 0;
    input_idle_cycles = 0;
    output_held_cycles = 0;
    ready_low_cycles = 0;
    valid_low_cycles = 0;
    measure_latency = 1'b0;
    latency_worst = 0;
    latency_beats = 0;
    latency_over = 0;
    perf_offered = 0;
    perf_ready = 0;
    perf_span = 0;
    perf_valid = 0;
    apb_cycle = -1;
    load_cycle = -1;
    clear_cycle = -1;
    first_beat_cycle = -1;
    count_cycle = -1;
    gap_cycles = 0;
    watchdog_paused = 1'b0;
    apb_repredict = 1'b0;
    clear_tracking();
    wait (options_ready);
    forever begin
      @(posedge clk);
      if (cycle > watchdog_limit) test_fail("watchdog: the run took longer than its budget");

      // Reset
      if (reset_stage[1] !== 1'b1) begin
        if (s_axis_tready !== 1'b0) protocol_error("s_axis_tready not low in reset");
        if (m_axis_tvalid !== 1'b0) protocol_error("m_axis_tvalid not low in reset");
        if (apb_pready !== 1'b0) protocol_error("apb_pready not low in reset");
        if (apb_psel === 1'b1) apb_repredict = 1'b1;
        gap_cycles = 0;
        continue;
      end

      if ($isunknown({s_axis_tready, m_axis_tvalid, apb_pready}))
        protocol_error("unknown ready or valid");
      in_fire = s_axis_tvalid === 1'b1 && s_axis_tready === 1'b1;
      out_fire = m_axis_tvalid === 1'b1 && m_axis_tready === 1'b1;
      first_fire = 1'b0;
      finished_slot = -1;
      closed_length = 1'b0;

      // APB setup phase, or an access phase that waited through a reset
      if (apb_psel === 1'b1 && (apb_penable !== 1'b1 || apb_repredict)) begin
        if (apb_penable === 1'b1 && !apb_setup_seen && !apb_repredict)
          protocol_error("APB access phase without a setup phase");
        apb_want_rdata = '0;
        apb_want_error = 1'b0;
        if (apb_pwrite !== 1'b1) begin
          brd_eq_dpi_read_open(int'(read_open));
          error = brd_eq_dpi_read(int'(apb_paddr), data);
          apb_want_rdata = data;
          apb_want_error = error != 0;
        end
        apb_setup_seen = 1'b1;
        apb_repredict = 1'b0;
      end

      // Throughput: input cycles offered and taken, and sector cycles from
      // the first output beat to the last with tvalid high
      if (s_axis_tvalid === 1'b1) perf_offered++;
      if (in_fire) perf_ready++;
      if (started.size() != 0 && (out_beat > 0 || out_fire)) begin
        perf_span++;
        if (m_axis_tvalid === 1'b1) perf_valid++;
      end

      // Accepted output beat
      if (out_held && !(m_axis_tvalid === 1'b1 && m_axis_tdata === out_held_data &&
                        m_axis_tlast === out_held_last && m_axis_tuser === out_held_user))
        protocol_error("output beat changed or withdrawn while held");
      if (m_axis_tvalid === 1'b1 && $isunknown({m_axis_tdata, m_axis_tlast, m_axis_tuser}))
        protocol_error("unknown bits in a valid output beat");
      out_held = m_axis_tvalid === 1'b1 && m_axis_tready !== 1'b1;
      out_held_data = m_axis_tdata;
      out_held_last = m_axis_tlast;
      out_held_user = m_axis_tuser;
      if (out_fire) begin
        beats_out++;
        if (started.size() == 0) begin
          mismatch($sformatf("output beat 0x%0h with no read to answer", m_axis_tdata));
        end else begin
          sector = sectors[started[0]];
          if (m_axis_tdata !== sector.expected[out_beat])
            mismatch($sformatf("%s beat %0d: tdata 0x%0h, expected 0x%0h", sector.describe(),
                               out_beat, m_axis_tdata, sector.expected[out_beat]));
          if (m_axis_tlast !== sector.expected_last[out_beat])
            mismatch($sformatf("%s beat %0d: tlast %b, expected %0d", sector.describe(), out_beat,
                               m_axis_tlast, sector.expected_last[out_beat]));
          if (m_axis_tuser !== sector.expected_tag[out_beat] || m_axis_tuser !== sector.tag)
            mismatch($sformatf("%s beat %0d: tuser 0x%04h, expected 0x%04h", sector.describe(),
                               out_beat, m_axis_tuser, sector.tag));
          sector.out_cycles[out_beat] = cycle;
          out_beat++;
          if (out_beat == sector.out_beats) begin
            brd_eq_dpi_latch(sector.slot);
            sector.last_out_cycle = cycle;
            if (measure_latency) measure_sector_latency(sector);
            finished_slot = sector.slot;
            sector.release_data();
            void'(started.pop_front());
            sectors_done++;
            out_beat = 0;
          end
        end
        if (mismatches >= mismatch_limit) test_fail("output mismatches");
      end

      // Accepted input beat
      if (in_fire) begin
        beats_in++;
        if (drive_index < 0) begin
          protocol_error("input beat accepted while none was offered");
        end else begin
          read = reads[drive_index];
          if (in_sector < 0) begin
            open_sector(drive_index, drive_beat, s_axis_tuser);
            in_sector = sectors.size() - 1;
            in_beat = 0;
            first_fire = 1'b1;
          end
          sector = sectors[in_sector];
          if (drive_index != sector.read_index || drive_beat != sector.first_beat + in_beat)
            protocol_error($sformatf("input tracking at %s beat %0d, driver at read %0d beat %0d",
                                     sector.describe(), in_beat, drive_index, drive_beat));
          sector.in_cycles[in_beat] = cycle;
          in_beat++;
          read_open = 1'b1;
          if (in_beat == sector.beats) begin
            sector.last_in_cycle = cycle;
            closed_length = sector.length_error;
            if (drive_beat == read.beats - 1) read.last_in_cycle = cycle;
            in_sector = -1;
            in_beat = 0;
            read_open = 1'b0;
          end
        end
      end

      // APB access phase
      if (apb_psel === 1'b1 && apb_penable === 1'b1 && apb_pready === 1'b1) begin
        if (apb_pwrite === 1'b1) begin
          error = brd_eq_dpi_write(int'(apb_paddr), int'(apb_pwdata), int'(apb_pstrb));
          apb_want_error = error != 0;
          if (!apb_want_error && apb_paddr == REG_CTRL) begin
            if ((apb_pwdata[CTRL_COEF_LOAD_BIT] && apb_pstrb[0]) === 1'b1) begin
              if (load_pending_seen) cover_load(LOAD_EVENT_WHILE_PENDING);
              else if (started.size() != 0 || in_sector >= 0) cover_load(LOAD_EVENT_MID_TRAFFIC);
              if (first_fire) cover_load(LOAD_EVENT_IN_FIRST_BEAT_CYCLE);
              if (apb_pwdata[CTRL_CLEAR_BIT]) cover_load(LOAD_EVENT_WITH_CLEAR);
              load_cycle = cycle;
            end
            if ((apb_pwdata[CTRL_CLEAR_BIT] && apb_pstrb[0]) === 1'b1) begin
              cover_clear(count_slot >= 0);
              clear_cycle = cycle;
            end
          end
        end
        if (apb_pslverr !== apb_want_error)
          protocol_error($sformatf("%s of 0x%03h data 0x%08h strobes %b: pslverr %b, expected %0d",
                                   apb_pwrite ? "write" : "read", apb_paddr, apb_pwdata,
                                   apb_pstrb, apb_pslverr, apb_want_error));
        if (apb_pwrite !== 1'b1 && apb_prdata !== apb_want_rdata)
          protocol_error($sformatf("read of 0x%03h: 0x%08h, expected 0x%08h", apb_paddr,
                                   apb_prdata, apb_want_rdata));
        cover_access(apb_pwrite, apb_paddr, apb_pstrb, apb_want_error);
        apb_setup_seen = 1'b0;
        apb_cycle = cycle;
      end

      // Count of the sector that finished in the cycle before
      if (count_slot >= 0) begin
        brd_eq_dpi_count(count_slot);
        slot_busy[count_slot] = 1'b0;
        count_cycle = cycle;
      end
      count_slot = finished_slot;
      if (count_length) brd_eq_dpi_count_length();
      count_length = closed_length;
      load_pending_seen = (model_register(REG_STATUS) & 32'h1) != 0;

      // No port moves while work is outstanding
      if (in_fire || out_fire || watchdog_paused ||
          (started.size() == 0 && s_axis_tvalid !== 1'b1))
        gap_cycles = 0;
      else gap_cycles++;
      if (gap_cycles > GAP_LIMIT)
        test_fail($sformatf("watchdog: no beat moved for %0d cycles", gap_cycles));
      if (s_axis_tvalid !== 1'b1 && (source_current >= 0 || source_queue.size() != 0))
        input_idle_cycles++;
      if (m_axis_tvalid === 1'b1 && m_axis_tready !== 1'b1) begin
        output_held_cycles++;
        output_held_seen = 1'b1;
      end
      cover_cycle();
    end
  end

  // APB master. A transfer starts at the edge the task is called on, and an
  // access that meets a reset waits for its end.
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
    apb_pprot <= 3'(test_rng.next());
    @(posedge clk);
    apb_penable <= 1'b1;
    @(posedge clk);
    waits = 0;
    while (apb_pready !== 1'b1) begin
      if (reset_stage[1] === 1'b1) waits++;
      if (waits > APB_WAIT_LIMIT)
        test_fail($sformatf("APB access to 0x%03h never completed", address));
      @(posedge clk);
    end
    rdata = apb_prdata;
    error = apb_pslverr;
    apb_psel <= 1'b0;
    apb_penable <= 1'b0;
    apb_pwdata <= 32'(test_rng.next());
  endtask

  task automatic apb_write(input logic [11:0] address, input logic [31:0] wdata,
                           input logic [3:0] strobe = 4'hF);
    logic [31:0] unused_rdata;
    logic unused_error;
    @(posedge clk);
    apb_access(1'b1, address, wdata, strobe, unused_rdata, unused_error);
  endtask

  task automatic apb_read(input logic [11:0] address, output logic [31:0] rdata);
    logic unused_error;
    @(posedge clk);
    apb_access(1'b0, address, '0, 4'h0, rdata, unused_error);
  endtask

  task automatic wait_not_pending();
    logic [31:0] status;
    do apb_read(REG_STATUS, status); while (status[0] === 1'b1);
  endtask

  // Writes the shadow coefficients and loads them into the next read
  task automatic load_coefficients(input int coef[]);
    for (int i = 0; i < CFG_N_TAPS; i++) apb_write(coef_address(i), 32'(coef[i]) & 32'h3FF);
    apb_write(REG_CTRL, CTRL_COEF_LOAD);
  endtask

  function automatic void mmse_coefficients(output int coef[]);
    int taps[BRD_EQ_TAPS_MAX];
    if (brd_eq_dpi_mmse(pw50, snr_db, jitter_share, taps) != 0)
      test_fail("model gave no MMSE coefficients");
    coef = new[CFG_N_TAPS];
    foreach (coef[i]) coef[i] = taps[i];
  endfunction

  // Read-back registers, each checked against the model at its setup cycle
  task automatic check_readback();
    logic [31:0] value;
    apb_read(REG_FINAL_T, value);
    apb_read(REG_ZPS_PHASE, value);
    for (int i = 0; i < CFG_N_TAPS; i++) apb_read(coef_live_address(i), value);
    apb_read(REG_READ_COUNT, value);
    apb_read(REG_SYNC_MISS_COUNT, value);
    apb_read(REG_SHORT_READ_COUNT, value);
    apb_read(REG_LENGTH_ERROR_COUNT, value);
    apb_read(REG_STATUS, value);
  endtask

  // Reads
  function automatic channel_t default_channel();
    channel_t channel;
    channel.period = 1.0;
    channel.pw50 = pw50;
    channel.snr_db = snr_db;
    channel.jitter_share = jitter_share;
    channel.gate = -1;
    channel.data_bits = CFG_N_BITS;
    channel.tail = TAIL_BITS;
    channel.truncate = 0;
    channel.mark = 1;
    return channel;
  endfunction

  // Plans a read from the channel. The driver ends it with tlast unless
  // told otherwise.
  task automatic make_read(input string kind_name, input channel_t channel,
                           output brd_eq_tb_read read, input bit tlast = 1'b1,
                           input int channel_seed = -1);
    while (free_slots() < 3) @(posedge clk);
    read = new();
    read.kind_name = kind_name;
    if (channel_seed >= 0) read.seed = channel_seed;
    else read.seed = model_seed++;
    read.channel = channel;
    read.slot = take_slot();
    read.tag = TAG_W'(test_rng.next());
    read.tlast = tlast;
    read.beats = brd_eq_dpi_channel(read.slot, read.seed, channel.period, channel.pw50,
                                    channel.snr_db, channel.jitter_share, channel.gate,
                                    channel.data_bits, channel.tail, channel.truncate,
                                    channel.mark);
    if (read.beats < 1) test_fail($sformatf("model channel gave %0d beats", read.beats));
    read.fill_beats();
  endtask

  // Cycle budget of a read, stretched by idles and stalls, with a factor of
  // two and room for the pipeline
  function automatic longint read_budget(input brd_eq_tb_read read);
    real cycles;
    cycles = real'(read.beats) * 1.1 * 100.0 / real'(100 - idle_pct);
    cycles = cycles * 100.0 / real'(100 - stall_pct);
    return longint'(2.0 * cycles) + 3000;
  endfunction

  task automatic send(input brd_eq_tb_read read);
    while (source_queue.size() >= READS_AHEAD) @(posedge clk);
    read.index = reads.size();
    reads.push_back(read);
    watchdog_limit += read_budget(read);
    source_queue.push_back(read.index);
  endtask

  task automatic send_channel(input string kind_name, input channel_t channel,
                              input bit tlast = 1'b1);
    brd_eq_tb_read read;
    make_read(kind_name, channel, read, tlast);
    send(read);
  endtask

  // Releases a held beat so that it is offered in the cycle after the next
  // edge; called just after an edge
  task automatic release_hold(input brd_eq_tb_read read);
    #1 read.released = 1'b1;
  endtask

  function automatic bit all_done();
    return source_queue.size() == 0 && source_current < 0 && started.size() == 0 &&
        in_sector < 0 && count_slot < 0 && !count_length;
  endfunction

  // Waits for every read to come back, reading the read-back registers
  // after each sector
  task automatic wait_done(input bit readback = 1'b1);
    int done_before;
    done_before = sectors_done;
    while (!all_done()) begin
      @(posedge clk);
      if (readback && sectors_done != done_before) begin
        done_before = sectors_done;
        check_readback();
      end
    end
    repeat (4) @(posedge clk);
    if (readback) check_readback();
  endtask

  task automatic wait_started(input brd_eq_tb_read read, input int beat = 0);
    while (!(read.first_cycle >= 0 && (in_sector < 0 || sectors[in_sector].read_index != read.index ||
                                       sectors[in_sector].first_beat + in_beat >= beat)))
      @(posedge clk);
  endtask

  task automatic wait_input_done(input brd_eq_tb_read read);
    while (read.last_in_cycle < 0) @(posedge clk);
  endtask

  // Reset, asserted and released away from the clock edge. Every read in
  // flight or waiting is dropped with the model's state. A read given as
  // first is queued during the reset, so its first beat is offered in the
  // first cycle out of reset, and the task returns at the edge that starts
  // that cycle.
  task automatic apply_reset(input int cycles, input brd_eq_tb_read first = null);
    @(posedge clk);
    #2 rst_n = 1'b0;
    sectors_dropped += started.size();
    source_queue.delete();
    foreach (slot_busy[i]) slot_busy[i] = 1'b0;
    clear_tracking();
    brd_eq_dpi_reset();
    if (first != null) begin
      first.slot = take_slot();
      first.beats = brd_eq_dpi_channel(first.slot, first.seed, first.channel.period,
                                       first.channel.pw50, first.channel.snr_db,
                                       first.channel.jitter_share, first.channel.gate,
                                       first.channel.data_bits, first.channel.tail,
                                       first.channel.truncate, first.channel.mark);
      first.fill_beats();
      send(first);
    end
    repeat (cycles) @(posedge clk);
    #2 rst_n = 1'b1;
    @(posedge clk);
    @(posedge clk);
  endtask

  task automatic start_run(input int idle_default, input int stall_default);
    if (idle_pct < 0) idle_pct = idle_default;
    if (stall_pct < 0) stall_pct = stall_default;
    if (idle_pct > 90) idle_pct = 90;
    if (stall_pct > 90) stall_pct = 90;
    $display("idle %0d%% stall %0d%%", idle_pct, stall_pct);
    if (stall_pct == 0) measure_latency = 1'b1;
    options_ready = 1'b1;
    apply_reset(RESET_CYCLES);
  endtask

  function automatic int reads_or(input int default_reads);
    return read_override > 0 ? read_override : default_reads;
  endfunction

  task automatic finish_test();
    wait_done();
    repeat (2) @(posedge clk);
    if (sectors_done + sectors_dropped != sectors.size())
      test_fail($sformatf("%0d reads started, %0d sectors returned, %0d dropped by a reset",
                          sectors.size(), sectors_done, sectors_dropped));
    if (mismatches != 0) test_fail($sformatf("%0d output mismatches", mismatches));
    if (protocol_errors != 0) test_fail($sformatf("%0d protocol errors", protocol_errors));
    if (measure_latency)
      $display("latency of %0d data beats: worst %0d cycles, %0d above 64", latency_beats,
               latency_worst, latency_over);
    if (latency_over != 0) test_fail($sformatf("%0d data beats above 64 cycles", latency_over));
    $display("%0d reads, %0d input beats, %0d output beats, %0d cycles", sectors_done, beats_in,
             beats_out, cycle);
    $display("TEST PASSED");
    $finish;
  endtask

  `include "brd_eq_tb_tests.svh"

  // Main sequence
  initial begin
    int snr_centi_db;
    int pw50_centi;
    rst_n = 1'b1;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    apb_pprot = '0;
    watchdog_limit = 50_000;
    #1 rst_n = 1'b0;

    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("IDLE_PCT=%d", idle_pct)) idle_pct = -1;
    if (!$value$plusargs("STALL_PCT=%d", stall_pct)) stall_pct = -1;
    if (!$value$plusargs("READS=%d", read_override)) read_override = 0;
    quiet = $test$plusargs("quiet");
    if (!$value$plusargs("MISMATCH_LIMIT=%d", mismatch_limit)) mismatch_limit = 20;
    if (!$value$plusargs("SNR=%d", snr_centi_db)) snr_centi_db = DEFAULT_SNR;
    if (!$value$plusargs("PW50=%d", pw50_centi)) pw50_centi = DEFAULT_PW50;
    snr_db = real'(snr_centi_db) / 100.0;
    pw50 = real'(pw50_centi) / 100.0;
    jitter_share = DEFAULT_JITTER_SHARE;

    test_rng = new(longint'(seed) * 3 + 1);
    source_rng = new(longint'(seed) * 3 + 2);
    sink_rng = new(longint'(seed) * 3 + 3);
    model_seed = seed * 1000;
    foreach (slot_busy[i]) slot_busy[i] = 1'b0;

    if (brd_eq_dpi_open(CFG_ADC_W, CFG_OUT_W, CFG_N_TAPS, CFG_INTERP_TAPS, CFG_N_BITS) != 0)
      test_fail("model refused the configuration");
    $display("test %s seed %0d ADC_W %0d OUT_W %0d N_TAPS %0d INTERP_TAPS %0d N_BITS %0d", test_name,
             seed, CFG_ADC_W, CFG_OUT_W, CFG_N_TAPS, CFG_INTERP_TAPS, CFG_N_BITS);
    run_test();
  end

endmodule
