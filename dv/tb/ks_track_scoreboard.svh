localparam bit [15:0] R_TRACK_CTRL = 'h4020;
localparam bit [15:0] R_TRACK_MIN_COUNT = 'h4024;
localparam bit [15:0] R_TRACK_GAIN = 'h4028;
localparam bit [15:0] R_TRACK_DEAD_BAND = 'h402C;
localparam bit [15:0] R_TRACK_STEP_MAX = 'h4030;
localparam bit [15:0] R_TRACK_LIMIT = 'h4034;
localparam bit [15:0] R_TRACK_MOVES = 'h4038;
localparam bit [15:0] R_TRACK_SELECT = 'h403C;
localparam bit [15:0] R_TRACK_LOW = 'h4040;
localparam bit [15:0] R_TRACK_HIGH = 'h4044;
localparam bit [15:0] R_TRACK_STATE = 'h4048;
localparam bit [15:0] R_TRACK_OFFSET = 'h4080;

localparam int RECIPE_RELATIVE = 1 << 24;
localparam int TRACK_STATE_SET = 1 << 8;
localparam int TRACK_STATE_PENDING = 1 << 9;
localparam int TRACK_NO_ANCHOR = -1000;

// the sequencer's copy of the table and enable trails the table by this many cycles
localparam int TRACK_MIRROR_LAG = 2;

// one value of the table, from the first to the last cycle in which it may have been held
typedef struct {
  int value;
  longint unsigned first;
  longint unsigned last;
} track_span_t;

localparam longint unsigned TRACK_OPEN = 64'hFFFF_FFFF_FFFF_FFFF;

class ks_track_scoreboard;
  ks_scoreboard sb;

  track_span_t offsets[32][$];
  track_span_t enables[$];
  int die_class[128];

  // move settings as firmware last wrote them
  int min_count;
  int gain;
  int dead_band;
  int step_max;
  int limit;

  // A move that the model has decided and not yet served. Its new offset may reach the table at
  // any cycle from the senses of the frame that decided it, because the testbench only learns of
  // the move from the registers.
  bit pending[32];
  int target[32];
  longint unsigned pending_first[32];

  int checked;
  int checked_exact;

  function new(ks_scoreboard owner);
    sb = owner;
    restart();
  endfunction

  function void restart();
    foreach (offsets[c]) begin
      offsets[c].delete();
      offsets[c].push_back('{0, cycle, TRACK_OPEN});
    end
    enables.delete();
    enables.push_back('{0, cycle, TRACK_OPEN});
    pending = '{default: 0};
    min_count = 4096;
    gain = 16;
    dead_band = 2;
    step_max = 16;
    limit = 64;
  endfunction

  function void on_reset();
    void'(ks_track_reset());
    restart();
  endfunction

  function int current_offset(int die_class_value);
    return offsets[die_class_value][$].value;
  endfunction

  function bit current_enable();
    return enables[$].value != 0;
  endfunction

  // firmware changes, from the cycle the write was offered to the cycle after its response
  function void offset_written(int die_class_value, int value, longint unsigned offered);
    offsets[die_class_value][$].last = cycle + 1;
    offsets[die_class_value].push_back('{value, offered, TRACK_OPEN});
    if (pending[die_class_value]) sb.hit("track move cancelled by an offset write");
    pending[die_class_value] = 0;
    void'(ks_track_write_offset(die_class_value, value));
  endfunction

  function void enable_written(bit value, longint unsigned offered);
    enables[$].last = cycle + 1;
    enables.push_back('{value, offered, TRACK_OPEN});
    if (!value) begin
      foreach (pending[c]) if (pending[c]) sb.hit("track move cancelled by disabling");
      pending = '{default: 0};
    end
    void'(ks_track_enable(value));
  endfunction

  function void cleared();
    foreach (pending[c]) if (pending[c]) sb.hit("track move cancelled by CLEAR");
    pending = '{default: 0};
    void'(ks_track_clear());
  endfunction

  function void params_written();
    void'(ks_track_params(min_count, gain, dead_band, step_max, limit));
  endfunction

  function int predicted_offset(int die_class_value);
    int step = ks_track_step(ks_track_low(die_class_value), ks_track_high(die_class_value), gain,
                             dead_band, step_max);
    return ks_track_new_offset(ks_track_anchor(die_class_value), step, limit);
  endfunction

  // the model's count of a frame has just run
  function void after_count(ks_job job);
    longint unsigned first = job.sense_cycle[0] < job.sense_cycle[1] ? job.sense_cycle[0] : job.sense_cycle[1];
    for (int c = 0; c < 32; c++)
      if (ks_track_pending(c) && !pending[c]) begin
        pending[c] = 1;
        target[c] = predicted_offset(c);
        pending_first[c] = first;
        sb.hit("track move decided");
      end
  endfunction

  // The registers show the move of a class done. Lower classes go first, as the move engine takes
  // them.
  function void serve(int die_class_value, longint unsigned seen);
    int previous = ks_track_offset(die_class_value);
    int changed;
    if (!pending[die_class_value] || !ks_track_pending(die_class_value)) begin
      tb_error($sformatf("class %0d: a move was served with none pending in the model", die_class_value));
      return;
    end
    changed = ks_track_move(die_class_value);
    pending[die_class_value] = 0;
    if (changed < 0) tb_error($sformatf("class %0d: the model refused the move", die_class_value));
    if (changed == 1) begin
      if (ks_track_offset(die_class_value) != target[die_class_value])
        tb_error($sformatf("class %0d: the model moved to %0d, its step arithmetic gives %0d",
                           die_class_value, ks_track_offset(die_class_value), target[die_class_value]));
      offsets[die_class_value][$].last = seen;
      offsets[die_class_value].push_back('{ks_track_offset(die_class_value), pending_first[die_class_value],
                                           TRACK_OPEN});
      void'(ks_llr_table_default(die_class_value));
      sb.hit("track move");
      if (ks_track_offset(die_class_value) == limit || ks_track_offset(die_class_value) == -limit)
        sb.hit("track move at the limit");
    end else begin
      if (ks_track_offset(die_class_value) != previous)
        tb_error($sformatf("class %0d: the model reports no change, but T went from %0d to %0d", die_class_value,
                           previous, ks_track_offset(die_class_value)));
      sb.hit("track move without a change");
    end
  endfunction

  function void values_between(ref track_span_t spans[$], input longint unsigned from, longint unsigned to,
                               ref int values[$]);
    foreach (spans[i])
      if (spans[i].first <= to && spans[i].last >= from && !(spans[i].value inside {values}))
        values.push_back(spans[i].value);
  endfunction

  // A sense carries what the rule gives for the table's T[c] and enable as the sequencer's copy
  // held them at its pass start. That start lies between the job's previous settled event and the
  // request.
  function void check_sense(ks_job job, int replica, int pass, int offsets_seen, longint unsigned pass_start);
    int die_index = job.channel[replica] * 8 + job.die[replica];
    int die_class_value = die_class[die_index];
    int entry = pass == 0 ? 0 : sb.recipe_offsets[job.recipe][pass];
    longint unsigned from = pass_start > TRACK_MIRROR_LAG ? pass_start - TRACK_MIRROR_LAG : 0;
    longint unsigned to = cycle > TRACK_MIRROR_LAG ? cycle - TRACK_MIRROR_LAG : 0;
    int enable_values[$];
    int offset_values[$];
    bit matched = 0;
    string given = "";

    values_between(enables, from, to, enable_values);
    values_between(offsets[die_class_value], from, to, offset_values);
    if (pending[die_class_value] && pending_first[die_class_value] <= to && !(target[die_class_value] inside {offset_values}))
      offset_values.push_back(target[die_class_value]);
    foreach (enable_values[e])
      foreach (offset_values[t]) begin
        int expected = ks_sense_offsets(entry, pass, enable_values[e], offset_values[t]) & 'hFFFFFF;
        if (expected == offsets_seen) matched = 1;
        given = {given, $sformatf(" %h (enable %0d, T %0d)", expected, enable_values[e], offset_values[t])};
      end
    checked++;
    if (!matched) begin
      tb_error($sformatf("%s replica %0d pass %0d, class %0d: offsets %h, the rule gives%s", job.name(), replica, pass,
                         die_class_value, offsets_seen, given));
      return;
    end
    if (enable_values.size() == 1 && offset_values.size() == 1) checked_exact++;
    else sb.hit("track sense with two possible values");
    if (enable_values.size() == 1 && enable_values[0] == 1) begin
      if (pass == 0) sb.hit("track sense of pass 0 at T");
      else if (entry & RECIPE_RELATIVE) begin
        sb.hit("track sense of a relative entry");
        if (offset_values[0] != 0) sb.hit("track sense of a relative entry with T nonzero");
        for (int plane = 0; plane < 3; plane++) begin
          int sum = $signed(8'(entry >> (8 * plane))) + offset_values[0];
          if (sum > 127 || sum < -128) sb.hit("track sense saturated");
        end
      end else if (offset_values[0] != 0) sb.hit("track sense of an absolute entry with T nonzero");
    end
    if (enable_values.size() == 1 && enable_values[0] == 0 && offset_values.size() == 1 && offset_values[0] != 0)
      sb.hit("track sense while disabled with T nonzero");
  endfunction
endclass
