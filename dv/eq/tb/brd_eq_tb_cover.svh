// Cover points of the equalizer testbench, included in brd_eq_top_tb

// Sample values
outcome_t cover_outcome;
load_event_t cover_load_event;
register_kind_t cover_register;
bit cover_write;
bit cover_refused;
bit cover_partial_strobe;
bit cover_counted;
int cover_offset;
int cover_end_position;
int cover_carried;
int cover_period;
int cover_phase;
bit cover_output_stalled;
bit cover_input_throttled;
bit cover_input_idle;
bit cover_overlap;

covergroup outcome_group;
  outcome: coverpoint cover_outcome {
    bins full = {OUTCOME_FULL};
    bins short_read = {OUTCOME_SHORT};
    bins miss_by_sync_beats = {OUTCOME_MISS_SYNC_BEATS};
    bins miss_by_early_end = {OUTCOME_MISS_EARLY_END};
    bins length_error = {OUTCOME_LENGTH_ERROR};
    bins tlast_at_limit = {OUTCOME_LENGTH_AT_TLAST};
    bins no_formed_beat = {OUTCOME_NO_FORMED_BEAT};
  }
endgroup

// Mark offset in its beat, and the decision state that the mark hands on
covergroup mark_group;
  offset: coverpoint cover_offset {bins offset[] = {[0 : 7]};}
  carried: coverpoint cover_carried {bins state[] = {[0 : 3]};}
  offset_by_carried: cross offset, carried;
endgroup

// Data samples of a one-beat sector that found its mark
covergroup end_group;
  position: coverpoint cover_end_position {bins samples[] = {[0 : 7]};}
endgroup

// FREQ_INIT of a read: the two ends of the range, +/-0.2% and nominal
covergroup period_group;
  period: coverpoint cover_period {
    bins lowest = {FREQ_MIN};
    bins low = {[FREQ_MIN + 1 : 1046478]};
    bins slow = {[1046479 : 1048575]};
    bins nominal = {1048576};
    bins fast = {[1048577 : 1050673]};
    bins high = {[1050674 : FREQ_MAX - 1]};
    bins highest = {FREQ_MAX};
  }
endgroup

// Start phase that the zero-phase start measured, an eighth of a bit a bin
covergroup phase_group;
  phase: coverpoint cover_phase {
    bins eighth_0 = {[-512 : -385]};
    bins eighth_1 = {[-384 : -257]};
    bins eighth_2 = {[-256 : -129]};
    bins eighth_3 = {[-128 : -1]};
    bins eighth_4 = {[0 : 127]};
    bins eighth_5 = {[128 : 255]};
    bins eighth_6 = {[256 : 383]};
    bins eighth_7 = {[384 : 511]};
  }
endgroup

covergroup load_group;
  event_kind: coverpoint cover_load_event {
    bins taken = {LOAD_EVENT_TAKEN};
    bins mid_traffic = {LOAD_EVENT_MID_TRAFFIC};
    bins in_first_beat_cycle = {LOAD_EVENT_IN_FIRST_BEAT_CYCLE};
    bins while_pending = {LOAD_EVENT_WHILE_PENDING};
    bins passed_on = {LOAD_EVENT_PASSED_ON};
    bins with_clear = {LOAD_EVENT_WITH_CLEAR};
  }
endgroup

covergroup register_group;
  register: coverpoint cover_register {
    bins id = {KIND_ID};
    bins ctrl = {KIND_CTRL};
    bins status = {KIND_STATUS};
    bins freq_init = {KIND_FREQ_INIT};
    bins loop_gain = {KIND_LOOP_GAIN};
    bins target = {KIND_TARGET};
    bins zps = {KIND_ZPS};
    bins mode = {KIND_MODE};
    bins sync_pattern = {KIND_SYNC_PATTERN};
    bins sync_ctrl = {KIND_SYNC_CTRL};
    bins lms = {KIND_LMS};
    bins read_beats_max = {KIND_READ_BEATS_MAX};
    bins counter = {KIND_COUNTER};
    bins final_t = {KIND_FINAL_T};
    bins zps_phase = {KIND_ZPS_PHASE};
    bins coef = {KIND_COEF};
    bins coef_live = {KIND_COEF_LIVE};
    bins unmapped = {KIND_UNMAPPED};
    bins unaligned = {KIND_UNALIGNED};
  }
  direction: coverpoint cover_write {bins read = {0}; bins write = {1};}
  refused: coverpoint cover_refused {bins taken = {0}; bins refused = {1};}
  strobes: coverpoint cover_partial_strobe iff (cover_write) {bins full = {0}; bins partial = {1};}
  register_by_direction: cross register, direction;
  register_by_refused: cross register, refused;
endgroup

covergroup clear_group;
  counted: coverpoint cover_counted {
    bins plain = {0};
    bins in_counting_cycle = {1};
  }
endgroup

// Each cycle with a read in the block
covergroup backpressure_group;
  output_stalled: coverpoint cover_output_stalled {bins no = {0}; bins yes = {1};}
  input_throttled: coverpoint cover_input_throttled {bins no = {0}; bins yes = {1};}
  input_idle: coverpoint cover_input_idle {bins yes = {1};}
  stalled_by_throttled: cross output_stalled, input_throttled;
  first_beat_behind_a_sector: coverpoint cover_overlap {bins yes = {1};}
endgroup

outcome_group outcome_cover = new();
mark_group mark_cover = new();
end_group end_cover = new();
period_group period_cover = new();
phase_group phase_cover = new();
load_group load_cover = new();
register_group register_cover = new();
clear_group clear_cover = new();
backpressure_group backpressure_cover = new();

function automatic void cover_sector(input brd_eq_tb_sector sector);
  logic [31:0] freq;
  cover_outcome = sector.kind();
  outcome_cover.sample();
  if (sector.found()) begin
    cover_offset = sector.k_end() % 8;
    cover_carried = int'({sector.sync_pattern[sector.sm_len-2], sector.sync_pattern[sector.sm_len-1]});
    mark_cover.sample();
    if (sector.out_beats == 1 && sector.data_samples() < 8) begin
      cover_end_position = sector.data_samples();
      end_cover.sample();
    end
  end
  freq = model_register(REG_FREQ_INIT);
  cover_period = int'(freq[20:0]);
  period_cover.sample();
  cover_overlap = started.size() > 1;
  if (cover_overlap) backpressure_cover.sample();
endfunction

function automatic void cover_phase_word(input logic [31:0] word);
  cover_phase = sign_extend(word & 32'hFFF, 12);
  phase_cover.sample();
endfunction

function automatic void cover_load(input load_event_t event_kind);
  cover_load_event = event_kind;
  load_cover.sample();
endfunction

function automatic void cover_access(input bit write, input logic [11:0] address,
                                     input logic [3:0] strobe, input bit refused);
  cover_register = register_kind(address);
  cover_write = write;
  cover_refused = refused;
  cover_partial_strobe = strobe != 4'hF;
  register_cover.sample();
endfunction

function automatic void cover_clear(input bit counted);
  cover_counted = counted;
  clear_cover.sample();
endfunction

function automatic void cover_cycle();
  if (started.size() == 0 && in_sector < 0) return;
  cover_output_stalled = m_axis_tvalid === 1'b1 && m_axis_tready !== 1'b1;
  cover_input_throttled = s_axis_tvalid === 1'b1 && s_axis_tready !== 1'b1;
  cover_input_idle = in_sector >= 0 && s_axis_tvalid !== 1'b1;
  cover_overlap = 1'b0;
  backpressure_cover.sample();
endfunction
