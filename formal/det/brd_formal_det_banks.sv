// Parameter bank proof of brd_det_regs with the windows of the detector
// modelled by bank
module brd_formal_det_banks
  import brd_det_pkg::*;
  import brd_det_formal_cfg_pkg::*;
(
    input logic        clk,
    input logic        apb_psel,
    input logic        apb_penable,
    input logic        apb_pwrite,
    input logic [11:0] apb_paddr,
    input logic [31:0] apb_pwdata,
    input logic [ 3:0] apb_pstrb,
    input logic [ 2:0] apb_pprot,
    input logic        window_open,
    input logic        sector_first,
    input logic        sector_end,
    input logic        window_leave,
    input logic        window_leave_bank
);

  // At most two windows in each sample slot and output slot, and one for
  // every entry of the merge queue
  localparam int MAX_FLIGHT = 4 * E + 4;
  localparam int FLIGHT_W = $clog2(MAX_FLIGHT + 1);
  localparam int PARAM_W = $bits(brd_det_params_t);
  localparam int PARAM_BIT_W = $clog2(PARAM_W);

  // Reset in the first cycle only
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  logic apb_pready;

  // APB4 access rules
  brd_formal_det_apb u_apb (
      .clk        (clk),
      .started    (started),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_paddr  (apb_paddr),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_pready (apb_pready)
  );

  // Windows of the detector. A sector opens its first window on the active
  // bank and the rest on the same bank. The newest window of an open sector
  // stays in flight until the next one opens or the sector ends, because it
  // closes only then. Windows may leave in any order here, which covers the
  // order in which they really leave.
  logic sector_open_q;
  logic sector_bank_q;
  logic active_bank;
  logic open_bank;
  logic leave_bank;
  logic sector_done_q;
  logic [1:0][FLIGHT_W-1:0] flight_q;
  logic [1:0] keep;

  assign active_bank = u_regs.regs_in_active_bank;
  assign open_bank = sector_first ? active_bank : sector_bank_q;
  assign leave_bank = window_leave_bank;

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      keep[bank] = sector_open_q && sector_bank_q == 1'(bank) && !window_open && !sector_end;
    end
    m_first_window : assume (sector_first == (window_open && !sector_open_q));
    m_sector_end : assume (!sector_end || sector_open_q || sector_first);
    m_window_fits :
    assume (!window_open || int'(flight_q[0]) + int'(flight_q[1]) < MAX_FLIGHT);
    m_window_leaves : assume (!window_leave || flight_q[leave_bank] > FLIGHT_W'(keep[leave_bank]));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sector_open_q <= 1'b0;
      sector_bank_q <= 1'b0;
      sector_done_q <= 1'b0;
      flight_q <= '0;
    end else begin
      if (sector_first) begin
        sector_bank_q <= active_bank;
      end
      if (sector_end) begin
        sector_open_q <= 1'b0;
      end else if (sector_first) begin
        sector_open_q <= 1'b1;
      end
      sector_done_q <= sector_end;
      for (int bank = 0; bank < 2; bank++) begin
        flight_q[bank] <= flight_q[bank] + FLIGHT_W'(window_open && open_bank == 1'(bank)) -
            FLIGHT_W'(window_leave && leave_bank == 1'(bank));
      end
    end
  end

  // Unit under proof
  logic [31:0] apb_prdata;
  logic apb_pslverr;
  brd_det_params_t regs_engine_params[2];
  logic regs_in_active_bank;

  brd_det_regs u_regs (
      .clk                 (clk),
      .rst_n               (rst_n),
      .apb_psel            (apb_psel),
      .apb_penable         (apb_penable),
      .apb_pwrite          (apb_pwrite),
      .apb_paddr           (apb_paddr),
      .apb_pwdata          (apb_pwdata),
      .apb_pstrb           (apb_pstrb),
      .apb_pprot           (apb_pprot),
      .apb_prdata          (apb_prdata),
      .apb_pready          (apb_pready),
      .apb_pslverr         (apb_pslverr),
      .in_regs_open        (window_open),
      .in_regs_open_bank   (open_bank),
      .in_regs_sector_done (sector_done_q),
      .in_regs_length_error(1'b0),
      .in_regs_busy        (sector_open_q),
      .out_regs_window_done(window_leave),
      .out_regs_window_bank(leave_bank),
      .regs_in_active_bank (regs_in_active_bank),
      .regs_engine_params  (regs_engine_params)
  );

  // Watched parameter bit, an arbitrary constant
  logic [PARAM_BIT_W-1:0] param_bit;
  logic [1:0] bank_bit;
  logic [1:0] bank_bit_q;
  logic [1:0] in_flight_q;

  always_comb begin
    m_param_bit : assume (int'(param_bit) < PARAM_W);
    for (int bank = 0; bank < 2; bank++) begin
      bank_bit[bank] = regs_engine_params[bank][param_bit];
    end
  end

  always_ff @(posedge clk) begin
    param_bit <= param_bit;
    for (int bank = 0; bank < 2; bank++) begin
      bank_bit_q[bank] <= bank_bit[bank];
      in_flight_q[bank] <= rst_n && (flight_q[bank] != '0 || (window_open && open_bank == 1'(bank)));
    end
  end

  logic idle_bank;

  assign idle_bank = !active_bank;

  for (genvar bank = 0; bank < 2; bank++) begin : gen_bank
    always_comb begin
      if (rst_n) begin
        a_bank_held : assert (!in_flight_q[bank] || bank_bit[bank] == bank_bit_q[bank]);
        a_bank_count : assert (u_regs.window_count[bank] == 8'(flight_q[bank]));
        c_copy_after_last_window :
        cover (in_flight_q[bank] && flight_q[bank] == '0 && u_regs.bank_copy && idle_bank == 1'(bank));
      end
    end
  end

  // A pending commit completes in the first cycle in which the idle bank has
  // no window in flight
  always_comb begin
    if (rst_n) begin
      a_flight_fits : assert (int'(flight_q[0]) + int'(flight_q[1]) <= MAX_FLIGHT);
      a_sector_keeps_bank : assert (!sector_open_q || flight_q[sector_bank_q] != '0);
      a_commit_copies : assert (!(u_regs.commit_pending && flight_q[idle_bank] == '0) || u_regs.bank_copy);
      c_commit_waits : cover (u_regs.commit_pending && flight_q[idle_bank] != '0 && flight_q[active_bank] != '0);
      c_open_on_idle_bank : cover (window_open && open_bank == idle_bank);
    end
  end

endmodule
