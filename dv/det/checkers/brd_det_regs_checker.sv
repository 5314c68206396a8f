// Assertions and cover points of brd_det_regs: APB4 responses, bank copies,
// counts of windows in flight and the sector counters
module brd_det_regs_checker
  import brd_det_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   apb_psel,
    input logic                   apb_penable,
    input logic                   apb_pwrite,
    input logic            [11:0] apb_paddr,
    input logic            [31:0] apb_pwdata,
    input logic            [ 3:0] apb_pstrb,
    input logic            [31:0] apb_prdata,
    input logic                   apb_pready,
    input logic                   apb_pslverr,
    input logic                   in_regs_open,
    input logic                   in_regs_open_bank,
    input logic                   in_regs_sector_done,
    input logic                   in_regs_length_error,
    input logic                   in_regs_busy,
    input logic                   out_regs_window_done,
    input logic                   out_regs_window_bank,
    input logic                   regs_in_active_bank,
    input brd_det_params_t        regs_engine_params  [2],
    // Internal state
    input brd_det_params_t        shadow,
    input logic                   commit_pending,
    input logic                   bank_copy,
    input logic            [ 7:0] window_count_0,
    input logic            [ 7:0] window_count_1,
    input logic            [31:0] sector_count,
    input logic            [31:0] length_error_count
);

  localparam int FLIGHT_W = 8;
  localparam logic [FLIGHT_W-1:0] FLIGHT_MAX = '1;
  localparam int SET_BYTES = NUM_SETS * 4;
  localparam int MEAN_BYTES = NUM_BRANCHES * 4;

  logic access;
  logic setup;
  logic aligned;
  logic param_address;
  logic read_only_address;
  logic mapped_address;
  logic write_done;
  logic clear_done;
  logic idle_bank;
  logic [1:0][FLIGHT_W-1:0] count;
  logic [1:0][FLIGHT_W-1:0] expected_count;
  logic [31:0] expected_sectors;
  logic [31:0] expected_errors;
  logic [1:0] opened;
  logic [1:0] retired;

  assign setup = apb_psel && !apb_penable;
  assign access = apb_psel && apb_penable && apb_pready;
  assign aligned = apb_paddr[1:0] == 2'b00;
  assign param_address = aligned && (apb_paddr == REG_GAIN ||
      (apb_paddr >= REG_SET_BASE && apb_paddr < REG_SET_BASE + 12'(SET_BYTES)) ||
      (apb_paddr >= REG_MEAN_BASE && apb_paddr < REG_MEAN_BASE + 12'(MEAN_BYTES)));
  assign read_only_address = apb_paddr inside {REG_ID, REG_STATUS, REG_SECTOR_COUNT,
                                               REG_LENGTH_ERROR_COUNT};
  assign mapped_address = param_address || read_only_address || apb_paddr == REG_CTRL;
  assign write_done = access && apb_pwrite && !apb_pslverr;
  assign clear_done = write_done && apb_paddr == REG_CTRL && apb_pstrb[0] && apb_pwdata[1];
  assign idle_bank = !regs_in_active_bank;
  assign count[0] = window_count_0;
  assign count[1] = window_count_1;

  // Reference counts
  brd_det_params_t [1:0] bank_value;
  brd_det_params_t active_value;

  assign active_value = regs_engine_params[regs_in_active_bank];

  for (genvar bank = 0; bank < 2; bank++) begin : gen_bank
    assign bank_value[bank] = regs_engine_params[bank];
    assign opened[bank] = in_regs_open && in_regs_open_bank == 1'(bank);
    assign retired[bank] = out_regs_window_done && out_regs_window_bank == 1'(bank);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        expected_count[bank] <= '0;
      end else begin
        expected_count[bank] <= expected_count[bank] + FLIGHT_W'(opened[bank]) -
            FLIGHT_W'(retired[bank]);
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n) count[bank] == expected_count[bank])
    else $error("bank %0d count %0d, expected %0d", bank, count[bank], expected_count[bank]);

    assert property (@(posedge clk) disable iff (!rst_n)
        retired[bank] && !opened[bank] |-> expected_count[bank] != '0)
    else $error("bank %0d count underflows", bank);

    assert property (@(posedge clk) disable iff (!rst_n)
        opened[bank] && !retired[bank] |-> expected_count[bank] != FLIGHT_MAX)
    else $error("bank %0d count overflows", bank);

    // A bank changes only by a copy, and only while none of its windows is
    // in flight.
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_copy && idle_bank == 1'(bank) |-> expected_count[bank] == '0)
    else $error("bank %0d copied with windows in flight", bank);

    assert property (@(posedge clk) disable iff (!rst_n) bank_value[bank] != $past(
        bank_value[bank]
    ) |-> $past(
        bank_copy && idle_bank == 1'(bank) && expected_count[bank] == '0
    ))
    else $error("bank %0d written outside a copy", bank);
  end

  // A window opens on the idle bank only while an earlier window of its
  // sector is still in flight there, so a copy can never land under it.
  assert property (@(posedge clk) disable iff (!rst_n)
      in_regs_open && in_regs_open_bank == idle_bank |-> expected_count[idle_bank] != '0)
  else $error("window opens on the idle bank with no window in flight");

  assert property (@(posedge clk) disable iff (!rst_n)
      in_regs_open && !in_regs_busy |-> in_regs_open_bank == regs_in_active_bank)
  else $error("first window of a sector not on the active bank");

  // Commit and copy
  assert property (@(posedge clk) disable iff (!rst_n) bank_copy |-> commit_pending)
  else $error("copy without a pending commit");

  assert property (@(posedge clk) disable iff (!rst_n)
      commit_pending && expected_count[idle_bank] == '0 |-> bank_copy)
  else $error("pending commit not copied into a free idle bank");

  assert property (@(posedge clk) disable iff (!rst_n)
      bank_copy |=> !commit_pending && regs_in_active_bank != $past(
      regs_in_active_bank
  ) && active_value == $past(
      shadow
  ))
  else $error("copy did not switch to the shadow");

  assert property (@(posedge clk) disable iff (!rst_n) !bank_copy |=> regs_in_active_bank == $past(
      regs_in_active_bank
  ))
  else $error("active bank changed without a copy");

  assert property (@(posedge clk) disable iff (!rst_n) commit_pending |=> $stable(shadow))
  else $error("shadow changed while a commit is pending");

  assert property (@(posedge clk) disable iff (!rst_n)
      access && apb_pwrite && commit_pending && param_address |-> apb_pslverr)
  else $error("parameter write accepted while a commit is pending");

  assert property (@(posedge clk) disable iff (!rst_n)
      write_done && apb_paddr == REG_CTRL && apb_pstrb[0] && apb_pwdata[0] |=> commit_pending)
  else $error("accepted commit not pending");

  // APB4 responses
  assert property (@(posedge clk) !rst_n |-> !apb_pready)
  else $error("apb_pready high in reset");

  assert property (@(posedge clk) rst_n |-> apb_pready)
  else $error("apb_pready low outside reset");

  assert property (@(posedge clk) disable iff (!rst_n)
      access && !mapped_address |-> apb_pslverr && apb_prdata == '0)
  else $error("unmapped access at %h without PSLVERR", apb_paddr);

  assert property (@(posedge clk) disable iff (!rst_n)
      access && apb_pwrite && read_only_address |-> apb_pslverr)
  else $error("write to read-only %h accepted", apb_paddr);

  assert property (@(posedge clk) disable iff (!rst_n)
      access && !apb_pwrite && mapped_address |-> !apb_pslverr)
  else $error("read of %h refused", apb_paddr);

  assert property (@(posedge clk) disable iff (!rst_n)
      access && !apb_pwrite && apb_paddr == REG_ID |-> apb_prdata == ID_VALUE)
  else $error("ID reads %h", apb_prdata);

  // The read data of an access is the setup value, even when the register
  // moves between the two phases.
  assert property (@(posedge clk) disable iff (!rst_n)
      setup && !apb_pwrite && apb_paddr == REG_SECTOR_COUNT ##1 access |-> apb_prdata == $past(
      sector_count
  ))
  else $error("SECTOR_COUNT read not from its setup cycle");

  // The response may change only at a clock edge, which shows that it comes
  // from flops and not from the access-phase inputs.
  realtime edge_time;

  always @(posedge clk) edge_time = $realtime;

  always @(apb_prdata or apb_pslverr) begin
    if (rst_n && $realtime > 0) begin
      assert ($realtime == edge_time)
      else $error("APB response changed between clock edges");
    end
  end

  // Sector counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_sectors <= '0;
      expected_errors  <= '0;
    end else if (clear_done) begin
      expected_sectors <= 32'(in_regs_sector_done);
      expected_errors  <= 32'(in_regs_length_error);
    end else begin
      expected_sectors <= expected_sectors + 32'(in_regs_sector_done);
      expected_errors  <= expected_errors + 32'(in_regs_length_error);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      sector_count == expected_sectors && length_error_count == expected_errors)
  else
    $error(
        "counters %0d %0d, expected %0d %0d",
        sector_count,
        length_error_count,
        expected_sectors,
        expected_errors
    );

  assert property (@(posedge clk) disable iff (!rst_n) in_regs_length_error |-> in_regs_sector_done)
  else $error("length error without a sector");

  // Cover points
  logic idle_last_leaves;

  assign idle_last_leaves = retired[idle_bank] && expected_count[idle_bank] == 1;

  cover property (@(posedge clk) disable iff (!rst_n)
      commit_pending && expected_count[idle_bank] != '0 ##1 bank_copy);

  cover property (@(posedge clk) disable iff (!rst_n)
      access && apb_pwrite && apb_paddr == REG_CTRL && apb_pstrb[0] && apb_pwdata[0] &&
      commit_pending && apb_pslverr);

  // The first window of a sector opens with its first beat, while in_regs_busy
  // is still low.
  cover property (@(posedge clk) disable iff (!rst_n) in_regs_open && !in_regs_busy && bank_copy);

  cover property (@(posedge clk) disable iff (!rst_n) clear_done && in_regs_sector_done);

  cover property (@(posedge clk) disable iff (!rst_n) bank_copy && $past(idle_last_leaves));

  cover property (@(posedge clk) disable iff (!rst_n)
      access && apb_pwrite && commit_pending && param_address);

endmodule
