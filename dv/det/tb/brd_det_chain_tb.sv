// Detector feeding the decoder, checked against both C reference models
module brd_det_chain_tb;
  import brd_pkg::*;
  import brd_tb_pkg::*;

  localparam int HALF_PERIOD = 5;
  localparam int RESET_CYCLES = 6;
  localparam int CODE_SLOT = 0;
  localparam int DECODE_SLOT = 1;
  localparam int DETECT_SLOT = 0;
  localparam int SECTORS = 3;
  localparam int BUILD_TRIES = 8;
  localparam real EBN0_CLEAN = 12.0;
  localparam int DEFAULT_SNR = 1000;
  localparam int DETECT_W = brd_det_tb_pkg::IN_W;
  localparam int DETECT_BEATS = brd_det_tb_pkg::SECTOR_BEATS;
  localparam int LINK_W = brd_det_pkg::OUT_DATA_W;
  localparam int BANK_AFTER_FIRST_COMMIT = 1;

  logic clk;
  logic rst_n;

  // Detector input
  logic det_s_tvalid;
  logic det_s_tready;
  logic [DETECT_W-1:0] det_s_tdata;
  logic det_s_tlast;
  logic [15:0] det_s_tuser;

  // Link from the detector to the decoder
  logic link_tvalid;
  logic link_tready;
  logic [LINK_W-1:0] link_tdata;
  logic link_tlast;
  logic [15:0] link_tuser;

  // Decoder output
  logic dec_m_tvalid;
  logic dec_m_tready;
  logic [OUT_W-1:0] dec_m_tdata;
  logic dec_m_tlast;
  logic dec_m_tuser;

  // APB of the detector, and an idle one for the decoder
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [11:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [3:0] apb_pstrb;
  logic [31:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic [31:0] dec_prdata;
  logic dec_pready;
  logic dec_pslverr;

  brd_det_top #(
      .SAMPLE_W(brd_det_tb_cfg_pkg::CFG_SAMPLE_W),
      .W(brd_det_tb_cfg_pkg::CFG_W),
      .A(brd_det_tb_cfg_pkg::CFG_A),
      .E(brd_det_tb_cfg_pkg::CFG_E),
      .N_BITS(brd_det_tb_cfg_pkg::CFG_N_BITS)
  ) u_det (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tvalid(det_s_tvalid),
      .s_axis_tready(det_s_tready),
      .s_axis_tdata(det_s_tdata),
      .s_axis_tlast(det_s_tlast),
      .s_axis_tuser(det_s_tuser),
      .m_axis_tvalid(link_tvalid),
      .m_axis_tready(link_tready),
      .m_axis_tdata(link_tdata),
      .m_axis_tlast(link_tlast),
      .m_axis_tuser(link_tuser),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_pprot(3'b000),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr)
  );

  brd_top u_dec (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tvalid(link_tvalid),
      .s_axis_tready(link_tready),
      .s_axis_tdata(link_tdata),
      .s_axis_tlast(link_tlast),
      .s_axis_tuser(link_tuser),
      .m_axis_tvalid(dec_m_tvalid),
      .m_axis_tready(dec_m_tready),
      .m_axis_tdata(dec_m_tdata),
      .m_axis_tlast(dec_m_tlast),
      .m_axis_tuser(dec_m_tuser),
      .apb_psel(1'b0),
      .apb_penable(1'b0),
      .apb_pwrite(1'b0),
      .apb_paddr(12'h0),
      .apb_pwdata(32'h0),
      .apb_pstrb(4'h0),
      .apb_pprot(3'b000),
      .apb_prdata(dec_prdata),
      .apb_pready(dec_pready),
      .apb_pslverr(dec_pslverr)
  );

  int seed;
  int snr_centi_db;
  int stall_pct;
  brd_det_tb_pkg::brd_det_tb_rng rng;
  brd_tb_scoreboard scoreboard;
  brd_tb_sector decoded[$];
  logic [LINK_W-1:0] link_expected[$];
  logic [DETECT_W-1:0] source_beats[$];
  logic [15:0] source_tags[$];
  int link_errors;
  bit running = 1'b0;

  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  longint cycle;
  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  function automatic void test_fail(input string reason);
    $display("TEST FAILED: %s (chain seed %0d cycle %0d)", reason, seed, cycle);
    $fatal(1, "TEST FAILED");
  endfunction

  always @(posedge clk) begin
    if (cycle > 400_000) test_fail("watchdog");
  end

  // Detector input: beats of every queued sector in order, tlast on the
  // last, the tag on the first
  int source_beat;
  initial begin
    det_s_tvalid = 1'b0;
    det_s_tdata = '0;
    det_s_tlast = 1'b0;
    det_s_tuser = '0;
    source_beat = 0;
    wait (running);
    forever begin
      @(posedge clk);
      if (det_s_tvalid && det_s_tready) begin
        void'(source_beats.pop_front());
        source_beat = (source_beat + 1) % DETECT_BEATS;
        if (source_beat == 0) void'(source_tags.pop_front());
      end
      if (!det_s_tvalid || det_s_tready) begin
        if (source_beats.size() == 0 || rng.percent(5)) begin
          det_s_tvalid <= 1'b0;
        end else begin
          det_s_tvalid <= 1'b1;
          det_s_tdata  <= source_beats[0];
          det_s_tlast  <= source_beat == DETECT_BEATS - 1;
          det_s_tuser  <= source_tags[0];
        end
      end
    end
  end

  // Link beats against the detector model, decoder output against the
  // decoder model
  initial begin
    link_errors = 0;
    dec_m_tready = 1'b0;
    wait (running);
    forever begin
      @(posedge clk);
      if (link_tvalid === 1'b1 && link_tready === 1'b1) begin
        if (link_expected.size() == 0) begin
          link_errors++;
          $display("MISMATCH link beat with nothing expected, cycle %0d", cycle);
        end else begin
          if (link_tdata !== link_expected[0]) begin
            link_errors++;
            if (link_errors <= 10)
              $display("MISMATCH link cycle %0d: 0x%048h, expected 0x%048h", cycle, link_tdata,
                       link_expected[0]);
          end
          void'(link_expected.pop_front());
        end
      end
      if (dec_m_tvalid === 1'b1 && dec_m_tready === 1'b1) begin
        scoreboard.check_beat(dec_m_tdata, dec_m_tlast, dec_m_tuser, cycle);
        if (scoreboard.error_count > 20) test_fail("decoder output mismatches");
      end
      dec_m_tready <= !rng.percent(stall_pct);
    end
  end

  task automatic apb_write(input logic [11:0] address, input logic [31:0] wdata);
    @(posedge clk);
    apb_psel <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite <= 1'b1;
    apb_paddr <= address;
    apb_pwdata <= wdata;
    apb_pstrb <= 4'hF;
    @(posedge clk);
    apb_penable <= 1'b1;
    @(posedge clk);
    while (apb_pready !== 1'b1) @(posedge clk);
    if (apb_pslverr !== 1'b0) test_fail($sformatf("write of 0x%03h refused", address));
    apb_psel <= 1'b0;
    apb_penable <= 1'b0;
  endtask

  task automatic apb_read(input logic [11:0] address, output logic [31:0] rdata);
    @(posedge clk);
    apb_psel <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite <= 1'b0;
    apb_paddr <= address;
    @(posedge clk);
    apb_penable <= 1'b1;
    @(posedge clk);
    while (apb_pready !== 1'b1) @(posedge clk);
    rdata = apb_prdata;
    apb_psel <= 1'b0;
    apb_penable <= 1'b0;
  endtask

  // A codeword of the decoder's code, from a clean sector of its model
  function automatic int make_codeword(input int codeword_seed, output int symbols[]);
    int iterations;
    int converged;
    int unsatisfied;
    int changed;
    int retry;
    int length_error;
    if (brd_model_build(CODE_SLOT, BRD_SECTOR_AWGN, codeword_seed, EBN0_CLEAN, 2.0, 0, 0) != 0)
      return -1;
    brd_model_set_framing(CODE_SLOT, BEATS_IN, 0);
    if (brd_model_decode(CODE_SLOT, DEFAULT_OFFSET, DEFAULT_LIMIT, 0, DEFAULT_RETRY_OFFSET,
                         DEFAULT_RETRY_LIMIT, 0) < 0)
      return -1;
    brd_model_result(CODE_SLOT, iterations, converged, unsatisfied, changed, retry, length_error);
    if (converged == 0 || unsatisfied != 0) return -1;
    symbols = new[N];
    foreach (symbols[n]) symbols[n] = brd_model_hd(CODE_SLOT, n);
    return 0;
  endfunction

  // Writes the codeword through the detector model's channel, detects it
  // with the committed set, and decodes the detector's symbols
  function automatic brd_tb_sector make_chain_sector(input int sector_seed, input logic [15:0] tag,
                                                     output logic [DETECT_W-1:0] beats[],
                                                     output logic [LINK_W-1:0] link[]);
    brd_tb_sector sector;
    int symbols[];
    int words[6];
    int hd;
    int rel[15];
    if (make_codeword(sector_seed, symbols) != 0) test_fail("no codeword from the decoder model");
    foreach (symbols[n]) begin
      for (int i = 0; i < 4; i++)
        brd_det_tb_pkg::brd_det_dpi_set_bit(DETECT_SLOT, 4 * n + i, (symbols[n] >> i) & 1);
    end
    if (brd_det_tb_pkg::brd_det_dpi_channel(DETECT_SLOT, sector_seed, snr_centi_db,
                                            brd_det_tb_cfg_pkg::CFG_N_BITS,
                                            brd_det_tb_pkg::CHANNEL_BITS) != 0)
      test_fail("detector channel refused");
    beats = new[DETECT_BEATS];
    foreach (beats[b]) begin
      for (int i = 0; i < brd_det_pkg::SAMPLES_PER_BEAT; i++)
        beats[b][brd_det_tb_cfg_pkg::CFG_SAMPLE_W*i+:brd_det_tb_cfg_pkg::CFG_SAMPLE_W] =
            brd_det_tb_cfg_pkg::CFG_SAMPLE_W'(brd_det_tb_pkg::brd_det_dpi_sample(
            DETECT_SLOT, brd_det_pkg::SAMPLES_PER_BEAT * b + i));
    end
    if (brd_det_tb_pkg::brd_det_dpi_detect(
            DETECT_SLOT,
            brd_det_tb_pkg::MODEL_SET_BANK + BANK_AFTER_FIRST_COMMIT,
            brd_det_tb_cfg_pkg::CFG_N_BITS
        ) != DETECT_BEATS)
      test_fail("detector model refused the sector");
    link = new[DETECT_BEATS];
    foreach (link[b]) begin
      brd_det_tb_pkg::brd_det_dpi_beat(DETECT_SLOT, b, words);
      for (int i = 0; i < 6; i++) link[b][32*i+:32] = words[i];
    end

    if (brd_model_build(DECODE_SLOT, BRD_SECTOR_AWGN, sector_seed, EBN0_CLEAN, 2.0, 0, 0) != 0)
      test_fail("decoder model refused a slot");
    for (int n = 0; n < N; n++) begin
      brd_det_tb_pkg::brd_det_dpi_symbol(DETECT_SLOT, n, hd, rel);
      brd_model_set_symbol(DECODE_SLOT, n, hd, rel);
    end
    sector = new();
    sector.kind_name = "chain";
    sector.seed = sector_seed;
    sector.tag = tag;
    sector.setting = RESET_SETTING;
    sector.beats_sent = BEATS_IN;
    sector.tlast_beat = BEATS_IN - 1;
    if (model_expect(sector, DECODE_SLOT) != 0) test_fail("decoder model failed");
    return sector;
  endfunction

  initial begin
    brd_det_tb_pkg::param_words_t words;
    brd_tb_sector sector;
    logic [DETECT_W-1:0] beats[];
    logic [LINK_W-1:0] link[];
    logic [31:0] status;
    int sector_seed;
    int sent;

    rst_n = 1'b1;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    #1 rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("SNR=%d", snr_centi_db)) snr_centi_db = DEFAULT_SNR;
    if (!$value$plusargs("STALL_PCT=%d", stall_pct)) stall_pct = 20;
    rng = new(longint'(seed) * 5 + 1);
    scoreboard = new($sformatf("chain seed %0d", seed));

    if (DETECT_BEATS != BEATS_IN || LINK_W != 192)
      test_fail("detector and decoder sector sizes differ");
    if (brd_model_init(model_code_path(""), Z, P, NB_COLS, N_M, W_M) != 0)
      test_fail("decoder model init failed");
    if (brd_det_tb_pkg::brd_det_dpi_config(
            brd_det_tb_cfg_pkg::CFG_SAMPLE_W,
            brd_det_tb_cfg_pkg::CFG_W,
            brd_det_tb_cfg_pkg::CFG_A,
            brd_det_tb_cfg_pkg::CFG_E,
            brd_det_tb_cfg_pkg::CFG_N_BITS,
            brd_det_pkg::BM_SHIFT,
            brd_det_pkg::BM_MAX,
            brd_det_pkg::PM_W
        ) != 0)
      test_fail("detector model refused the configuration");
    $display("chain seed %0d SNR %0d", seed, snr_centi_db);

    // Trained set into the shadow, committed into bank 1
    if (brd_det_tb_pkg::brd_det_dpi_train(brd_det_tb_pkg::MODEL_SET_TRAINED, seed, snr_centi_db, 0)
        != 0)
      test_fail("detector training failed");
    foreach (words[i])
      words[i] = brd_det_tb_pkg::brd_det_dpi_param_read(brd_det_tb_pkg::MODEL_SET_TRAINED,
                                                        brd_det_tb_pkg::param_address(i));
    for (int i = 0; i < brd_det_tb_pkg::PARAM_WORDS; i++)
      brd_det_tb_pkg::brd_det_dpi_param_word(brd_det_tb_pkg::MODEL_SET_BANK +
                                                 BANK_AFTER_FIRST_COMMIT,
                                             brd_det_tb_pkg::param_address(i), words[i]);

    repeat (RESET_CYCLES) @(posedge clk);
    #2 rst_n = 1'b1;
    repeat (3) @(posedge clk);
    running = 1'b1;
    foreach (words[i]) apb_write(brd_det_tb_pkg::param_address(i), words[i]);
    apb_write(brd_det_pkg::REG_CTRL, 32'h1);
    do apb_read(brd_det_pkg::REG_STATUS, status); while (status[0] === 1'b1);
    if (status[1] !== 1'(BANK_AFTER_FIRST_COMMIT)) test_fail("the commit went to another bank");

    // Sectors whose decoding converges in the model
    sent = 0;
    sector_seed = seed * 100;
    for (int attempt = 0; attempt < BUILD_TRIES * SECTORS && sent < SECTORS; attempt++) begin
      sector = make_chain_sector(sector_seed, 16'(rng.next()), beats, link);
      sector_seed++;
      $display("sector seed %0d: model iterations %0d converged %0d", sector.seed,
               sector.status.iterations, sector.status.converged);
      if (!sector.status.converged) continue;
      sector.index = sent;
      scoreboard.push(sector);
      foreach (link[b]) link_expected.push_back(link[b]);
      foreach (beats[b]) source_beats.push_back(beats[b]);
      source_tags.push_back(sector.tag);
      sent++;
    end
    if (sent < SECTORS) test_fail("too few sectors converge in the models at this SNR");

    while (!scoreboard.empty()) @(posedge clk);
    repeat (10) @(posedge clk);
    if (link_expected.size() != 0 || link_errors != 0)
      test_fail($sformatf("%0d link mismatches, %0d link beats missing", link_errors,
                          link_expected.size()));
    if (scoreboard.error_count != 0)
      test_fail($sformatf("%0d decoder output mismatches", scoreboard.error_count));
    $display("%0d sectors through both blocks, %0d cycles", sent, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
