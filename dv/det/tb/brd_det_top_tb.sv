// Top-level testbench of brd_det_top against the detector's C reference model
module brd_det_top_tb;
  import brd_det_pkg::*;
  import brd_det_tb_cfg_pkg::*;
  import brd_det_tb_pkg::*;

  localparam int HALF_PERIOD = 5;
  localparam int RESET_CYCLES = 6;
  localparam int APB_WAIT_LIMIT = 16;
  localparam int MISMATCH_LIMIT = 20;
  localparam int SECTORS_AHEAD = 10;

  // Throughput and latency of the shipped configuration
  localparam real CYCLES_PER_SECTOR_MAX = 5700.0;
  localparam longint LATENCY_MAX = 600;
  localparam bit SHIPPED = CFG_SAMPLE_W == 8 && CFG_W == 192 && CFG_A == 32 && CFG_E == 8 &&
      CFG_N_BITS == 36480;

  // Other configurations scale both figures with the engine rate and the
  // window period. The budgets below carry a factor of two on top.
  localparam real CYCLES_PER_BEAT_BOUND = (5700.0 / 5320.0) * (
      (SAMPLES_PER_BEAT * (CFG_W + CFG_A) > CFG_E * CFG_W) ?
      real'(SAMPLES_PER_BEAT * (CFG_W + CFG_A)) / real'(CFG_E * CFG_W) : 1.0);
  localparam longint LATENCY_BOUND = SHIPPED ? LATENCY_MAX : 600 * (CFG_W + CFG_A) / 224 + 200;
  localparam longint GAP_LIMIT = 4 * (CFG_W + CFG_A) + 2 * LATENCY_BOUND;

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

  brd_det_top #(
      .SAMPLE_W(CFG_SAMPLE_W),
      .W(CFG_W),
      .A(CFG_A),
      .E(CFG_E),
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
  int sector_override;
  int snr_centi_db;
  int model_seed;
  int next_slot;
  bit options_ready = 1'b0;
  brd_det_tb_rng test_rng;
  brd_det_tb_rng source_rng;
  brd_det_tb_rng sink_rng;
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
    if (protocol_errors <= 30) $display("PROTOCOL %s cycle %0d: %s", test_name, cycle, message);
  endfunction

  function automatic void mismatch(input string message);
    mismatches++;
    if (mismatches <= 30) $display("MISMATCH %s cycle %0d: %s", test_name, cycle, message);
  endfunction

  // Sectors by index, and the ones waiting for the driver
  brd_det_tb_sector sectors[$];
  int source_queue[$];

  // Input driver. drive_index and drive_beat name the offered beat and move
  // with the port, so the monitor reads them at the same edge as tvalid.
  int drive_index;
  int drive_beat;
  int source_current;
  int source_beat;
  initial begin
    brd_det_tb_sector sector;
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
        if (source_beat == sectors[source_current].beats) source_current = -1;
      end
      if (!active_next) begin
        source_current = -1;
        s_axis_tvalid <= 1'b0;
      end else if (!s_axis_tvalid || s_axis_tready) begin
        if (source_current < 0 && source_queue.size() != 0) begin
          source_current = source_queue.pop_front();
          source_beat = 0;
        end
        sector = source_current < 0 ? null : sectors[source_current];
        if (sector == null || (sector.hold_beat == source_beat && !sector.released) ||
            source_rng.percent(idle_pct)) begin
          s_axis_tvalid <= 1'b0;
          s_axis_tdata  <= IN_W'({source_rng.next(), source_rng.next()});
          s_axis_tlast  <= source_rng.percent(50);
        end else begin
          s_axis_tvalid <= 1'b1;
          s_axis_tdata  <= sector.data[source_beat];
          s_axis_tlast  <= sector.tlast && source_beat == sector.beats - 1;
          s_axis_tuser  <= source_beat == 0 ? sector.tag : TAG_W'(source_rng.next());
          drive_index   <= source_current;
          drive_beat    <= source_beat;
        end
      end
    end
  end

  // Output sink
  typedef enum int {
    SINK_RANDOM,
    SINK_READY,
    SINK_HOLD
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
        default: m_axis_tready <= !sink_rng.percent(stall_pct);
      endcase
    end
  end

  // Parameter banks, register model and scoreboard, all as values in the
  // current cycle, updated at the edge that ends it
  int active_bank;
  bit commit_pending;
  int in_flight[2];
  param_words_t shadow;
  param_words_t banks[2];
  bit sector_open;
  logic [31:0] sector_count;
  logic [31:0] length_error_count;
  bit counted_sector;
  bit counted_error;

  int in_sector;
  int in_beat;
  int out_beat;
  longint beats_in;
  longint beats_out;
  window_t windows[$];
  int started[$];
  int previous_framing;
  int sectors_started;
  int sectors_done;

  longint commit_cycle;
  longint copy_cycle;
  longint clear_cycle;
  longint first_beat_cycle;
  int copies;
  bit open_event_previous;
  bit open_event_now;
  int sectors_dropped;
  longint input_idle_cycles;
  longint output_held_cycles;

  // APB access under way, as predicted at its setup cycle
  bit apb_setup_seen;
  logic [31:0] apb_want_rdata;
  bit apb_want_error;
  bit apb_check_open;
  refusal_t apb_refusal;
  int apb_index;
  logic [31:0] apb_merged;

  // Held output beat
  bit out_held;
  logic [OUT_DATA_W-1:0] out_held_data;
  logic out_held_last;
  logic [TAG_W-1:0] out_held_user;

  // Watchdog
  longint watchdog_limit;
  longint gap_cycles;
  bit watchdog_paused;

  task automatic load_bank_model(input int bank);
    for (int i = 0; i < PARAM_WORDS; i++)
      brd_det_dpi_param_word(MODEL_SET_BANK + bank, int'(param_address(i)), banks[bank][i]);
  endtask

  function automatic void reset_prediction();
    active_bank = 0;
    commit_pending = 1'b0;
    in_flight[0] = 0;
    in_flight[1] = 0;
    shadow = reset_params();
    sector_open = 1'b0;
    sector_count = '0;
    length_error_count = '0;
    counted_sector = 1'b0;
    counted_error = 1'b0;
    in_sector = -1;
    in_beat = 0;
    out_beat = 0;
    beats_in = 0;
    beats_out = 0;
    windows.delete();
    started.delete();
    apb_setup_seen = 1'b0;
    out_held = 1'b0;
    open_event_previous = 1'b0;
    previous_framing = -1;
  endfunction

  function automatic logic [31:0] status_word();
    logic [31:0] word;
    word = '0;
    word[0] = commit_pending;
    word[1] = active_bank[0];
    word[2] = sector_open;
    word[15:8] = 8'(in_flight[0]);
    word[23:16] = 8'(in_flight[1]);
    return word;
  endfunction

  // Expected response of an access, from the state of its setup cycle
  function automatic void predict_access(input bit write, input logic [11:0] address,
                                         input logic [31:0] wdata, input logic [3:0] strobe);
    register_kind_t kind;
    kind = register_kind(address);
    apb_index = param_index(address);
    apb_want_rdata = '0;
    apb_want_error = 1'b0;
    apb_refusal = REFUSAL_NONE;
    apb_check_open = 1'b0;
    apb_merged = '0;
    if (!write) begin
      case (kind)
        KIND_ID: apb_want_rdata = ID_VALUE;
        KIND_CTRL: apb_want_rdata = '0;
        KIND_STATUS: begin
          apb_want_rdata = status_word();
          apb_check_open = !open_event_previous && !open_event_now;
        end
        KIND_GAIN, KIND_SET, KIND_MEAN: apb_want_rdata = shadow[apb_index];
        KIND_SECTOR_COUNT: apb_want_rdata = sector_count;
        KIND_LENGTH_ERROR_COUNT: apb_want_rdata = length_error_count;
        KIND_UNALIGNED: apb_refusal = REFUSAL_UNALIGNED_READ;
        default: apb_refusal = REFUSAL_UNMAPPED_READ;
      endcase
    end else begin
      case (kind)
        KIND_UNMAPPED: apb_refusal = REFUSAL_UNMAPPED_WRITE;
        KIND_UNALIGNED: apb_refusal = REFUSAL_UNALIGNED_WRITE;
        KIND_ID, KIND_STATUS, KIND_SECTOR_COUNT, KIND_LENGTH_ERROR_COUNT:
        apb_refusal = REFUSAL_READ_ONLY;
        KIND_CTRL: begin
          apb_merged = merge_strobes('0, wdata, strobe);
          if ((apb_merged & reserved_mask(kind)) != 0) apb_refusal = REFUSAL_ILLEGAL_VALUE;
          else if (apb_merged[CTRL_COMMIT_BIT] && commit_pending)
            apb_refusal = REFUSAL_COMMIT_PENDING;
        end
        default: begin
          apb_merged = merge_strobes(shadow[apb_index], wdata, strobe);
          if (commit_pending) apb_refusal = REFUSAL_SHADOW_PENDING;
          else if ((apb_merged & reserved_mask(kind)) != 0) apb_refusal = REFUSAL_ILLEGAL_VALUE;
        end
      endcase
    end
    apb_want_error = apb_refusal != REFUSAL_NONE;
  endfunction

  `include "brd_det_tb_cover.svh"

  // Monitor: every port event of the cycle that the edge ends
  initial begin
    brd_det_tb_sector sector;
    bit in_fire;
    bit out_fire;
    bit commit_now;
    bit clear_now;
    bit copy;
    bit sector_closed;
    bit open_event;
    bit closes_error;
    int opens[2];
    int closes[2];
    int idle_bank;
    int window_index;
    logic want_last;
    window_t window;

    mismatches = 0;
    protocol_errors = 0;
    sectors_started = 0;
    sectors_done = 0;
    sectors_dropped = 0;
    input_idle_cycles = 0;
    output_held_cycles = 0;
    commit_cycle = -1;
    copy_cycle = -1;
    clear_cycle = -1;
    first_beat_cycle = -1;
    copies = 0;
    gap_cycles = 0;
    watchdog_paused = 1'b0;
    reset_prediction();
    banks[0] = reset_params();
    banks[1] = reset_params();
    wait (options_ready);
    forever begin
      @(posedge clk);
      if (cycle > watchdog_limit) test_fail("watchdog: the run took longer than its budget");

      // Reset
      if (reset_stage[1] !== 1'b1) begin
        if (s_axis_tready !== 1'b0) protocol_error("s_axis_tready not low in reset");
        if (m_axis_tvalid !== 1'b0) protocol_error("m_axis_tvalid not low in reset");
        if (apb_pready !== 1'b0) protocol_error("apb_pready not low in reset");
        foreach (started[i]) sectors[started[i]].release_data();
        sectors_dropped += started.size();
        reset_prediction();
        banks[0] = reset_params();
        banks[1] = reset_params();
        load_bank_model(0);
        load_bank_model(1);
        gap_cycles = 0;
        continue;
      end

      if ($isunknown({s_axis_tready, m_axis_tvalid, apb_pready}))
        protocol_error("unknown ready or valid");
      in_fire = s_axis_tvalid === 1'b1 && s_axis_tready === 1'b1;
      out_fire = m_axis_tvalid === 1'b1 && m_axis_tready === 1'b1;
      commit_now = 1'b0;
      clear_now = 1'b0;
      opens = '{0, 0};
      closes = '{0, 0};
      open_event = 1'b0;
      sector_closed = 1'b0;
      closes_error = 1'b0;

      // Accepted input beat
      if (in_fire) begin
        beats_in++;
        if (drive_index < 0) begin
          protocol_error("input beat accepted while none was offered");
        end else begin
          sector = sectors[drive_index];
          if (in_sector < 0) begin
            if (drive_beat != 0) protocol_error("input tracking lost its sector start");
            in_sector = drive_index;
            in_beat = 0;
            sector.bank = active_bank;
            sector.first_cycle = cycle;
            first_beat_cycle = cycle;
            if (sector.detect() != 0) test_fail($sformatf("model refused %s", sector.describe()));
            started.push_back(drive_index);
            sectors_started++;
            cover_sector(sector);
            open_event = 1'b1;
          end else if (drive_index != in_sector || drive_beat != in_beat) begin
            protocol_error($sformatf("input tracking at sector %0d beat %0d, driver at %0d beat %0d",
                                     in_sector, in_beat, drive_index, drive_beat));
          end
          if (in_beat % WINDOW_BEATS == 0) begin
            window.sector = in_sector;
            window.bank = sector.bank;
            window_index = in_beat / WINDOW_BEATS;
            window.last_beat = (window_index + 1) * WINDOW_BEATS < sector.beats ?
                (window_index + 1) * WINDOW_BEATS - 1 : sector.beats - 1;
            windows.push_back(window);
            opens[sector.bank]++;
          end
          in_beat++;
          if (in_beat == sector.beats) begin
            sector.last_in_cycle = cycle;
            sector_closed = 1'b1;
            closes_error = sector.length_error();
            open_event = 1'b1;
            in_sector = -1;
            in_beat = 0;
          end
        end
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
        if (started.size() == 0 || beats_out > beats_in) begin
          mismatch($sformatf("output beat 0x%048h with no input beat to answer", m_axis_tdata));
        end else begin
          sector = sectors[started[0]];
          want_last = sector.tlast && out_beat == sector.beats - 1;
          if (m_axis_tdata !== sector.expected[out_beat])
            mismatch($sformatf("%s beat %0d: tdata 0x%048h, expected 0x%048h", sector.describe(),
                               out_beat, m_axis_tdata, sector.expected[out_beat]));
          if (m_axis_tlast !== want_last)
            mismatch($sformatf("%s beat %0d: tlast %b, expected %0d", sector.describe(), out_beat,
                               m_axis_tlast, want_last));
          if (m_axis_tuser !== sector.tag)
            mismatch($sformatf("%s beat %0d: tuser 0x%04h, expected 0x%04h", sector.describe(),
                               out_beat, m_axis_tuser, sector.tag));
          if (windows.size() != 0 && windows[0].sector == sector.index &&
              windows[0].last_beat == out_beat) begin
            closes[windows[0].bank]++;
            void'(windows.pop_front());
          end
          out_beat++;
          if (out_beat == sector.beats) begin
            sector.last_out_cycle = cycle;
            sector.release_data();
            void'(started.pop_front());
            sectors_done++;
            out_beat = 0;
          end
        end
        if (mismatches >= MISMATCH_LIMIT) test_fail("output mismatches");
      end

      // APB access phase, then a setup phase
      if (apb_psel === 1'b1 && apb_penable === 1'b1) begin
        if (apb_pready !== 1'b1) protocol_error("APB wait state");
        if (!apb_setup_seen) begin
          protocol_error("APB access phase without a setup phase in this run");
        end else begin
          if (apb_pslverr !== apb_want_error)
            protocol_error($sformatf(
                           "%s of 0x%03h data 0x%08h strobes %b: pslverr %b, expected %0d (%s)",
                           apb_pwrite ? "write" : "read",
                           apb_paddr,
                           apb_pwdata,
                           apb_pstrb,
                           apb_pslverr,
                           apb_want_error,
                           apb_refusal.name()
                           ));
          if (!apb_pwrite) begin
            if (apb_check_open ? apb_prdata !== apb_want_rdata :
                (apb_prdata & ~32'h4) !== (apb_want_rdata & ~32'h4))
              protocol_error($sformatf(
                             "read of 0x%03h: 0x%08h, expected 0x%08h", apb_paddr, apb_prdata,
                             apb_want_rdata));
          end else if (!apb_want_error) begin
            case (register_kind(apb_paddr))
              KIND_CTRL: begin
                commit_now = apb_merged[CTRL_COMMIT_BIT];
                clear_now  = apb_merged[CTRL_CLEAR_BIT];
              end
              default: shadow[apb_index] = apb_merged;
            endcase
          end
          cover_access(apb_pwrite, apb_paddr, apb_pstrb);
        end
        apb_setup_seen = 1'b0;
      end else if (apb_psel === 1'b1) begin
        open_event_now = open_event;
        predict_access(apb_pwrite, apb_paddr, apb_pwdata, apb_pstrb);
        apb_setup_seen = 1'b1;
      end

      // Copy of the shadow into the idle bank
      idle_bank = 1 - active_bank;
      copy = commit_pending && in_flight[idle_bank] == 0;
      if (commit_pending && in_flight[idle_bank] != 0 &&
          in_flight[idle_bank] + opens[idle_bank] - closes[idle_bank] == 0)
        cover_commit(COMMIT_EVENT_LAST_WINDOW_LEAVES);
      if (copy) begin
        if (opens[idle_bank] != 0)
          protocol_error("the bank rule copies into a bank whose window opens in the same cycle");
        banks[idle_bank] = shadow;
        load_bank_model(idle_bank);
        cover_commit(cycle == commit_cycle + 1 ? COMMIT_EVENT_IMMEDIATE_COPY :
                     COMMIT_EVENT_DELAYED_COPY);
        if (cycle == first_beat_cycle) cover_commit(COMMIT_EVENT_COPY_IN_FIRST_BEAT_CYCLE);
        copy_cycle = cycle;
        copies++;
      end
      if (commit_now) begin
        commit_cycle = cycle;
        if (cycle == first_beat_cycle) cover_commit(COMMIT_EVENT_IN_FIRST_BEAT_CYCLE);
        if (clear_now) cover_commit(COMMIT_EVENT_WITH_CLEAR);
      end

      // Next state
      for (int bank = 0; bank < 2; bank++) begin
        in_flight[bank] += opens[bank] - closes[bank];
        if (in_flight[bank] < 0) test_fail("window accounting below zero");
      end
      if (copy) active_bank = idle_bank;
      commit_pending = (commit_pending && !copy) || commit_now;
      if (clear_now) begin
        cover_clear(counted_sector);
        clear_cycle = cycle;
        sector_count = 32'(counted_sector);
        length_error_count = 32'(counted_error);
      end else begin
        sector_count += 32'(counted_sector);
        length_error_count += 32'(counted_error);
      end
      counted_sector = sector_closed;
      counted_error = closes_error;
      if (in_fire && in_sector >= 0) sector_open = 1'b1;
      if (sector_closed) sector_open = 1'b0;
      open_event_previous = open_event;

      // No port moves while work is outstanding
      if (in_fire || out_fire || watchdog_paused ||
          (beats_out >= beats_in && s_axis_tvalid !== 1'b1))
        gap_cycles = 0;
      else gap_cycles++;
      if (gap_cycles > GAP_LIMIT)
        test_fail($sformatf("watchdog: no beat moved for %0d cycles", gap_cycles));
      if (s_axis_tvalid !== 1'b1 && (source_current >= 0 || source_queue.size() != 0))
        input_idle_cycles++;
      if (m_axis_tvalid === 1'b1 && m_axis_tready !== 1'b1) output_held_cycles++;
      cover_cycle();
    end
  end

  // APB master. A transfer starts at the edge the task is called on.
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
      waits++;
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

  // Writes a whole parameter set into the shadow, commits it and waits for
  // the copy
  task automatic program_params(input param_words_t words);
    wait_not_pending();
    foreach (words[i]) apb_write(param_address(i), words[i]);
    apb_write(REG_CTRL, 32'h1 << CTRL_COMMIT_BIT);
    wait_not_pending();
  endtask

  task automatic wait_not_pending();
    logic [31:0] status;
    do apb_read(REG_STATUS, status); while (status[0] === 1'b1);
  endtask

  // Parameter sets
  function automatic param_words_t trained_params(input int train_seed, input int alike = 0);
    param_words_t words;
    if (brd_det_dpi_train(MODEL_SET_TRAINED, train_seed, snr_centi_db, alike) != 0)
      test_fail("model training failed");
    foreach (words[i]) words[i] = brd_det_dpi_param_read(MODEL_SET_TRAINED, int'(param_address(i)));
    return words;
  endfunction

  // Random legal words, with coefficients and means large enough that many
  // branch metrics saturate
  function automatic param_words_t random_params();
    param_words_t words;
    words[0] = {20'h0, 4'(test_rng.below(8)), 8'(test_rng.next())};
    for (int c = 1; c <= NUM_SETS; c++) words[c] = test_rng.next();
    for (int p = 1 + NUM_SETS; p < PARAM_WORDS; p++)
      words[p] = {16'h0, 16'(test_rng.next()) >>> test_rng.below(8)};
    return words;
  endfunction

  function automatic param_words_t with_gain(input param_words_t words, input int gain,
                                             input int shift);
    param_words_t changed;
    changed = words;
    changed[0] = {20'h0, 4'(shift), 8'(gain)};
    return changed;
  endfunction

  // Sector generation
  function automatic brd_det_tb_sector make_sector(input string kind_name, input int kind,
                                                   input int beats, input bit tlast);
    brd_det_tb_sector sector;
    sector = new();
    sector.kind_name = kind_name;
    sector.kind = kind;
    sector.seed = model_seed;
    model_seed++;
    sector.snr_centi_db = snr_centi_db;
    sector.slot = next_slot;
    next_slot = (next_slot + 1) % MODEL_SLOTS;
    sector.tag = TAG_W'(test_rng.next());
    sector.beats = beats;
    sector.tlast = tlast;
    if (beats == SECTOR_BEATS) sector.framing = tlast ? FRAMING_FULL : FRAMING_MISSING;
    else if (beats == 1) sector.framing = FRAMING_ONE_BEAT;
    else if (beats < WINDOW_BEATS) sector.framing = FRAMING_SHORT;
    else sector.framing = FRAMING_EARLY;
    if (beats < 1 || beats > SECTOR_BEATS || (beats < SECTOR_BEATS && !tlast))
      test_fail($sformatf("bad framing of %0d beats, tlast %0d", beats, tlast));
    if (brd_det_dpi_channel(sector.slot, sector.seed, snr_centi_db, CFG_N_BITS, kind) != 0)
      test_fail($sformatf("model channel refused kind %0d", kind));
    sector.fill_beats();
    return sector;
  endfunction

  function automatic brd_det_tb_sector full_sector();
    return make_sector("full", CHANNEL_RANDOM, SECTOR_BEATS, 1'b1);
  endfunction

  function automatic brd_det_tb_sector short_sector(input int beats);
    return make_sector("short", CHANNEL_RANDOM, beats, 1'b1);
  endfunction

  function automatic brd_det_tb_sector missing_sector();
    return make_sector("missing_tlast", CHANNEL_RANDOM, SECTOR_BEATS, 1'b0);
  endfunction

  function automatic brd_det_tb_sector random_framing_sector();
    int draw;
    draw = int'(test_rng.below(100));
    if (draw < 65) return full_sector();
    if (draw < 77) return short_sector(test_rng.range(1, SECTOR_BEATS - 1));
    if (draw < 87) return missing_sector();
    if (draw < 93) return short_sector(1);
    return short_sector(test_rng.range(1, WINDOW_BEATS));
  endfunction

  // Cycle budget of a sector from the throughput and latency figures,
  // stretched by the idles and stalls of the test, with a factor of two
  function automatic longint sector_budget(input brd_det_tb_sector sector);
    real cycles;
    cycles = real'(sector.beats) * CYCLES_PER_BEAT_BOUND * 100.0 / real'(100 - idle_pct);
    cycles = cycles * 100.0 / real'(100 - stall_pct);
    return longint'(2.0 * (cycles + real'(LATENCY_BOUND))) + 2000;
  endfunction

  // Queues a sector for the driver and the scoreboard. The model slot of a
  // sector is read again at its first beat, so only a few may wait.
  task automatic send(input brd_det_tb_sector sector);
    while (sectors.size() - sectors_started >= SECTORS_AHEAD) @(posedge clk);
    sector.index = sectors.size();
    sectors.push_back(sector);
    watchdog_limit += sector_budget(sector);
    source_queue.push_back(sector.index);
  endtask

  // Releases a held beat so that it is offered in the cycle after the next
  // edge; called just after an edge
  task automatic release_hold(input brd_det_tb_sector sector);
    #1 sector.released = 1'b1;
  endtask

  function automatic bit all_done();
    return source_queue.size() == 0 && source_current < 0 && started.size() == 0 &&
        beats_out == beats_in && sectors_started == sectors.size();
  endfunction

  task automatic wait_done();
    while (!all_done()) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  task automatic wait_started(input brd_det_tb_sector sector, input int beat = 0);
    while (!(sector.first_cycle >= 0 && (in_sector != sector.index || in_beat >= beat)))
      @(posedge clk);
  endtask

  task automatic wait_input_done(input brd_det_tb_sector sector);
    while (sector.last_in_cycle < 0) @(posedge clk);
  endtask

  task automatic wait_output_idle();
    while (!(started.size() == 0 && in_flight[0] == 0 && in_flight[1] == 0)) @(posedge clk);
  endtask

  // Reset, asserted and released away from the clock edge. A sector given
  // as first is queued during the reset, so its first beat is offered in the
  // first cycle out of reset, and the task returns at the edge that starts
  // that cycle.
  task automatic apply_reset(input int cycles, input brd_det_tb_sector first = null);
    @(posedge clk);
    #2 rst_n = 1'b0;
    source_queue.delete();
    for (int i = sectors_started; i < sectors.size(); i++) sectors[i].release_data();
    // Sectors never offered are dropped with the ones in flight
    while (sectors.size() > sectors_started) void'(sectors.pop_back());
    if (first != null) send(first);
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
    options_ready = 1'b1;
    apply_reset(RESET_CYCLES);
  endtask

  function automatic int sectors_or(input int default_sectors);
    return sector_override > 0 ? sector_override : default_sectors;
  endfunction

  task automatic finish_test();
    logic [31:0] unused_rdata;
    wait_done();
    apb_read(REG_SECTOR_COUNT, unused_rdata);
    apb_read(REG_LENGTH_ERROR_COUNT, unused_rdata);
    apb_read(REG_STATUS, unused_rdata);
    repeat (2) @(posedge clk);
    if (beats_in != beats_out)
      test_fail($sformatf("%0d input beats accepted, %0d output beats returned", beats_in,
                          beats_out));
    if (sectors_done + sectors_dropped != sectors_started)
      test_fail($sformatf("%0d sectors started, %0d returned, %0d dropped by a reset",
                          sectors_started, sectors_done, sectors_dropped));
    if (mismatches != 0) test_fail($sformatf("%0d output mismatches", mismatches));
    if (protocol_errors != 0) test_fail($sformatf("%0d protocol errors", protocol_errors));
    $display("%0d sectors, %0d beats, %0d copies, %0d cycles", sectors_done, beats_out, copies,
             cycle);
    $display("TEST PASSED");
    $finish;
  endtask

  `include "brd_det_tb_tests.svh"

  // Main sequence
  initial begin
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
    if (!$value$plusargs("SECTORS=%d", sector_override)) sector_override = 0;
    if (!$value$plusargs("SNR=%d", snr_centi_db)) snr_centi_db = DEFAULT_SNR;

    test_rng = new(longint'(seed) * 3 + 1);
    source_rng = new(longint'(seed) * 3 + 2);
    sink_rng = new(longint'(seed) * 3 + 3);
    model_seed = seed * 1000;
    next_slot = 0;

    if (brd_det_dpi_config(CFG_SAMPLE_W, CFG_W, CFG_A, CFG_E, CFG_N_BITS, BM_SHIFT, BM_MAX, PM_W) != 0)
      test_fail("model refused the configuration");
    load_bank_model(0);
    load_bank_model(1);
    $display("test %s seed %0d SAMPLE_W %0d W %0d A %0d E %0d N_BITS %0d SNR %0d", test_name, seed,
             CFG_SAMPLE_W, CFG_W, CFG_A, CFG_E, CFG_N_BITS, snr_centi_db);
    run_test();
  end

endmodule
