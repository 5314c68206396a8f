// Channel buffers, NUM_CH_BUF x CH_BANKS single-port banks shared by the
// ingest write, the decoder read and the output read. Every buffer takes the
// ingest write from registers of its own in brd_in. The three clients always
// name different buffers, so each bank serves at most one of them in a
// cycle and the select below needs no arbitration. Read data come straight
// from the banks in the next cycle, steered by the buffer of the request.
module brd_in_buffers
  import brd_pkg::*;
#(
    localparam int PAIR_W = $clog2(CH_BANKS / 2)
) (
    input  logic                                    clk,
    input  logic    [NUM_CH_BUF-1:0]                write_valid,
    input  logic    [NUM_CH_BUF-1:0][CH_ADDR_W-1:0] write_word,
    input  logic    [NUM_CH_BUF-1:0][   PAIR_W-1:0] write_pair,
    input  ch_sym_t [NUM_CH_BUF-1:0][          1:0] write_symbol,
    input  logic                                    mem_in_rd_valid,
    input  buf_t                                    mem_in_rd_buffer,
    input  logic    [  CH_BANKS-1:0]                mem_in_rd_bank_en,
    input  logic    [  CH_BANKS-1:0][CH_ADDR_W-1:0] mem_in_rd_addr,
    output ch_sym_t [  CH_BANKS-1:0]                in_mem_rd_data,
    input  logic                                    out_in_rd_valid,
    input  buf_t                                    out_in_rd_buffer,
    input  logic    [ CH_ADDR_W-1:0]                out_in_rd_addr,
    output gf_t     [  CH_BANKS-1:0]                in_out_rd_hd
);

  localparam int SYM_W = $bits(ch_sym_t);

  ch_sym_t [NUM_CH_BUF-1:0][CH_BANKS-1:0] bank_rdata;
  buf_t mem_read_buffer;
  buf_t out_read_buffer;

  // Banks and their clients
  for (genvar buffer = 0; buffer < NUM_CH_BUF; buffer++) begin : gen_buffer
    logic write_here;
    logic mem_here;
    logic out_here;

    assign write_here = write_valid[buffer];
    assign mem_here   = mem_in_rd_valid && mem_in_rd_buffer == buf_t'(buffer);
    assign out_here   = out_in_rd_valid && out_in_rd_buffer == buf_t'(buffer);

    for (genvar bank = 0; bank < CH_BANKS; bank++) begin : gen_bank
      logic bank_write;
      logic bank_ce;
      logic [CH_ADDR_W-1:0] bank_addr;

      assign bank_write = write_here && write_pair[buffer] == PAIR_W'(bank / 2);
      assign bank_ce = bank_write || (mem_here && mem_in_rd_bank_en[bank]) || out_here;

      always_comb begin
        if (write_here) begin
          bank_addr = write_word[buffer];
        end else if (mem_here) begin
          bank_addr = mem_in_rd_addr[bank];
        end else begin
          bank_addr = out_in_rd_addr;
        end
      end

      brd_ram_sp #(
          .DEPTH(CH_DEPTH),
          .WIDTH(SYM_W)
      ) u_bank (
          .clk  (clk),
          .ce   (bank_ce),
          .we   (bank_write),
          .addr (bank_addr),
          .wdata(write_symbol[buffer][bank%2]),
          .rdata(bank_rdata[buffer][bank])
      );
    end
  end

  // Read buffer of each client
  always_ff @(posedge clk) begin
    if (mem_in_rd_valid) begin
      mem_read_buffer <= mem_in_rd_buffer;
    end
  end

  always_ff @(posedge clk) begin
    if (out_in_rd_valid) begin
      out_read_buffer <= out_in_rd_buffer;
    end
  end

  // Read data
  always_comb begin
    in_mem_rd_data = '0;
    in_out_rd_hd   = '0;
    for (int buffer = 0; buffer < NUM_CH_BUF; buffer++) begin
      for (int bank = 0; bank < CH_BANKS; bank++) begin
        if (mem_read_buffer == buf_t'(buffer)) begin
          in_mem_rd_data[bank] = bank_rdata[buffer][bank];
        end
        if (out_read_buffer == buf_t'(buffer)) begin
          in_out_rd_hd[bank] = bank_rdata[buffer][bank].hd;
        end
      end
    end
  end

endmodule
