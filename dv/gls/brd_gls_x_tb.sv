// Netlist of brd_top from unknown values: control outputs after reset
module brd_gls_x_tb;
  import brd_pkg::*;
  import brd_tb_pkg::*;

  localparam int HALF_PERIOD = 5;
  localparam int RESET_CYCLES = 8;
  localparam int TEST_LIMIT = 2;
  localparam int CYCLE_LIMIT = 20_000;
  localparam int REPORT_LIMIT = 10;

  // Ports
  logic clk, rst_n;
  logic s_axis_tvalid, s_axis_tready, s_axis_tlast;
  logic [ IN_W-1:0] s_axis_tdata;
  logic [TAG_W-1:0] s_axis_tuser;
  logic m_axis_tvalid, m_axis_tready, m_axis_tlast, m_axis_tuser;
  logic [OUT_W-1:0] m_axis_tdata;
  logic apb_psel, apb_penable, apb_pwrite, apb_pready, apb_pslverr;
  logic [11:0] apb_paddr;
  logic [31:0] apb_pwdata, apb_prdata;
  logic [3:0] apb_pstrb;
  logic [2:0] apb_pprot;

  brd_top u_dut (.*);

  // Clock
  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  // The block leaves reset on the second rising edge after rst_n rises, and
  // active is high in every cycle after that edge
  logic [1:0] reset_stage;
  logic active;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_stage <= 2'b00;
    else reset_stage <= {reset_stage[0], 1'b1};
  end
  assign active = reset_stage[1];

  function automatic int count_unknown(input logic [OUT_W-1:0] value);
    int count = 0;
    for (int bit_index = 0; bit_index < OUT_W; bit_index++) count += $isunknown(value[bit_index]);
    return count;
  endfunction

  // Control outputs, checked in the middle of every cycle. The stimulus
  // reads the handshakes as seen there, ahead of the edge that takes them.
  logic input_ready_seen;
  logic apb_ready_seen;
  logic status_seen;
  int unknown_cycles;
  int reset_errors;
  int start_unknown_bits;
  int checked_cycles;
  longint cycle;
  initial begin
    unknown_cycles = 0;
    reset_errors = 0;
    start_unknown_bits = 0;
    checked_cycles = 0;
    cycle = 0;
    forever begin
      @(negedge clk);
      cycle++;
      input_ready_seen = s_axis_tready === 1'b1;
      apb_ready_seen = apb_pready === 1'b1;
      status_seen = m_axis_tvalid === 1'b1 && m_axis_tlast === 1'b1;
      if (active) begin
        checked_cycles++;
        if (checked_cycles == 1) start_unknown_bits = count_unknown(m_axis_tdata);
        if ($isunknown(
                {s_axis_tready, m_axis_tvalid, m_axis_tlast, m_axis_tuser, apb_pready, apb_pslverr}
            )) begin
          unknown_cycles++;
          if (unknown_cycles <= REPORT_LIMIT)
            $display(
                "ERROR: cycle %0d: tready tvalid tlast tuser pready pslverr %b%b%b%b%b%b",
                checked_cycles,
                s_axis_tready,
                m_axis_tvalid,
                m_axis_tlast,
                m_axis_tuser,
                apb_pready,
                apb_pslverr
            );
        end
      end else if (rst_n === 1'b0 && cycle > 1 &&
                   {s_axis_tready, m_axis_tvalid, apb_pready} !== 3'b000) begin
        reset_errors++;
        if (reset_errors <= REPORT_LIMIT)
          $display(
              "ERROR: cycle %0d in reset: s_axis_tready %b m_axis_tvalid %b apb_pready %b",
              cycle,
              s_axis_tready,
              m_axis_tvalid,
              apb_pready
          );
      end
    end
  end

  // One APB transfer from the edge it is called on
  task automatic apb_access(input bit write, input logic [11:0] address, input logic [31:0] wdata);
    apb_psel <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite <= write;
    apb_paddr <= address;
    apb_pwdata <= wdata;
    apb_pstrb <= write ? 4'hF : 4'h0;
    @(posedge clk);
    apb_penable <= 1'b1;
    @(posedge clk);
    while (!apb_ready_seen) begin
      if (cycle > CYCLE_LIMIT) finish_run("APB access never completed");
      @(posedge clk);
    end
    apb_psel <= 1'b0;
    apb_penable <= 1'b0;
  endtask

  // A data register with no reset shows that the run started from unknown
  // values, so a netlist that starts from zero fails rather than passes.
  task automatic finish_run(input string reason);
    $display("%0d cycles after reset checked, %0d unknown bits of m_axis_tdata in the first",
             checked_cycles, start_unknown_bits);
    if (reason == "" && (unknown_cycles != 0 || reset_errors != 0))
      reason = $sformatf(
          "%0d cycles with unknown controls after reset, %0d in reset not low",
          unknown_cycles,
          reset_errors
      );
    if (reason == "" && start_unknown_bits == 0)
      reason = "m_axis_tdata known after reset, so the run did not start from unknown values";
    if (reason != "") begin
      $display("TEST FAILED: %s at cycle %0d", reason, cycle);
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  endtask

  // Reset from time 0 with every input known, an APB write in the first
  // cycle out of reset, then one sector of random symbols through the block
  int seed;
  initial begin
    rst_n = 1'b0;
    s_axis_tvalid = 1'b0;
    s_axis_tdata = '0;
    s_axis_tlast = 1'b0;
    s_axis_tuser = '0;
    m_axis_tready = 1'b1;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    apb_pprot = '0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    repeat (RESET_CYCLES) @(posedge clk);
    #2 rst_n = 1'b1;
    @(posedge clk);
    @(posedge clk);
    apb_access(1'b1, REG_LIMIT, TEST_LIMIT);

    for (int beat = 0; beat < BEATS_IN; beat++) begin
      s_axis_tvalid <= 1'b1;
      for (int word = 0; word < IN_W / 32; word++) s_axis_tdata[32*word+:32] <= $urandom;
      s_axis_tlast <= beat == BEATS_IN - 1;
      s_axis_tuser <= beat == 0 ? TAG_W'(seed) : '0;
      @(posedge clk);
      while (!input_ready_seen) begin
        if (cycle > CYCLE_LIMIT) finish_run("input beat never accepted");
        @(posedge clk);
      end
    end
    s_axis_tvalid <= 1'b0;
    s_axis_tlast  <= 1'b0;

    while (!status_seen) begin
      if (cycle > CYCLE_LIMIT) finish_run("no status beat");
      @(posedge clk);
    end
    @(posedge clk);
    apb_access(1'b0, REG_SECTOR_COUNT, '0);
    repeat (10) @(posedge clk);
    finish_run("");
  end

endmodule
