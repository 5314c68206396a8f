// Cover points of the detector testbench, included in brd_det_top_tb

// Sample values
framing_t cover_framing;
commit_event_t cover_commit_event;
refusal_t cover_refusal;
register_kind_t cover_register;
bit cover_write;
bit cover_partial_strobe;
bit cover_output_stalled;
bit cover_input_throttled;
bit cover_input_idle;
bit cover_counted;
int cover_engine;
bit cover_slot;
bit cover_bank;
bit cover_both_banks;
bit cover_held_window;
longint output_held_run;

covergroup framing_group;
  framing: coverpoint cover_framing {
    bins full = {FRAMING_FULL};
    bins early_tlast = {FRAMING_EARLY};
    bins missing_tlast = {FRAMING_MISSING};
    bins one_beat = {FRAMING_ONE_BEAT};
    bins shorter_than_window = {FRAMING_SHORT};
    bins one_beat_after_full = {FRAMING_ONE_BEAT_AFTER_FULL};
  }
endgroup

// Each cycle with a sector in the block
covergroup backpressure_group;
  output_stalled: coverpoint cover_output_stalled {bins no = {0}; bins yes = {1};}
  input_throttled: coverpoint cover_input_throttled {bins no = {0}; bins yes = {1};}
  input_idle: coverpoint cover_input_idle {bins yes = {1};}
  stalled_by_throttled: cross output_stalled, input_throttled;
  held_for_window: coverpoint cover_held_window {bins yes = {1};}
  both_banks_in_flight: coverpoint cover_both_banks {bins yes = {1};}
endgroup

// Engines and slots read by hierarchical name at the top of the block, a
// window opened in a sample slot and the first beat read from an output slot
covergroup sample_slot_group;
  engine: coverpoint cover_engine {bins engine[] = {[0 : CFG_E - 1]};}
  slot: coverpoint cover_slot {bins slot[] = {0, 1};}
  engine_by_slot: cross engine, slot;
endgroup

covergroup output_slot_group;
  engine: coverpoint cover_engine {bins engine[] = {[0 : CFG_E - 1]};}
  slot: coverpoint cover_slot {bins slot[] = {0, 1};}
  engine_by_slot: cross engine, slot;
endgroup

// Parameter bank of each sector
covergroup bank_group;
  bank: coverpoint cover_bank {bins bank[] = {0, 1};}
endgroup

covergroup commit_group;
  event_kind: coverpoint cover_commit_event {
    bins immediate_copy = {COMMIT_EVENT_IMMEDIATE_COPY};
    bins delayed_copy = {COMMIT_EVENT_DELAYED_COPY};
    bins refused_while_pending = {COMMIT_EVENT_REFUSED};
    bins with_clear = {COMMIT_EVENT_WITH_CLEAR};
    bins commit_in_first_beat_cycle = {COMMIT_EVENT_IN_FIRST_BEAT_CYCLE};
    bins copy_in_first_beat_cycle = {COMMIT_EVENT_COPY_IN_FIRST_BEAT_CYCLE};
    bins last_window_leaves_while_pending = {COMMIT_EVENT_LAST_WINDOW_LEAVES};
  }
endgroup

covergroup refusal_group;
  cause: coverpoint cover_refusal {
    bins unmapped_read = {REFUSAL_UNMAPPED_READ};
    bins unaligned_read = {REFUSAL_UNALIGNED_READ};
    bins unmapped_write = {REFUSAL_UNMAPPED_WRITE};
    bins unaligned_write = {REFUSAL_UNALIGNED_WRITE};
    bins read_only = {REFUSAL_READ_ONLY};
    bins illegal_value = {REFUSAL_ILLEGAL_VALUE};
    bins shadow_write_pending = {REFUSAL_SHADOW_PENDING};
    bins commit_pending = {REFUSAL_COMMIT_PENDING};
  }
  strobes: coverpoint cover_partial_strobe iff (cover_write) {bins full = {0}; bins partial = {1};}
endgroup

covergroup register_group;
  register: coverpoint cover_register {
    bins id = {KIND_ID};
    bins ctrl = {KIND_CTRL};
    bins status = {KIND_STATUS};
    bins gain = {KIND_GAIN};
    bins sector_count = {KIND_SECTOR_COUNT};
    bins length_error_count = {KIND_LENGTH_ERROR_COUNT};
    bins set = {KIND_SET};
    bins mean = {KIND_MEAN};
    bins unmapped = {KIND_UNMAPPED};
    bins unaligned = {KIND_UNALIGNED};
  }
  direction: coverpoint cover_write {bins read = {0}; bins write = {1};}
  register_by_direction: cross register, direction;
endgroup

covergroup clear_group;
  counted: coverpoint cover_counted {
    bins plain = {0};
    bins in_counting_cycle = {1};
  }
endgroup

framing_group framing_cover = new();
backpressure_group backpressure_cover = new();
commit_group commit_cover = new();
refusal_group refusal_cover = new();
register_group register_cover = new();
clear_group clear_cover = new();
sample_slot_group sample_slot_cover = new();
output_slot_group output_slot_cover = new();
bank_group bank_cover = new();

function automatic void cover_sector(input brd_det_tb_sector sector);
  cover_framing = sector.framing;
  if (sector.beats == 1 && previous_framing == FRAMING_FULL)
    cover_framing = FRAMING_ONE_BEAT_AFTER_FULL;
  previous_framing = sector.framing;
  framing_cover.sample();
  cover_bank = sector.bank != 0;
  bank_cover.sample();
endfunction

function automatic void cover_commit(input commit_event_t event_kind);
  cover_commit_event = event_kind;
  commit_cover.sample();
endfunction

function automatic void cover_access(input bit write, input logic [11:0] address,
                                     input logic [3:0] strobe);
  cover_register = register_kind(address);
  cover_write = write;
  cover_refusal = apb_refusal;
  cover_partial_strobe = strobe != 4'hF;
  register_cover.sample();
  refusal_cover.sample();
  if (apb_refusal == REFUSAL_COMMIT_PENDING) cover_commit(COMMIT_EVENT_REFUSED);
endfunction

function automatic void cover_clear(input bit counted);
  cover_counted = counted;
  clear_cover.sample();
endfunction

// A netlist has no engine ports to probe, so its runs leave these points out
function automatic void cover_slots();
`ifndef BRD_DET_GATE_LEVEL
  for (int engine = 0; engine < CFG_E; engine++) begin
    cover_engine = engine;
    if (u_dut.in_engine_open[engine] === 1'b1) begin
      cover_slot = u_dut.in_engine_open_slot[engine];
      sample_slot_cover.sample();
    end
    if (u_dut.out_engine_rd_en[engine] === 1'b1 && u_dut.out_engine_rd_beat == '0) begin
      cover_slot = u_dut.out_engine_rd_slot;
      output_slot_cover.sample();
    end
  end
`endif
endfunction

// A held output beat counts for a window once it has waited the W + A
// cycles that an engine takes for a window
function automatic void cover_cycle();
  cover_slots();
  if (m_axis_tvalid === 1'b1 && m_axis_tready !== 1'b1) output_held_run++;
  else output_held_run = 0;
  if (started.size() == 0 && in_sector < 0) return;
  cover_output_stalled = m_axis_tvalid === 1'b1 && m_axis_tready !== 1'b1;
  cover_input_throttled = s_axis_tvalid === 1'b1 && s_axis_tready !== 1'b1;
  cover_input_idle = in_sector >= 0 && s_axis_tvalid !== 1'b1;
  cover_held_window = output_held_run >= CFG_W + CFG_A;
  cover_both_banks = in_flight[0] > 0 && in_flight[1] > 0;
  backpressure_cover.sample();
endfunction
