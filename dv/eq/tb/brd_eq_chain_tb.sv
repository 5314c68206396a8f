// Equalizer feeding the detector feeding the decoder, against the three C models chained
module brd_eq_chain_tb;
  import brd_pkg::*;
  import brd_tb_pkg::*;

  localparam int HALF_PERIOD = 5;
  localparam int RESET_CYCLES = 6;
  localparam int CODE_SLOT = 0;
  localparam int DECODE_SLOT = 1;
  localparam int DETECT_SLOT = 0;
  localparam int TRAIN_SLOT = 1;
  localparam int TRAIN_READS = 8;
  localparam int ALIGN_BITS = 1024;
  localparam int DEFAULT_SECTORS = 4;
  localparam real EBN0_CLEAN = 12.0;
  localparam int DEFAULT_SNR = 1700;
  localparam real PW50 = 2.0;
  localparam real JITTER_SHARE = 0.5;
  localparam real PERIOD_SPREAD = 0.002;
  localparam int REPORT_LIMIT = 8;
  localparam int MISMATCH_LIMIT = 40;
  localparam int CYCLES_PER_SECTOR = 50_000;
  localparam int CYCLES_PER_TRAIN_READ = 10_000;
  localparam logic [31:0] CHAIN_LMS = 32'h0000_0801;
  localparam int BANK_AFTER_FIRST_COMMIT = 1;

  // Detector SNR reference: target energy at a peak of 80 LSB
  localparam real TARGET_ENERGY = 2400.0;

  localparam int ADC_W = brd_eq_tb_cfg_pkg::CFG_ADC_W;
  localparam int SAMPLE_W = brd_eq_tb_cfg_pkg::CFG_OUT_W;
  localparam int N_BITS = brd_eq_tb_cfg_pkg::CFG_N_BITS;
  localparam int ADC_BEAT_W = brd_eq_tb_pkg::IN_W;
  localparam int SAMPLE_BEAT_W = brd_eq_tb_pkg::OUT_DATA_W;
  localparam int EQ_BEATS = brd_eq_tb_pkg::SECTOR_BEATS;
  localparam int DETECT_BEATS = brd_det_tb_pkg::SECTOR_BEATS;
  localparam int LINK_W = brd_det_pkg::OUT_DATA_W;
  localparam int TAG_W = brd_eq_pkg::TAG_W;

  logic clk;
  logic rst_n;

  // Equalizer input
  logic eq_s_tvalid;
  logic eq_s_tready;
  logic [ADC_BEAT_W-1:0] eq_s_tdata;
  logic eq_s_tlast;
  logic [TAG_W-1:0] eq_s_tuser;

  // Equalizer to detector, with a gate that inserts idles and stalls. The
  // beats of the training reads are taken by the testbench, the rest by
  // the detector.
  logic eq_m_tvalid;
  logic eq_m_tready;
  logic [SAMPLE_BEAT_W-1:0] eq_m_tdata;
  logic eq_m_tlast;
  logic [TAG_W-1:0] eq_m_tuser;
  logic det_s_tvalid;
  logic det_s_tready;
  logic sample_gate;
  logic to_detector;
  int eq_beats_taken;

  // Detector to decoder, gated the same way
  logic det_m_tvalid;
  logic det_m_tready;
  logic [LINK_W-1:0] det_m_tdata;
  logic det_m_tlast;
  logic [TAG_W-1:0] det_m_tuser;
  logic dec_s_tvalid;
  logic dec_s_tready;
  logic symbol_gate;

  // Decoder output
  logic dec_m_tvalid;
  logic dec_m_tready;
  logic [OUT_W-1:0] dec_m_tdata;
  logic dec_m_tlast;
  logic dec_m_tuser;

  // One APB master, selecting the equalizer or the detector
  logic eq_psel;
  logic det_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [11:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [3:0] apb_pstrb;
  logic [31:0] eq_prdata;
  logic eq_pready;
  logic eq_pslverr;
  logic [31:0] det_prdata;
  logic det_pready;
  logic det_pslverr;
  logic [31:0] dec_prdata;
  logic dec_pready;
  logic dec_pslverr;

  assign det_s_tvalid = eq_m_tvalid && sample_gate && to_detector;
  assign eq_m_tready  = (det_s_tready || !to_detector) && sample_gate;
  assign dec_s_tvalid = det_m_tvalid && symbol_gate;
  assign det_m_tready = dec_s_tready && symbol_gate;

  brd_eq_top #(
      .ADC_W(ADC_W),
      .OUT_W(SAMPLE_W),
      .N_TAPS(brd_eq_tb_cfg_pkg::CFG_N_TAPS),
      .INTERP_TAPS(brd_eq_tb_cfg_pkg::CFG_INTERP_TAPS),
      .N_BITS(N_BITS)
  ) u_eq (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tvalid(eq_s_tvalid),
      .s_axis_tready(eq_s_tready),
      .s_axis_tdata(eq_s_tdata),
      .s_axis_tlast(eq_s_tlast),
      .s_axis_tuser(eq_s_tuser),
      .m_axis_tvalid(eq_m_tvalid),
      .m_axis_tready(eq_m_tready),
      .m_axis_tdata(eq_m_tdata),
      .m_axis_tlast(eq_m_tlast),
      .m_axis_tuser(eq_m_tuser),
      .apb_psel(eq_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_pprot(3'b000),
      .apb_prdata(eq_prdata),
      .apb_pready(eq_pready),
      .apb_pslverr(eq_pslverr)
  );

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
      .s_axis_tdata(eq_m_tdata),
      .s_axis_tlast(eq_m_tlast),
      .s_axis_tuser(eq_m_tuser),
      .m_axis_tvalid(det_m_tvalid),
      .m_axis_tready(det_m_tready),
      .m_axis_tdata(det_m_tdata),
      .m_axis_tlast(det_m_tlast),
      .m_axis_tuser(det_m_tuser),
      .apb_psel(det_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_pprot(3'b000),
      .apb_prdata(det_prdata),
      .apb_pready(det_pready),
      .apb_pslverr(det_pslverr)
  );

  brd_top u_dec (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tvalid(dec_s_tvalid),
      .s_axis_tready(dec_s_tready),
      .s_axis_tdata(det_m_tdata),
      .s_axis_tlast(det_m_tlast),
      .s_axis_tuser(det_m_tuser),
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

  // Expected beats at the two links, each with its read and beat
  typedef struct {
    int read;
    int beat;
    logic [SAMPLE_BEAT_W-1:0] data;
    logic last;
    logic [TAG_W-1:0] tag;
  } sample_beat_t;

  typedef struct {
    int read;
    int beat;
    logic [LINK_W-1:0] data;
    logic last;
    logic [TAG_W-1:0] tag;
  } symbol_beat_t;

  int seed;
  int sectors;
  int reads;
  int snr_centi_db;
  int idle_pct;
  int stall_pct;
  int reload_read;
  brd_eq_tb_pkg::brd_eq_tb_rng rng;
  brd_tb_scoreboard scoreboard;
  logic [ADC_BEAT_W-1:0] source_beats[$];
  logic source_last[$];
  logic [TAG_W-1:0] source_tags[$];
  sample_beat_t sample_expected[$];
  symbol_beat_t symbol_expected[$];
  int sample_errors;
  int symbol_errors;
  bit running = 1'b0;

  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  longint cycle;
  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  function automatic void test_fail(input string reason);
    $display("TEST FAILED: %s (eq chain seed %0d cycle %0d)", reason, seed, cycle);
    $fatal(1, "TEST FAILED");
  endfunction

  always @(posedge clk) begin
    if (running && cycle > longint'(sectors + 1) * CYCLES_PER_SECTOR +
                           longint'(TRAIN_READS) * CYCLES_PER_TRAIN_READ)
      test_fail("watchdog");
  end

  assign to_detector = eq_beats_taken >= TRAIN_READS * EQ_BEATS;

  initial eq_beats_taken = 0;
  always @(posedge clk)
    if (eq_m_tvalid === 1'b1 && eq_m_tready === 1'b1) eq_beats_taken <= eq_beats_taken + 1;

  // Mismatch reports name the block, read, beat and the model it disagreed with
  function automatic void link_mismatch(input string block, input int read, input int beat,
                                        input string field, input string want, input string seen,
                                        inout int errors);
    errors++;
    if (errors <= REPORT_LIMIT)
      $display("MISMATCH %s read %0d beat %0d %s cycle %0d: expected %s seen %s (%s model)", block,
               read, beat, field, cycle, want, seen, block);
  endfunction

  // ADC source with random idles. The first beat of the reload read waits
  // for its COEF_LOAD, so that the read before it never takes the load.
  int source_read;
  int first_beats_taken;
  bit source_at_first;
  bit reload_written;
  initial begin
    eq_s_tvalid = 1'b0;
    eq_s_tdata = '0;
    eq_s_tlast = 1'b0;
    eq_s_tuser = '0;
    source_read = 0;
    first_beats_taken = 0;
    source_at_first = 1'b1;
    wait (running);
    forever begin
      @(posedge clk);
      if (eq_s_tvalid && eq_s_tready) begin
        if (source_at_first) first_beats_taken++;
        source_at_first = source_last[0];
        if (source_last[0]) begin
          void'(source_tags.pop_front());
          source_read++;
        end
        void'(source_beats.pop_front());
        void'(source_last.pop_front());
      end
      if (!eq_s_tvalid || eq_s_tready) begin
        if (source_beats.size() == 0 || rng.percent(idle_pct) ||
            (source_at_first && source_read == reload_read && !reload_written)) begin
          eq_s_tvalid <= 1'b0;
        end else begin
          eq_s_tvalid <= 1'b1;
          eq_s_tdata  <= source_beats[0];
          eq_s_tlast  <= source_last[0];
          eq_s_tuser  <= source_tags[0];
        end
      end
    end
  end

  // The MMSE set again, into the middle read, after LMS has moved the live
  // set for a few reads
  initial begin
    wait (running);
    wait (first_beats_taken == reload_read);
    apb_write(1'b1, brd_eq_pkg::REG_CTRL, 32'h1);
    reload_written = 1'b1;
  end

  // Link gates. A gate closes only while its link offers nothing that
  // waits, so tvalid is never withdrawn at the next block's input.
  initial begin
    sample_gate = 1'b0;
    symbol_gate = 1'b0;
    dec_m_tready = 1'b0;
    wait (running);
    forever begin
      @(posedge clk);
      if (!(det_s_tvalid && !det_s_tready)) sample_gate <= !rng.percent(stall_pct);
      if (!(dec_s_tvalid && !dec_s_tready)) symbol_gate <= !rng.percent(stall_pct);
      dec_m_tready <= !rng.percent(stall_pct);
    end
  end

  // One accepted link beat against its expected beat
  function automatic void check_link(input string block, input bit any_expected, input int read,
                                     input int beat, input logic [LINK_W-1:0] want_data,
                                     input logic [LINK_W-1:0] seen_data, input logic want_last,
                                     input logic seen_last, input logic [TAG_W-1:0] want_tag,
                                     input logic [TAG_W-1:0] seen_tag, inout int errors);
    if (!any_expected) begin
      link_mismatch(block, -1, -1, "beat", "none", "a beat", errors);
      return;
    end
    if (seen_data !== want_data)
      link_mismatch(block, read, beat, "tdata", $sformatf("0x%0h", want_data),
                    $sformatf("0x%0h", seen_data), errors);
    if (seen_last !== want_last)
      link_mismatch(block, read, beat, "tlast", $sformatf("%b", want_last),
                    $sformatf("%b", seen_last), errors);
    if (seen_tag !== want_tag)
      link_mismatch(block, read, beat, "tuser", $sformatf("0x%04h", want_tag),
                    $sformatf("0x%04h", seen_tag), errors);
  endfunction

  // Link monitors and the decoder scoreboard
  initial begin
    sample_beat_t sample;
    symbol_beat_t symbol;
    sample_errors = 0;
    symbol_errors = 0;
    sample.read = -1;
    symbol.read = -1;
    wait (running);
    forever begin
      @(posedge clk);
      if (eq_m_tvalid === 1'b1 && eq_m_tready === 1'b1) begin
        if (sample_expected.size() != 0) sample = sample_expected.pop_front();
        check_link("equalizer", sample.read >= 0, sample.read, sample.beat, LINK_W'(sample.data),
                   LINK_W'(eq_m_tdata), sample.last, eq_m_tlast, sample.tag, eq_m_tuser,
                   sample_errors);
        sample.read = -1;
      end
      if (dec_s_tvalid === 1'b1 && dec_s_tready === 1'b1) begin
        if (symbol_expected.size() != 0) symbol = symbol_expected.pop_front();
        check_link("detector", symbol.read >= 0, symbol.read, symbol.beat, symbol.data, det_m_tdata,
                   symbol.last, det_m_tlast, symbol.tag, det_m_tuser, symbol_errors);
        symbol.read = -1;
      end
      if (dec_m_tvalid === 1'b1 && dec_m_tready === 1'b1)
        scoreboard.check_beat(dec_m_tdata, dec_m_tlast, dec_m_tuser, cycle);
    end
  end

  // APB
  task automatic apb_access(input bit to_eq, input bit write, input logic [11:0] address,
                            input logic [31:0] wdata, output logic [31:0] rdata,
                            output logic error);
    @(posedge clk);
    eq_psel <= to_eq;
    det_psel <= !to_eq;
    apb_penable <= 1'b0;
    apb_pwrite <= write;
    apb_paddr <= address;
    apb_pwdata <= wdata;
    apb_pstrb <= write ? 4'hF : 4'h0;
    @(posedge clk);
    apb_penable <= 1'b1;
    @(posedge clk);
    while ((to_eq ? eq_pready : det_pready) !== 1'b1) @(posedge clk);
    rdata = to_eq ? eq_prdata : det_prdata;
    error = to_eq ? eq_pslverr : det_pslverr;
    eq_psel <= 1'b0;
    det_psel <= 1'b0;
    apb_penable <= 1'b0;
  endtask

  task automatic apb_write(input bit to_eq, input logic [11:0] address, input logic [31:0] wdata);
    logic [31:0] unused_rdata;
    logic error;
    apb_access(to_eq, 1'b1, address, wdata, unused_rdata, error);
    if (error !== 1'b0)
      test_fail($sformatf("%s refused a write of 0x%03h", to_eq ? "equalizer" : "detector",
                          address));
  endtask

  // Equalizer registers by the port and in the model alike
  task automatic eq_write(input logic [11:0] address, input logic [31:0] wdata);
    if (brd_eq_tb_pkg::brd_eq_dpi_write(int'(address), int'(wdata), 4'hF) != 0)
      test_fail($sformatf("equalizer model refused a write of 0x%03h", address));
    apb_write(1'b1, address, wdata);
  endtask

  task automatic eq_check(input logic [11:0] address);
    logic [31:0] rdata;
    logic error;
    int want;
    void'(brd_eq_tb_pkg::brd_eq_dpi_read(int'(address), want));
    apb_access(1'b1, 1'b0, address, '0, rdata, error);
    if (error !== 1'b0 || rdata !== 32'(want))
      link_mismatch("equalizer", -1, -1, $sformatf("register 0x%03h", address),
                    $sformatf("0x%08h", want), $sformatf("0x%08h", rdata), sample_errors);
  endtask

  // A codeword of the decoder's code, from a clean sector of its model
  function automatic void make_codeword(input int codeword_seed, output int symbols[]);
    int iterations;
    int converged;
    int unsatisfied;
    int changed;
    int retry;
    int length_error;
    if (brd_model_build(CODE_SLOT, BRD_SECTOR_AWGN, codeword_seed, EBN0_CLEAN, 2.0, 0, 0) != 0)
      test_fail("decoder model refused the codeword slot");
    brd_model_set_framing(CODE_SLOT, BEATS_IN, 0);
    if (brd_model_decode(CODE_SLOT, DEFAULT_OFFSET, DEFAULT_LIMIT, 0, DEFAULT_RETRY_OFFSET,
                         DEFAULT_RETRY_LIMIT, 0) < 0)
      test_fail("decoder model failed on the codeword slot");
    brd_model_result(CODE_SLOT, iterations, converged, unsatisfied, changed, retry, length_error);
    if (converged == 0 || unsatisfied != 0) test_fail("no codeword from the decoder model");
    symbols = new[N];
    foreach (symbols[n]) symbols[n] = brd_model_hd(CODE_SLOT, n);
  endfunction

  function automatic void codeword_bits(input int symbols[], output bit data[]);
    data = new[N_BITS];
    foreach (data[k]) data[k] = 1'((symbols[k/4] >> (k % 4)) & 1);
  endfunction

  // Target 20, 40, 20 of the written bits
  function automatic real target_value(input bit data[], input int k);
    int level[3];
    for (int d = 0; d < 3; d++) level[d] = 2 * int'(data[k-d]) - 1;
    return 20.0 * level[0] + 40.0 * level[1] + 20.0 * level[2];
  endfunction

  // Writes the data bits through the equalizer model's channel and runs the
  // read, queueing its ADC beats and expected samples. With no bits given
  // the channel writes random ones, which come back in data.
  function automatic void equalize_read(input int read, input int read_seed,
                                        input logic [TAG_W-1:0] tag, inout bit data[]);
    int adc_beats;
    int out_beats;
    int samples[8];
    int outcome[brd_eq_tb_pkg::BRD_EQ_OUT_WORDS];
    int last;
    int out_tag;
    real period;
    real error_sum;
    bit given;
    logic [ADC_BEAT_W-1:0] adc_beat;
    sample_beat_t expected;

    given = data.size() != 0;
    if (given && data.size() != N_BITS) test_fail("data bits of another length");
    if (given)
      foreach (data[k])
        if (brd_eq_tb_pkg::brd_eq_dpi_set_bit(read, k, int'(data[k])) != 0)
          test_fail("equalizer model took no data bits");
    period = 1.0 + PERIOD_SPREAD * (real'(rng.range(-1000, 1000)) / 1000.0);
    adc_beats = brd_eq_tb_pkg::brd_eq_dpi_channel(read, read_seed, period, PW50,
                                                  real'(snr_centi_db) / 100.0, JITTER_SHARE, -1,
                                                  N_BITS, brd_eq_tb_pkg::TAIL_BITS, 0, 1);
    if (adc_beats < 1) test_fail("equalizer channel refused the read");
    if (!given) data = new[N_BITS];
    foreach (data[k]) begin
      int written;
      written = brd_eq_tb_pkg::brd_eq_dpi_bit(read, k);
      if (given ? written != int'(data[k]) : written != 0 && written != 1)
        test_fail($sformatf("equalizer channel wrote another data bit %0d", k));
      data[k] = 1'(written);
    end

    for (int b = 0; b < adc_beats; b++) begin
      void'(brd_eq_tb_pkg::brd_eq_dpi_adc_beat(read, b, samples));
      foreach (samples[i]) adc_beat[ADC_W*i+:ADC_W] = ADC_W'(samples[i]);
      source_beats.push_back(adc_beat);
      source_last.push_back(b == adc_beats - 1);
    end
    source_tags.push_back(tag);

    // Registers do not change while reads run, so every read can be run
    // in order before its first beat is offered
    if (brd_eq_tb_pkg::brd_eq_dpi_start(read, int'(tag)) != 0)
      test_fail("equalizer model refused the start");
    out_beats = brd_eq_tb_pkg::brd_eq_dpi_run(read, adc_beats, 0);
    brd_eq_tb_pkg::brd_eq_dpi_outcome(read, outcome);
    if (outcome[brd_eq_tb_pkg::BRD_EQ_OUT_FOUND] != 1 || out_beats != EQ_BEATS)
      test_fail($sformatf("equalizer model gave read %0d (T %f) %0d beats, mark found %0d", read,
                          period, out_beats, outcome[brd_eq_tb_pkg::BRD_EQ_OUT_FOUND]));

    error_sum = 0.0;
    for (int b = 0; b < out_beats; b++) begin
      void'(brd_eq_tb_pkg::brd_eq_dpi_out_beat(read, b, samples, last, out_tag));
      expected.read = read;
      expected.beat = b;
      foreach (samples[i]) expected.data[SAMPLE_W*i+:SAMPLE_W] = SAMPLE_W'(samples[i]);
      expected.last = last != 0;
      expected.tag = TAG_W'(out_tag);
      sample_expected.push_back(expected);

      foreach (samples[i])
        if (8 * b + i >= 2)
          error_sum += (real'(samples[i]) - target_value(data, 8 * b + i)) ** 2;
    end
    $display("read %0d seed %0d T %f: mark beat %0d, k_end %0d, SNR at the detector %.2f dB", read,
             read_seed, period, outcome[brd_eq_tb_pkg::BRD_EQ_OUT_MARK_BEAT],
             outcome[brd_eq_tb_pkg::BRD_EQ_OUT_K_END],
             10.0 * $log10(TARGET_ENERGY * (N_BITS - 2) / error_sum));
  endfunction

  // Equalized sample k of a read, as the model expects it on the link
  function automatic int model_sample(input int read, input int k);
    logic [SAMPLE_W-1:0] sample;
    sample = sample_expected[EQ_BEATS*read+k/8].data[SAMPLE_W*(k%8)+:SAMPLE_W];
    return brd_eq_tb_pkg::sign_extend(32'(sample), SAMPLE_W);
  endfunction

  // A read whose mark was found at the wrong bit, or which slipped, fits its
  // written bits better at a shift of one or two bits at one of its ends
  function automatic bit locked_at_right_bit(input int read, input bit data[]);
    int first[2];
    real error[5];
    first[0] = 4;
    first[1] = N_BITS - 2 - ALIGN_BITS;
    foreach (first[w]) begin
      error = '{default: 0.0};
      for (int k = first[w]; k < first[w] + ALIGN_BITS; k++)
        for (int shift = -2; shift <= 2; shift++)
          error[shift+2] += (real'(model_sample(read, k)) - target_value(data, k + shift)) ** 2;
      for (int shift = -2; shift <= 2; shift++)
        if (shift != 0 && error[shift+2] <= error[2]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Detector tables from the equalized samples of the training reads that
  // locked at the right bit. Returns how many trained.
  function automatic int train_detector(input bit data[][]);
    int trained;
    trained = 0;
    for (int read = 0; read < TRAIN_READS; read++) begin
      if (!locked_at_right_bit(read, data[read])) begin
        $display("training read %0d fits its bits better at another shift and is left out",
                 read);
        continue;
      end
      for (int k = 0; k < N_BITS; k++) begin
        brd_det_tb_pkg::brd_det_dpi_set_sample(TRAIN_SLOT + trained, k, model_sample(read, k));
        brd_det_tb_pkg::brd_det_dpi_set_bit(TRAIN_SLOT + trained, k, int'(data[read][k]));
      end
      trained++;
    end
    if (trained == 0) test_fail("no training read locked at the right bit");
    if (brd_det_tb_pkg::brd_det_dpi_train_slots(brd_det_tb_pkg::MODEL_SET_TRAINED, TRAIN_SLOT,
                                                trained, N_BITS) != 0)
      test_fail("detector training failed");
    return trained;
  endfunction

  // Detects the equalized samples with the committed set and decodes the
  // symbols, queueing the link beats and the decoder's sector
  function automatic void detect_and_decode(input int read, input int read_seed,
                                            input logic [TAG_W-1:0] tag, input int symbols[]);
    brd_tb_sector sector;
    int words[6];
    int hd;
    int rel[15];
    int symbol_errors;
    symbol_beat_t expected;

    for (int k = 0; k < N_BITS; k++)
      brd_det_tb_pkg::brd_det_dpi_set_sample(DETECT_SLOT, k, model_sample(read, k));
    if (brd_det_tb_pkg::brd_det_dpi_detect(
            DETECT_SLOT, brd_det_tb_pkg::MODEL_SET_BANK + BANK_AFTER_FIRST_COMMIT, N_BITS
        ) != DETECT_BEATS)
      test_fail("detector model refused the read");
    for (int b = 0; b < DETECT_BEATS; b++) begin
      brd_det_tb_pkg::brd_det_dpi_beat(DETECT_SLOT, b, words);
      for (int i = 0; i < 6; i++) expected.data[32*i+:32] = words[i];
      expected.read = read;
      expected.beat = b;
      expected.last = b == DETECT_BEATS - 1;
      expected.tag = tag;
      symbol_expected.push_back(expected);
    end

    if (brd_model_build(DECODE_SLOT, BRD_SECTOR_AWGN, read_seed, EBN0_CLEAN, 2.0, 0, 0) != 0)
      test_fail("decoder model refused a slot");
    symbol_errors = 0;
    for (int n = 0; n < N; n++) begin
      brd_det_tb_pkg::brd_det_dpi_symbol(DETECT_SLOT, n, hd, rel);
      brd_model_set_symbol(DECODE_SLOT, n, hd, rel);
      if (hd != symbols[n]) symbol_errors++;
    end
    sector = new();
    sector.index = read;
    sector.kind_name = "eq chain";
    sector.seed = read_seed;
    sector.tag = tag;
    if (model_expect(sector, DECODE_SLOT) != 0) test_fail("decoder model failed");
    $display("read %0d: %0d symbol errors at the detector model, decoder model iterations %0d converged %0d",
             read, symbol_errors, sector.status.iterations, sector.status.converged);
    scoreboard.push(sector);
  endfunction

  initial begin
    brd_det_tb_pkg::param_words_t words;
    logic [31:0] status;
    logic status_error;
    int coef[brd_eq_tb_pkg::BRD_EQ_TAPS_MAX];
    int codewords[][];
    bit data[][];
    int read_seeds[];
    logic [TAG_W-1:0] tags[];
    int trained;
    int converged;

    rst_n = 1'b1;
    eq_psel = 1'b0;
    det_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    #1 rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("SECTORS=%d", sectors)) sectors = DEFAULT_SECTORS;
    if (!$value$plusargs("SNR=%d", snr_centi_db)) snr_centi_db = DEFAULT_SNR;
    if (!$value$plusargs("IDLE_PCT=%d", idle_pct)) idle_pct = 10;
    if (!$value$plusargs("STALL_PCT=%d", stall_pct)) stall_pct = 20;
    rng = new(longint'(seed) * 7 + 3);
    reads = TRAIN_READS + sectors;
    reload_read = TRAIN_READS + sectors / 2;
    reload_written = 1'b0;
    scoreboard = new($sformatf("decoder (decoder model) seed %0d", seed));
    if (sectors < 1 || reads > brd_eq_tb_pkg::BRD_EQ_SLOTS)
      test_fail($sformatf("%0d sectors, the model holds 1 to %0d after %0d training reads",
                          sectors, brd_eq_tb_pkg::BRD_EQ_SLOTS - TRAIN_READS, TRAIN_READS));

    // Models at the shipped sizes
    if (N_BITS != brd_det_tb_cfg_pkg::CFG_N_BITS || DETECT_BEATS != BEATS_IN ||
        SAMPLE_W != brd_det_tb_cfg_pkg::CFG_SAMPLE_W || LINK_W != 192)
      test_fail("the three blocks differ in sector size or width");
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
    if (brd_eq_tb_pkg::brd_eq_dpi_open(ADC_W, SAMPLE_W, brd_eq_tb_cfg_pkg::CFG_N_TAPS,
                                       brd_eq_tb_cfg_pkg::CFG_INTERP_TAPS, N_BITS) != 0)
      test_fail("equalizer model refused the configuration");
    if (brd_eq_tb_pkg::brd_eq_dpi_mmse(PW50, real'(snr_centi_db) / 100.0, JITTER_SHARE, coef) != 0)
      test_fail("equalizer model gave no MMSE coefficients");
    $display("eq chain seed %0d SNR %0d training reads %0d sectors %0d idle %0d%% stall %0d%%",
             seed, snr_centi_db, TRAIN_READS, sectors, idle_pct, stall_pct);

    repeat (RESET_CYCLES) @(posedge clk);
    #2 rst_n = 1'b1;
    repeat (3) @(posedge clk);

    // Equalizer set-up: LMS on, and the MMSE set of this SNR loaded into
    // the first read
    eq_write(brd_eq_pkg::REG_LMS, CHAIN_LMS);
    for (int i = 0; i < brd_eq_tb_cfg_pkg::CFG_N_TAPS; i++)
      eq_write(brd_eq_pkg::REG_COEF + 12'(4 * i), 32'(coef[i]) & 32'h3FF);
    eq_write(brd_eq_pkg::REG_CTRL, 32'h1);

    // Reads through the equalizer model, all before the first beat. The
    // training reads of random data come first, then the codewords.
    codewords = new[reads];
    data = new[reads];
    read_seeds = new[reads];
    tags = new[reads];
    for (int read = 0; read < reads; read++) begin
      read_seeds[read] = seed * 100 + read;
      tags[read] = TAG_W'(rng.next());
      if (read == reload_read &&
          brd_eq_tb_pkg::brd_eq_dpi_write(int'(brd_eq_pkg::REG_CTRL), 1, 4'hF) != 0)
        test_fail("equalizer model refused the second COEF_LOAD");
      if (read >= TRAIN_READS) begin
        make_codeword(read_seeds[read], codewords[read]);
        codeword_bits(codewords[read], data[read]);
      end
      equalize_read(read, read_seeds[read], tags[read], data[read]);
    end

    trained = train_detector(data);
    $display("detector trained on the equalized samples of %0d of %0d training reads", trained,
             TRAIN_READS);
    foreach (words[i]) begin
      words[i] = brd_det_tb_pkg::brd_det_dpi_param_read(brd_det_tb_pkg::MODEL_SET_TRAINED,
                                                        brd_det_tb_pkg::param_address(i));
      brd_det_tb_pkg::brd_det_dpi_param_word(
          brd_det_tb_pkg::MODEL_SET_BANK + BANK_AFTER_FIRST_COMMIT,
          brd_det_tb_pkg::param_address(i), words[i]);
    end
    for (int read = TRAIN_READS; read < reads; read++)
      detect_and_decode(read, read_seeds[read], tags[read], codewords[read]);

    // Detector set committed into bank 1
    foreach (words[i]) apb_write(1'b0, brd_det_tb_pkg::param_address(i), words[i]);
    apb_write(1'b0, brd_det_pkg::REG_CTRL, 32'h1);
    do apb_access(1'b0, 1'b0, brd_det_pkg::REG_STATUS, '0, status, status_error);
    while (status[0] === 1'b1);
    if (status[1] !== 1'(BANK_AFTER_FIRST_COMMIT)) test_fail("the commit went to another bank");

    running = 1'b1;
    while (!scoreboard.empty() && scoreboard.error_count <= MISMATCH_LIMIT &&
           sample_errors + symbol_errors <= MISMATCH_LIMIT)
      @(posedge clk);
    repeat (10) @(posedge clk);

    // Read-back of the last read and the counters, once the streams match
    if (sample_errors + symbol_errors == 0 && scoreboard.empty()) begin
      brd_eq_tb_pkg::brd_eq_dpi_read_open(0);
      for (int read = 0; read < reads; read++) begin
        brd_eq_tb_pkg::brd_eq_dpi_latch(read);
        brd_eq_tb_pkg::brd_eq_dpi_count(read);
      end
      eq_check(brd_eq_pkg::REG_READ_COUNT);
      eq_check(brd_eq_pkg::REG_SYNC_MISS_COUNT);
      eq_check(brd_eq_pkg::REG_FINAL_T);
      eq_check(brd_eq_pkg::REG_ZPS_PHASE);
      for (int i = 0; i < brd_eq_tb_cfg_pkg::CFG_N_TAPS; i++)
        eq_check(brd_eq_pkg::REG_COEF_LIVE + 12'(4 * i));
    end

    if (sample_errors != 0 || sample_expected.size() != 0)
      test_fail($sformatf("%0d equalizer mismatches, %0d equalizer beats missing", sample_errors,
                          sample_expected.size()));
    if (symbol_errors != 0 || symbol_expected.size() != 0)
      test_fail($sformatf("%0d detector mismatches, %0d detector beats missing", symbol_errors,
                          symbol_expected.size()));
    if (scoreboard.error_count != 0 || !scoreboard.empty())
      test_fail($sformatf("%0d decoder mismatches", scoreboard.error_count));
    converged = scoreboard.sectors_done - scoreboard.failures_seen;
    $display("%0d sectors through the three blocks, %0d converged, %0d cycles", sectors, converged,
             cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
