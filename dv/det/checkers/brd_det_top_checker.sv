// Assertions and cover points of brd_det_top: beat order end to end, the
// sector latency and the commit bound
module brd_det_top_checker
  import brd_det_pkg::*;
#(
    parameter int W = 192,
    parameter int A = 32,
    parameter int N_BITS = 36480
) (
    input logic             clk,
    input logic             rst_n,
    input logic             s_axis_tvalid,
    input logic             s_axis_tready,
    input logic             s_axis_tlast,
    input logic [TAG_W-1:0] s_axis_tuser,
    input logic             m_axis_tvalid,
    input logic             m_axis_tready,
    input logic             m_axis_tlast,
    input logic [TAG_W-1:0] m_axis_tuser,
    // Internal state
    input logic             commit_pending,
    input logic             bank_copy
);

  localparam int SECTOR_BEATS = N_BITS / SAMPLES_PER_BEAT;
  localparam int CORE_BEATS = W / SAMPLES_PER_BEAT;

  // The last output beat of a sector leaves within LATENCY_BOUND cycles of
  // its last input beat while m_axis_tready stays high, and a commit pending
  // once the input has stopped at a sector end copies within COMMIT_BOUND
  // cycles. The formal proofs show both at the formal configuration.
  localparam int LATENCY_BOUND = W + 2 * A + 17 * CORE_BEATS + 16;
  localparam int COMMIT_BOUND = LATENCY_BOUND + 1;
  localparam int LATENCY_HALF = LATENCY_BOUND / 2;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic tlast;
  } beat_t;

  typedef struct packed {
    longint index;
    longint cycle;
  } sector_end_t;

  logic accept;
  logic pop;
  logic sector_open;
  logic [TAG_W-1:0] sector_tag;
  int sector_beat;
  logic [TAG_W-1:0] beat_tag;
  logic sector_end;
  longint cycle;
  longint accepted;
  longint popped;
  longint last_held_cycle;

  assign accept = s_axis_tvalid && s_axis_tready;
  assign pop = m_axis_tvalid && m_axis_tready;
  assign beat_tag = sector_open ? sector_tag : s_axis_tuser;
  assign sector_end = s_axis_tlast || sector_beat == SECTOR_BEATS - 1;

  // Input framing and counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sector_open <= 1'b0;
      sector_tag <= '0;
      sector_beat <= 0;
      cycle <= 0;
      accepted <= 0;
      popped <= 0;
      last_held_cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      accepted <= accepted + longint'(accept);
      popped <= popped + longint'(pop);
      if (!m_axis_tready) begin
        last_held_cycle <= cycle;
      end
      if (accept) begin
        sector_open <= !sector_end;
        sector_tag  <= beat_tag;
        sector_beat <= sector_end ? 0 : sector_beat + 1;
      end
    end
  end

  // Beats inside the block, oldest first
  beat_t in_block[$];
  beat_t head;
  logic head_valid;

  always_comb begin
    head_valid = in_block.size() != 0;
    head = head_valid ? in_block[0] : '0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_block.delete();
    end else begin
      if (pop && in_block.size() != 0) void'(in_block.pop_front());
      if (accept) in_block.push_back('{tag: beat_tag, tlast: s_axis_tlast});
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid)
  else $error("output beat with no input beat inside the block");

  assert property (@(posedge clk) disable iff (!rst_n)
      pop && head_valid |-> m_axis_tuser == head.tag && m_axis_tlast == head.tlast)
  else
    $error(
        "output beat with tuser %h tlast %b, expected tuser %h tlast %b",
        $sampled(m_axis_tuser),
        $sampled(m_axis_tlast),
        $sampled(head.tag),
        $sampled(head.tlast)
    );

  // Sector latency
  sector_end_t ends[$];
  logic sector_leaves;
  logic sector_ready;
  longint sector_latency;

  always_comb begin
    sector_leaves  = pop && ends.size() != 0 && popped + 1 == ends[0].index;
    sector_ready   = ends.size() != 0 && last_held_cycle < ends[0].cycle && m_axis_tready;
    sector_latency = ends.size() != 0 ? cycle - ends[0].cycle : 0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ends.delete();
    end else begin
      if (sector_leaves) void'(ends.pop_front());
      if (accept && sector_end) ends.push_back('{index: accepted + 1, cycle: cycle});
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      sector_leaves && sector_ready |-> sector_latency <= longint'(LATENCY_BOUND))
  else
    $error(
        "sector left %0d cycles after its last beat, bound %0d",
        $sampled(sector_latency),
        LATENCY_BOUND
    );

  cover property (@(posedge clk) disable iff (!rst_n)
      sector_leaves && sector_ready && sector_latency > longint'(LATENCY_HALF));

  // Commit bound once the input has stopped at a sector end
  int commit_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_wait <= 0;
    end else if (commit_pending && !bank_copy && !accept && !sector_open && m_axis_tready) begin
      commit_wait <= commit_wait + 1;
    end else begin
      commit_wait <= 0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) commit_wait <= COMMIT_BOUND)
  else
    $error(
        "commit pending %0d cycles with the input stopped, bound %0d",
        $sampled(commit_wait),
        COMMIT_BOUND
    );

  cover property (@(posedge clk) disable iff (!rst_n) bank_copy && commit_wait > 0);

endmodule
