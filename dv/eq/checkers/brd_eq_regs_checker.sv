// Assertions of brd_eq_regs: ready in reset, the held response, the
// coefficient load and the counter timing
module brd_eq_regs_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        apb_psel,
    input logic        apb_penable,
    input logic        apb_pwrite,
    input logic [31:0] apb_prdata,
    input logic        apb_pready,
    input logic        apb_pslverr,
    input logic        regs_in_load_pending,
    input logic        in_regs_load_taken,
    input logic        in_regs_length_error,
    input logic        out_regs_done,
    input logic        out_regs_found,
    input logic        out_regs_short,
    input logic        out_regs_miss,
    // Internal state
    input logic        counter_clear,
    input logic [31:0] read_count,
    input logic [31:0] sync_miss_count,
    input logic [31:0] short_read_count,
    input logic [31:0] length_error_count
);

  assert property (@(posedge clk) apb_pready == rst_n)
  else $error("apb_pready %b with reset %b", apb_pready, rst_n);

  // The response formed in the setup cycle is held through the access phase
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_psel && apb_penable && !apb_pready |=> $stable(apb_prdata) && $stable(apb_pslverr))
  else $error("response changed in the access phase");

  assert property (@(posedge clk) disable iff (!rst_n)
      apb_psel && apb_penable && apb_pwrite |-> apb_prdata == '0)
  else $error("read data on a write");

  assert property (@(posedge clk) disable iff (!rst_n)
      in_regs_load_taken |-> regs_in_load_pending)
  else $error("load taken while none was pending");

  // Counters
  // A read is counted in the cycle after its done, so the counter holds it
  // from the second cycle after, and a clear keeps what is counted in its own
  // cycle. The same holds for a length error from its closing input beat.
  logic [3:0] count_event;
  logic [3:0][31:0] count_value;

  assign count_event = {in_regs_length_error, out_regs_done && out_regs_found && out_regs_short,
                        out_regs_done && out_regs_miss, out_regs_done && out_regs_found};
  assign count_value = {length_error_count, short_read_count, sync_miss_count, read_count};

  for (genvar index = 0; index < 4; index++) begin : gen_count
    assert property (@(posedge clk) disable iff (!rst_n)
        $past(rst_n) && $past(rst_n, 2) |->
        count_value[index] == ($past(counter_clear) ? 32'($past(count_event[index], 2)) :
                               $past(count_value[index]) + 32'($past(count_event[index], 2))))
    else $error("counter %0d is %0d, not what the events of two cycles before give", index,
                count_value[index]);
  end

  cover property (@(posedge clk) disable iff (!rst_n) apb_psel && apb_penable && apb_pslverr);
  cover property (@(posedge clk) disable iff (!rst_n) in_regs_load_taken);

endmodule
