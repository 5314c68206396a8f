// Assertions and cover points of brd_eq_out: output stream, queue and
// credit, one sector per read in order, and the release of each slot
module brd_eq_out_checker
  import brd_eq_pkg::*;
#(
    parameter int OUT_W = 8,
    parameter int DEPTH = 64
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input brd_eq_params_t [READ_SLOTS-1:0]       in_units_params,
    input logic                                  fir_units_valid,
    input brd_eq_beat_t                          fir_units_beat,
    input logic                                  nco_out_issue,
    input logic                                  out_nco_ready,
    input logic                                  out_in_release,
    input logic           [READ_ID_W-1:0]        out_in_release_read,
    input logic                                  m_axis_tvalid,
    input logic                                  m_axis_tready,
    input logic           [8*OUT_W-1:0]          m_axis_tdata,
    input logic                                  m_axis_tlast,
    input logic           [TAG_W-1:0]            m_axis_tuser,
    input logic                                  out_regs_done,
    input logic                                  out_regs_found,
    input logic                                  out_regs_short,
    input logic                                  out_regs_miss,
    // Internal state
    input logic                                  push_valid,
    input logic           [$clog2(DEPTH+1)-1:0]  reserved
);

  typedef struct {
    logic [READ_ID_W-1:0] read;
    logic [TAG_W-1:0] tag;
  } read_t;

  logic fire;
  int queued;
  logic in_read;
  read_t sectors[$];
  read_t releases[$];

  assign fire = m_axis_tvalid && m_axis_tready;

  // Output stream
  assert property (@(posedge clk) !rst_n |-> !m_axis_tvalid)
  else $error("m_axis_tvalid high in reset");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(m_axis_tdata) &&
      $stable(m_axis_tlast) && $stable(m_axis_tuser))
  else $error("output beat changed or withdrawn while held");

  assert property (@(posedge clk) disable iff (!rst_n) out_regs_done == (fire && m_axis_tlast))
  else $error("done without the last beat of a sector");

  assert property (@(posedge clk) disable iff (!rst_n)
      out_regs_done |-> $onehot({out_regs_found, out_regs_miss}) &&
      !(out_regs_short && !out_regs_found))
  else $error("outcome flags %b%b%b", out_regs_found, out_regs_short, out_regs_miss);

  // Queue and credit
  // Every beat pushed is held until taken, so the beats queued never pass the
  // depth, and the NCO issues only against a credit.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued <= 0;
    end else begin
      queued <= queued + int'(push_valid) - int'(fire);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) queued <= DEPTH)
  else $error("output queue overflow, %0d beats", queued);

  assert property (@(posedge clk) disable iff (!rst_n) 32'(reserved) <= DEPTH)
  else $error("%0d beats reserved", reserved);

  assert property (@(posedge clk) disable iff (!rst_n) nco_out_issue |-> out_nco_ready)
  else $error("issue without credit");

  assert property (@(posedge clk) !rst_n |-> !out_nco_ready)
  else $error("credit in reset");

  // One sector per read, in read order, with the read's tag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_read <= 1'b0;
      sectors.delete();
      releases.delete();
    end else begin
      if (fir_units_valid) begin
        if (!in_read) begin
          read_t entry;
          entry.read = fir_units_beat.read;
          entry.tag = in_units_params[fir_units_beat.read].tag;
          sectors.push_back(entry);
          releases.push_back(entry);
        end
        in_read <= !fir_units_beat.end_token;
      end
      if (fire) begin
        if (sectors.size() == 0) begin
          $error("output beat of no read");
        end else begin
          if (m_axis_tuser != sectors[0].tag) begin
            $error("tuser %h, read tag %h", m_axis_tuser, sectors[0].tag);
          end
          if (m_axis_tlast) void'(sectors.pop_front());
        end
      end
      if (out_in_release) begin
        if (releases.size() == 0) begin
          $error("release of no read");
        end else begin
          if (out_in_release_read != releases[0].read) begin
            $error("release of slot %0d, oldest read in slot %0d", out_in_release_read,
                   releases[0].read);
          end
          void'(releases.pop_front());
        end
      end
    end
  end

  // Cover points
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready ##1 fire);
  cover property (@(posedge clk) disable iff (!rst_n) !out_nco_ready);
  cover property (@(posedge clk) disable iff (!rst_n) out_regs_done && out_regs_short);
  cover property (@(posedge clk) disable iff (!rst_n) out_regs_done && out_regs_miss);

endmodule
