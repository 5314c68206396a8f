// Netlist of brd_eq_top from unknown values: control outputs after reset
module brd_eq_gls_x_tb;
  import brd_eq_pkg::*;
  import brd_eq_tb_cfg_pkg::*;

  localparam int HALF_PERIOD = 5;
  localparam int RESET_CYCLES = 8;
  localparam int IN_W = SAMPLES_PER_BEAT * CFG_ADC_W;
  localparam int OUT_W = SAMPLES_PER_BEAT * CFG_OUT_W;
  localparam int READ_BEATS = 20;
  localparam logic [TAG_W-1:0] READ_TAG = 16'h5A3C;
  localparam logic [31:0] LMS_VALUE = 32'h0000_0801;
  localparam int CYCLE_LIMIT = 20_000;
  localparam int REPORT_LIMIT = 10;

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
      .*
  );

  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  // The synchronizer releases the block on the second rising edge after
  // rst_n rises, and out_of_reset is high from the cycle after that edge
  logic [1:0] release_edges;
  logic out_of_reset;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) release_edges <= 2'b00;
    else release_edges <= {release_edges[0], 1'b1};
  end
  assign out_of_reset = release_edges[1];

  // Counts of the checks, filled in by the monitor below
  int cycle;
  int checked_cycles;
  int unknown_control_cycles;
  int reset_faults;
  int unknown_data_beats;
  int first_unknown_bits;
  int beats_out;
  int sectors_out;
  int tag_faults;
  bit input_ready_seen;
  bit apb_ready_seen;
  logic [31:0] apb_rdata_seen;
  logic apb_error_seen;

  task automatic report(input string text);
    if (unknown_control_cycles + reset_faults + unknown_data_beats + tag_faults <= REPORT_LIMIT)
      $display("ERROR: cycle %0d: %s", cycle, text);
  endtask

  // Outputs are sampled mid-cycle. The stimulus reads the handshakes as seen
  // there, ahead of the edge that takes them.
  initial begin
    cycle = 0;
    checked_cycles = 0;
    unknown_control_cycles = 0;
    reset_faults = 0;
    unknown_data_beats = 0;
    first_unknown_bits = 0;
    beats_out = 0;
    sectors_out = 0;
    tag_faults = 0;
    forever begin
      @(negedge clk);
      cycle++;
      input_ready_seen = s_axis_tready === 1'b1;
      apb_ready_seen   = apb_pready === 1'b1;
      apb_rdata_seen   = apb_prdata;
      apb_error_seen   = apb_pslverr;
      if (out_of_reset) begin
        checked_cycles++;
        if (checked_cycles == 1) first_unknown_bits = $countbits(m_axis_tdata, 1'bx, 1'bz);
        // tlast and tuser come from the output queue's head, which has no
        // reset, so they are checked only with tvalid like the samples
        if ($isunknown({s_axis_tready, m_axis_tvalid, apb_pready, apb_pslverr}) ||
            (m_axis_tvalid === 1'b1 && $isunknown({m_axis_tlast, m_axis_tuser}))) begin
          unknown_control_cycles++;
          report($sformatf(
                 "unknown control, tready %b tvalid %b tlast %b tuser %h pready %b pslverr %b",
                 s_axis_tready,
                 m_axis_tvalid,
                 m_axis_tlast,
                 m_axis_tuser,
                 apb_pready,
                 apb_pslverr
                 ));
        end
        if (m_axis_tvalid === 1'b1 && m_axis_tready === 1'b1) begin
          beats_out++;
          if ($isunknown(m_axis_tdata)) begin
            unknown_data_beats++;
            report($sformatf("output beat %0d has unknown samples", beats_out));
          end
          if (m_axis_tuser !== READ_TAG) begin
            tag_faults++;
            report($sformatf("output beat %0d has tag %h", beats_out, m_axis_tuser));
          end
          if (m_axis_tlast === 1'b1) sectors_out++;
        end
      end else if (cycle > 1 && {s_axis_tready, m_axis_tvalid, apb_pready} !== 3'b000) begin
        reset_faults++;
        report($sformatf(
               "in reset, tready %b tvalid %b pready %b", s_axis_tready, m_axis_tvalid, apb_pready
               ));
      end
    end
  end

  task automatic finish_run(input string reason);
    $display(
        "%0d cycles after reset checked, %0d output beats, %0d unknown bits of m_axis_tdata in the first",
        checked_cycles, beats_out, first_unknown_bits);
    if (reason == "" && unknown_control_cycles + reset_faults + unknown_data_beats + tag_faults != 0)
      reason = $sformatf(
          "%0d cycles with unknown controls, %0d in reset not low, %0d beats with unknown samples, %0d with a wrong tag",
          unknown_control_cycles,
          reset_faults,
          unknown_data_beats,
          tag_faults
      );
    if (reason == "" && sectors_out != 1) reason = $sformatf("%0d sectors for one read", sectors_out);
    // The output samples have no reset. Known samples right after reset
    // would mean that the run did not start from unknown values.
    if (reason == "" && first_unknown_bits == 0)
      reason = "m_axis_tdata known after reset, so the run did not start from unknown values";
    if (reason != "") begin
      $display("TEST FAILED: %s at cycle %0d", reason, cycle);
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  endtask

  task automatic wait_cycle();
    @(posedge clk);
    if (cycle > CYCLE_LIMIT) finish_run($sformatf("watchdog after %0d cycles", CYCLE_LIMIT));
  endtask

  // One APB transfer from the edge it is called on, with the read data
  task automatic apb_transfer(input bit write, input logic [11:0] address, input logic [31:0] wdata,
                              output logic [31:0] rdata);
    apb_psel <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite <= write;
    apb_paddr <= address;
    apb_pwdata <= wdata;
    apb_pstrb <= write ? 4'hF : 4'h0;
    wait_cycle();
    apb_penable <= 1'b1;
    do begin
      wait_cycle();
    end while (!apb_ready_seen);
    rdata = apb_rdata_seen;
    if (apb_error_seen !== 1'b0)
      finish_run($sformatf("PSLVERR %b on address %h", apb_error_seen, address));
    apb_psel <= 1'b0;
    apb_penable <= 1'b0;
  endtask

  // Reset from time 0 with every input known, an LMS write in the first
  // cycle out of reset, then one short read of random samples with the
  // output always ready. The read ends before its sync window, so it gives
  // one sector of one beat and counts as a sync miss.
  int seed;
  logic [31:0] rdata;
  initial begin
    rst_n = 1'b0;
    {s_axis_tvalid, s_axis_tlast, s_axis_tdata, s_axis_tuser} = '0;
    {apb_psel, apb_penable, apb_pwrite, apb_paddr, apb_pwdata, apb_pstrb, apb_pprot} = '0;
    m_axis_tready = 1'b1;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    repeat (RESET_CYCLES) @(posedge clk);
    #2 rst_n = 1'b1;
    @(posedge clk);
    @(posedge clk);
    apb_transfer(1'b1, REG_LMS, LMS_VALUE, rdata);
    apb_transfer(1'b0, REG_ID, '0, rdata);
    if (rdata !== ID_VALUE) finish_run($sformatf("ID read %h", rdata));

    for (int beat = 0; beat < READ_BEATS; beat++) begin
      s_axis_tvalid <= 1'b1;
      for (int sample = 0; sample < SAMPLES_PER_BEAT; sample++)
        s_axis_tdata[CFG_ADC_W*sample+:CFG_ADC_W] <= CFG_ADC_W'($urandom);
      s_axis_tlast <= beat == READ_BEATS - 1;
      s_axis_tuser <= READ_TAG;
      do begin
        wait_cycle();
      end while (!input_ready_seen);
    end
    s_axis_tvalid <= 1'b0;
    s_axis_tlast  <= 1'b0;

    while (sectors_out == 0) wait_cycle();
    repeat (10) wait_cycle();
    apb_transfer(1'b0, REG_SYNC_MISS_COUNT, '0, rdata);
    if (rdata !== 32'd1) finish_run($sformatf("SYNC_MISS_COUNT read %h", rdata));
    apb_transfer(1'b0, REG_LMS, '0, rdata);
    if (rdata !== LMS_VALUE) finish_run($sformatf("LMS read %h", rdata));
    repeat (10) wait_cycle();
    finish_run("");
  end

endmodule
