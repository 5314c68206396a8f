// Mark search and sector output, driven as the NCO and the FIR would

logic sfir_valid;
brd_eq_beat_t sfir_beat;
logic [7:0][OUT_W-1:0] sfir_y;
logic [N_TAPS-1:0][COEF_W-1:0] sfir_coef;
logic sync_valid;
brd_eq_mark_t sync_mark;
logic szps_valid;
logic [READ_ID_W-1:0] szps_read;
logic signed [ANGLE_W-1:0] szps_phase;
logic signed [ANGLE_W-1:0] szps_delta;
logic issue;
logic out_ready;
logic release_valid;
logic [READ_ID_W-1:0] release_read;
logic m_valid;
logic m_ready;
logic [8*OUT_W-1:0] m_data;
logic m_last;
logic [TAG_W-1:0] m_user;
logic done;
logic done_found;
logic done_short;
logic done_miss;
logic [N_TAPS-1:0][COEF_W-1:0] done_coef;
logic [PERIOD_W-1:0] done_period;
logic signed [ANGLE_W-1:0] done_phase;
logic signed [ANGLE_W-1:0] done_delta;

brd_eq_sync #(
    .OUT_W(OUT_W)
) u_sync (
    .clk             (clk),
    .rst_n           (rst_n),
    .in_units_params (params),
    .fir_units_valid (sfir_valid),
    .fir_units_beat  (sfir_beat),
    .fir_units_y     (sfir_y),
    .sync_units_valid(sync_valid),
    .sync_units_mark (sync_mark)
);

brd_eq_out #(
    .OUT_W (OUT_W),
    .N_TAPS(N_TAPS),
    .N_BITS(N_BITS)
) u_out (
    .clk                  (clk),
    .rst_n                (rst_n),
    .in_units_params      (params),
    .fir_units_valid      (sfir_valid),
    .fir_units_beat       (sfir_beat),
    .fir_units_y          (sfir_y),
    .fir_out_coef         (sfir_coef),
    .sync_units_valid     (sync_valid),
    .sync_units_mark      (sync_mark),
    .zps_out_valid        (szps_valid),
    .zps_out_read         (szps_read),
    .zps_out_phase        (szps_phase),
    .zps_out_delta        (szps_delta),
    .nco_out_issue        (issue),
    .out_nco_ready        (out_ready),
    .out_in_release       (release_valid),
    .out_in_release_read  (release_read),
    .m_axis_tvalid        (m_valid),
    .m_axis_tready        (m_ready),
    .m_axis_tdata         (m_data),
    .m_axis_tlast         (m_last),
    .m_axis_tuser         (m_user),
    .out_regs_done        (done),
    .out_regs_found       (done_found),
    .out_regs_short       (done_short),
    .out_regs_miss        (done_miss),
    .out_regs_coef        (done_coef),
    .out_regs_period      (done_period),
    .out_regs_phase       (done_phase),
    .out_regs_delta       (done_delta)
);

// Expected sector of one read
typedef struct {
  int slot;
  logic [TAG_W-1:0] tag;
  int found;
  int mark_beat;
  int mark_offset;
  int short_read;
  int length_error;
  logic [7:0][OUT_W-1:0] beats[$];
  logic [PERIOD_W-1:0] period;
  logic [N_TAPS-1:0][COEF_W-1:0] coef;
  logic signed [ANGLE_W-1:0] phase;
  logic signed [ANGLE_W-1:0] delta;
} sector_t;

typedef struct {
  brd_eq_beat_t beat;
  logic [7:0][OUT_W-1:0] y;
  int slot;
  logic [N_TAPS-1:0][COEF_W-1:0] coef;
  bit last_used;
  int gap_after;
} item_t;

sector_t expected[$];
sector_t releasing[$];
item_t issue_queue[$];
item_t pipe[PIPE];
logic [PIPE-1:0] pipe_valid;
logic signed [ANGLE_W-1:0] slot_phase[READ_SLOTS];
logic signed [ANGLE_W-1:0] slot_delta[READ_SLOTS];
bit slot_busy[READ_SLOTS];
int ready_percent = 100;
int issue_percent = 100;
int sectors_seen = 0;
int found_offsets[8];
int mark_cases[4];
longint last_used_cycles[$];
int full_latency_worst = 0;
int full_latency_checked = 0;
int issue_gap = 0;

// NCO stand-in: one item a cycle while the credit allows, seen on the FIR
// outputs PIPE cycles later. The choice is made at the falling edge, so the
// issue sits in the same cycle as the credit it used. An item can hold the
// next one back, as an input that goes idle after it would.
bit have_item;
bit take_chance;

always @(negedge clk) begin
  have_item = issue_queue.size() != 0 && issue_gap == 0;
  take_chance = $urandom_range(99) < issue_percent;
end

assign issue = rst_n && out_ready && have_item && take_chance;

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    pipe_valid <= '0;
  end else begin
    pipe_valid <= {pipe_valid[PIPE-2:0], issue};
    for (int stage = PIPE - 1; stage > 0; stage--) pipe[stage] <= pipe[stage-1];
    if (issue) begin
      pipe[0] <= issue_queue[0];
      issue_gap <= issue_queue[0].gap_after;
      void'(issue_queue.pop_front());
    end else if (issue_gap > 0) begin
      issue_gap <= issue_gap - 1;
    end
  end
end

always_comb begin
  sfir_valid = pipe_valid[PIPE-1];
  sfir_beat = pipe[PIPE-1].beat;
  sfir_y = pipe[PIPE-1].y;
  sfir_coef = pipe[PIPE-1].coef;
  szps_valid = sfir_valid && sfir_beat.first;
  szps_read = sfir_beat.read;
  szps_phase = slot_phase[pipe[PIPE-1].slot];
  szps_delta = slot_delta[pipe[PIPE-1].slot];
end

always @(posedge clk) m_ready <= $urandom_range(99) < ready_percent;

// Weights of a mark as the specification defines them
function automatic int weight(input logic [31:0] pattern, input int l);
  int a0 = (l >= 0) ? 2 * int'(pattern[l]) - 1 : -1;
  int a1 = (l >= 1) ? 2 * int'(pattern[l-1]) - 1 : -1;
  int a2 = (l >= 2) ? 2 * int'(pattern[l-2]) - 1 : -1;
  return (a0 + 2 * a1 + a2) / 2;
endfunction

// kind: 0 full, 1 short, 2 ends in the mark's beat, 3 miss by threshold,
// 4 ends before the SYNC beats end
task automatic sector_read(input int slot, input int kind, input int offset,
                           input bit length_error);
  int sm_len = $urandom_range(32, 3);
  logic [31:0] pattern = $urandom;
  int acq = $urandom_range(4);
  int sync_beats = $urandom_range(12, 2);
  int m_s = 8 + acq;
  int target_beat = m_s + $urandom_range(sync_beats - 1);
  int k_target = 8 * target_beat + offset;
  int beats_formed;
  int energy = 0;
  int y[];
  int found = 0, mark_beat = 0, mark_offset = 0;
  logic [PERIOD_W-1:0] period[];
  logic [N_TAPS-1:0][COEF_W-1:0] coef[];
  int m_d = -1;
  sector_t sector;
  item_t item;
  // Half the full reads hold their next item back for a long time after
  // beat m_d, as an input that goes idle after the last beat its sector needs
  bit idle_tail = $urandom_range(1);

  // target_beat must see the whole mark
  if (k_target - sm_len + 1 < 0) k_target = sm_len - 1 + offset;
  target_beat = k_target / 8;
  if (target_beat < m_s) begin
    target_beat = m_s;
    k_target = 8 * m_s + offset;
  end
  if (target_beat >= m_s + sync_beats) sync_beats = target_beat - m_s + 1;
  case (kind)
    0: beats_formed = target_beat + SECTOR_BEATS + 1 + $urandom_range(6);
    1: beats_formed = target_beat + 1 + $urandom_range(SECTOR_BEATS - 1);
    2: beats_formed = target_beat + 1;
    3: beats_formed = m_s + sync_beats + $urandom_range(6);
    default: beats_formed = $urandom_range(m_s + sync_beats - 1);
  endcase

  y = new[8 * beats_formed];
  period = new[beats_formed];
  coef = new[beats_formed];
  foreach (y[k]) y[k] = $urandom_range(24) - 12;
  foreach (period[m]) period[m] = PERIOD_W'($urandom);
  foreach (coef[m]) for (int tap = 0; tap < N_TAPS; tap++) coef[m][tap] = COEF_W'($urandom);
  for (int l = 0; l < sm_len; l++) begin
    int k = k_target - sm_len + 1 + l;
    energy += 40 * weight(pattern, l) * weight(pattern, l);
    if (kind != 3 && k >= 0 && k < 8 * beats_formed) y[k] = 40 * weight(pattern, l);
  end

  params[slot].tag = TAG_W'($urandom);
  params[slot].sync_pattern = pattern;
  params[slot].sm_len = 6'(sm_len);
  params[slot].sync_thresh = THRESH_W'((kind == 3) ? 16383 : (energy * 3) / 4 + 1);
  params[slot].zps_start = '0;
  params[slot].zps_beats = 5'd1;
  params[slot].zps_gap_log2 = 3'd2;
  params[slot].acq_beats = MODE_BEATS_W'(acq);
  params[slot].sync_beats = MODE_BEATS_W'(sync_beats);
  slot_phase[slot] = ANGLE_W'($urandom);
  slot_delta[slot] = ANGLE_W'($urandom);

  // Reference mark search
  for (int m = m_s; m < m_s + sync_beats && m < beats_formed && !found; m++) begin
    for (int o = 0; o < 8 && !found; o++) begin
      int c = 0;
      for (int l = 0; l < sm_len; l++) begin
        int k = 8 * m + o - sm_len + 1 + l;
        c += weight(pattern, l) * ((k >= 0) ? y[k] : 0);
      end
      if (c >= int'(params[slot].sync_thresh)) begin
        found = 1;
        mark_beat = m;
        mark_offset = o;
      end
    end
  end

  sector.slot = slot;
  sector.tag = params[slot].tag;
  sector.found = found;
  sector.mark_beat = mark_beat;
  sector.mark_offset = mark_offset;
  sector.length_error = length_error;
  sector.coef = '0;
  sector.phase = slot_phase[slot];
  sector.delta = slot_delta[slot];
  sector.short_read = 0;
  sector.period = '0;
  if (found) begin
    int k_end = 8 * mark_beat + mark_offset;
    int n = 8 * beats_formed - 1 - k_end;
    int count;
    m_d = (k_end + N_BITS) / 8;
    if (n > N_BITS) n = N_BITS;
    if (m_d > beats_formed - 1) m_d = beats_formed - 1;
    sector.period = period[m_d];
    sector.coef = coef[m_d];
    sector.short_read = n < N_BITS;
    count = (n + 7) / 8;
    if (count == 0) count = 1;
    for (int b = 0; b < count; b++) begin
      logic [7:0][OUT_W-1:0] beat_samples;
      for (int j = 0; j < 8; j++) begin
        int i = 8 * b + j;
        beat_samples[j] = (i < n) ? OUT_W'(y[k_end+1+i]) : '0;
      end
      sector.beats.push_back(beat_samples);
    end
    found_offsets[mark_offset]++;
  end else begin
    sector.beats.push_back('0);
  end
  mark_cases[found ? (sector.short_read ? 1 : 0) : 2]++;
  expected.push_back(sector);
  releasing.push_back(sector);

  for (int m = 0; m < beats_formed; m++) begin
    item.beat = '0;
    item.beat.read = READ_ID_W'(slot);
    item.beat.beat = BEAT_W'(m);
    item.beat.first = m == 0;
    item.beat.period = period[m];
    item.beat.sync_window = m >= m_s && m < m_s + sync_beats;
    for (int j = 0; j < 8; j++) item.y[j] = OUT_W'(y[8*m+j]);
    item.slot = slot;
    item.coef = coef[m];
    item.last_used = m == m_d;
    item.gap_after = (m == m_d && idle_tail && !sector.short_read) ? 200 : 0;
    issue_queue.push_back(item);
  end
  item.beat = '0;
  item.beat.end_token = 1'b1;
  item.beat.read = READ_ID_W'(slot);
  item.beat.beat = BEAT_W'(beats_formed);
  item.beat.length_error = length_error;
  item.y = '0;
  item.slot = slot;
  item.coef = '0;
  item.last_used = 1'b0;
  item.gap_after = 0;
  issue_queue.push_back(item);
endtask

// Output monitor
// Beat m_d of each found read, whose set is the read-back, is seen on the
// FIR outputs in read order.
localparam int FULL_LATENCY_MAX = 11;

always @(posedge clk) begin
  if (rst_n && sfir_valid && pipe[PIPE-1].last_used) last_used_cycles.push_back(cycle);
end

int beat_index = 0;
int last_take_cycle[READ_SLOTS];

always @(posedge clk) begin
  if (rst_n && m_valid && m_ready) begin
    if (expected.size() == 0) begin
      check(0, "output beat with no read");
    end else begin
      sector_t head;
      head = expected[0];
      check(m_user == head.tag, $sformatf("tuser %h, expected %h", m_user, head.tag));
      check(m_data == head.beats[beat_index], $sformatf(
            "sector %0d beat %0d: %h, expected %h (found %0d m_f %0d o %0d)", sectors_seen,
            beat_index, m_data, head.beats[beat_index], head.found, head.mark_beat,
            head.mark_offset));
      check(m_last == (beat_index == head.beats.size() - 1), $sformatf(
            "tlast %b on beat %0d of %0d", m_last, beat_index, head.beats.size()));
      check(done == m_last, "done without the last beat");
      if (m_last) begin
        check(done_found == 1'(head.found) && done_miss == !head.found &&
              done_short == 1'(head.short_read), $sformatf(
              "outcome flags %b%b%b, expected found %0d short %0d", done_found, done_short,
              done_miss, head.found, head.short_read));
        if (head.found) begin
          longint latency;
          latency = cycle - last_used_cycles.pop_front();
          // With the output always ready, a full sector's last beat leaves a
          // fixed time after beat m_d, whatever comes after that beat.
          if (ready_percent == 100 && !head.short_read) begin
            full_latency_checked++;
            if (latency > full_latency_worst) full_latency_worst = int'(latency);
            check(latency <= FULL_LATENCY_MAX, $sformatf(
                  "last beat of a full sector %0d cycles after beat m_d (o %0d)", latency,
                  head.mark_offset));
          end
          check(done_period == head.period, $sformatf(
                "period %h, expected %h", done_period, head.period));
          check(done_coef == head.coef && done_phase == head.phase &&
                done_delta == head.delta, "read-back coefficients or angles");
        end
        last_take_cycle[head.slot] = cycle;
        void'(expected.pop_front());
        beat_index = 0;
        sectors_seen++;
      end else begin
        beat_index++;
      end
    end
  end
end

// The angles arrive on the read's first beat, and each beat carries its own
// coefficient set.

// Release monitor
always @(posedge clk) begin
  if (rst_n && release_valid) begin
    if (releasing.size() == 0) begin
      check(0, "release with no read");
    end else begin
      check(release_read == READ_ID_W'(releasing[0].slot), $sformatf(
            "release of slot %0d, expected %0d", release_read, releasing[0].slot));
      slot_busy[releasing[0].slot] = 0;
      void'(releasing.pop_front());
    end
  end
end

task automatic run_sectors(input int reads, input int ready, input int issue_rate);
  int slot = 0;
  ready_percent = ready;
  issue_percent = issue_rate;
  for (int r = 0; r < reads; r++) begin
    int kind = $urandom_range(4);
    while (slot_busy[slot]) @(posedge clk);
    slot_busy[slot] = 1;
    sector_read(slot, (r < 40) ? r % 5 : kind, (r < 40) ? (r / 5) % 8 : $urandom_range(7),
                $urandom_range(4) == 0);
    slot = (slot + 1) % READ_SLOTS;
  end
  while (expected.size() != 0 || releasing.size() != 0) @(posedge clk);
endtask

initial begin
  @(zps_done);
  run_sectors(120, 100, 100);
  run_sectors(120, 60, 100);
  run_sectors(120, 90, 50);
  run_sectors(80, 10, 100);
  $display("sectors: %0d, full %0d short %0d miss %0d, marks at offsets %p", sectors_seen,
           mark_cases[0], mark_cases[1], mark_cases[2], found_offsets);
  for (int o = 0; o < 8; o++) check(found_offsets[o] > 0, $sformatf("no mark at offset %0d", o));
  $display("last beat of %0d full sectors with the output ready: at most %0d cycles after beat m_d",
           full_latency_checked, full_latency_worst);
  check(full_latency_checked > 0, "no full sector with the output ready");
  -> sync_done;
end
