// Descriptor and hold stimulus, drawn by $urandom each cycle.

typedef enum int {
  JT_HOLD_OFF,
  JT_HOLD_SINGLE,
  JT_HOLD_RUNS,
  JT_HOLD_PERCENT,
  JT_HOLD_BURST
} jt_hold_mode_e;

class jt_hold_driver;
  jt_hold_mode_e mode;
  int            percent;
  int            run_left;
  int            run_max;
  int            hold_window;  // clocks over which at least a tenth must be unheld
  int            window_clocks;
  int            window_unheld;
  int            burst_running;  // unheld clocks, then burst_held held clocks, repeated
  int            burst_held;
  int            burst_position;

  function new(int time_width);
    mode = JT_HOLD_OFF;
    percent = 75;
    run_max = 200;
    hold_window = 1 << (time_width - 2);
  endfunction

  function void set_mode(jt_hold_mode_e mode, int percent = 75);
    this.mode = mode;
    this.percent = percent;
    run_left = 0;
  endfunction

  // The caller picks a pattern that meets the hold limit in every window by itself.
  function void set_burst(int running, int held);
    mode = JT_HOLD_BURST;
    burst_running = running;
    burst_held = held;
    burst_position = 0;
  endfunction

  function void restart();
    run_left = 0;
    window_clocks = 0;
    window_unheld = 0;
  endfunction

  // Returns the hold for the next cycle.
  function bit next();
    bit hold;
    case (mode)
      JT_HOLD_OFF: hold = 0;
      JT_HOLD_SINGLE: hold = ($urandom_range(19) == 0);
      JT_HOLD_RUNS: begin
        if (run_left > 0) begin
          run_left--;
          hold = 1;
        end else if ($urandom_range(199) == 0) begin
          run_left = (($urandom_range(19) == 0) ? $urandom_range(1500, 500) :
                      $urandom_range(run_max, 2)) - 1;
          hold = 1;
        end else begin
          hold = ($urandom_range(29) == 0);
        end
      end
      JT_HOLD_BURST: begin
        hold = (burst_position >= burst_running);
        burst_position = (burst_position + 1 == burst_running + burst_held) ? 0 :
            burst_position + 1;
        return hold;
      end
      default: hold = ($urandom_range(99) < percent);
    endcase

    // The upstream limit asks for 10% unheld clocks in every window, and we keep a margin.
    if (window_clocks >= hold_window) begin
      window_clocks = 0;
      window_unheld = 0;
    end
    if (hold && (window_unheld * 100 < window_clocks * 11) && window_clocks > 100) hold = 0;
    window_clocks++;
    if (!hold) window_unheld++;
    return hold;
  endfunction
endclass

class jt_desc_driver;
  virtual jt_tb_if vif;
  int              num_meters;
  int              idle_gap;

  // KNOBS
  bit              enabled;
  bit              worst_upstream;  // exactly one idle slot in every idle_gap unheld cycles
  int              load_percent;
  int              hot_meters                                                               [ $];
  int              hot_percent;
  int              repeat_percent;  // reuse the meter taken 1 to 9 unheld cycles before
  int              fixed_distance;  // above zero, cycle over this many hot meters
  int              out_of_range_percent;
  int              index_limit;  // indices are drawn below this value
  int              length_min;
  int              length_max;
  bit              length_mix;
  int              precolor_max;

  // STATE
  int              busy_run;
  int              history                                                                  [10];
  int              cycle_position;
  int unsigned     next_tag;
  longint unsigned taken;

  function new(virtual jt_tb_if vif, int num_meters, int idle_gap);
    this.vif = vif;
    this.num_meters = num_meters;
    this.idle_gap = idle_gap;
    load_percent = 70;
    hot_percent = 80;
    repeat_percent = 40;
    out_of_range_percent = 1;
    index_limit = num_meters;
    length_min = 0;
    length_max = 16383;
    length_mix = 1;
    precolor_max = 3;
    foreach (history[position]) history[position] = -1;
    for (int meter = 0; meter < 4 && meter < num_meters; meter++) hot_meters.push_back(meter);
  endfunction

  function int draw_length();
    int pick;
    if (!length_mix) return $urandom_range(length_max, length_min);
    pick = $urandom_range(99);
    if (pick < 10) return 64;
    if (pick < 30) return $urandom_range(63, 0);
    if (pick < 70) return $urandom_range(1518, 64);
    if (pick < 90) return $urandom_range(9216, 1519);
    return $urandom_range(16383, 9217);
  endfunction

  function int draw_index();
    if (fixed_distance > 0) begin
      cycle_position = (cycle_position + 1) % fixed_distance;
      return hot_meters[cycle_position%hot_meters.size()];
    end
    if (out_of_range_percent > 0 && $urandom_range(99) < out_of_range_percent)
      return $urandom_range(32767, (index_limit < 32767) ? index_limit : 32767);
    if ($urandom_range(99) < repeat_percent) begin
      int distance = $urandom_range(9, 1);
      if (history[distance-1] >= 0) return history[distance-1];
    end
    if (hot_meters.size() > 0 && $urandom_range(99) < hot_percent)
      return hot_meters[$urandom_range(hot_meters.size()-1)];
    return $urandom_range(index_limit - 1);
  endfunction

  function void restart();
    busy_run = 0;
    cycle_position = 0;
    next_tag = 0;
    foreach (history[position]) history[position] = -1;
  endfunction

  function void shift_history(int index);
    for (int position = 9; position > 0; position--) history[position] = history[position-1];
    history[0] = index;
  endfunction

  // Drives the descriptor for the next cycle, given its hold.
  function void step(bit hold);
    bit offer;
    if (hold) return;

    if (!enabled) offer = 0;
    else if (busy_run >= idle_gap - 1) offer = 0;
    else if (worst_upstream) offer = 1;
    else offer = ($urandom_range(99) < load_percent);

    if (offer) begin
      int index = draw_index();
      shift_history(index);
      busy_run++;
      vif.valid = 1;
      vif.index = 15'(index);
      vif.length = 14'(draw_length());
      vif.precolor = 2'($urandom_range(precolor_max));
      vif.tag = 16'(next_tag++);
      taken++;
    end else begin
      busy_run = 0;
      vif.valid = 0;
      vif.index = 15'($urandom());
      vif.length = 14'($urandom());
      vif.precolor = 2'($urandom());
      vif.tag = 16'($urandom());
      shift_history(-1);
    end
  endfunction
endclass
