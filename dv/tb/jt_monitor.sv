// Monitor of descriptors, verdicts and register writes that change how packets are taken.

class jt_monitor;
  virtual jt_tb_if        vif;
  jt_scoreboard           sb;
  int                     num_meters;
  int                     time_width;
  bit              [31:0] time_mask;

  // REGISTER OFFSETS
  int unsigned            control_offset;
  int unsigned            meter_limit_offset;
  int unsigned            time_offset;
  int unsigned            error_count_offset;

  // MIRRORS
  longint unsigned        cycle;  // every sampled clock since the start
  longint unsigned        unheld;  // unheld clocks out of reset
  bit              [31:0] time_base;  // value in the next cycle
  bit              [31:0] last_time;  // value in the last sampled cycle
  bit                     enable;
  int                     meter_limit;
  bit              [31:0] error_count;
  bit                     last_out_of_range;  // taken in the previous cycle, counted in this one
  bit                     in_reset;
  longint unsigned        reset_count;
  longint unsigned        taken;
  longint unsigned        taken_metered;

  // WRITE CAPTURE
  bit              [11:0] write_address;
  bit              [31:0] write_data;
  bit                     response_seen;

  // VERDICT PORT HISTORY
  bit                     last_valid_cycle;
  bit                     last_hold;
  bit              [19:0] last_outputs;
  longint unsigned        last_taken_unheld[int];

  function new(virtual jt_tb_if vif, jt_scoreboard sb, int num_meters, int time_width);
    this.vif = vif;
    this.sb = sb;
    this.num_meters = num_meters;
    this.time_width = time_width;
    time_mask = (time_width >= 32) ? 32'hFFFF_FFFF : (32'h1 << time_width) - 1;
    meter_limit = num_meters;
    in_reset = 1;
  endfunction

  // The cycle in which an op with this timestamp was taken, counting back from the last sample.
  function longint unsigned cycle_of(bit [31:0] timestamp);
    return cycle - longint'((last_time - timestamp) & time_mask);
  endfunction

  task run();
    forever begin
      @(vif.monitor_cb);
      sample ();
    end
  endtask

  function void sample ();
    bit              [19:0] outputs;
    bit                     hold;
    bit                     time_load;
    bit              [31:0] load_value;
    longint unsigned        slot;
    bit                     out_of_range = 0;

    cycle++;
    hold = vif.monitor_cb.hold;
    outputs = {
      vif.monitor_cb.down_valid,
      vif.monitor_cb.down_color,
      vif.monitor_cb.down_drop,
      vif.monitor_cb.down_tag
    };

    // RESET
    if (vif.monitor_cb.rst_n !== 1'b1) begin
      if (vif.monitor_cb.down_valid !== 1'b0)
        sb.report_error($sformatf("verdict valid is %b in reset", vif.monitor_cb.down_valid));
      if (!in_reset) begin
        sb.reset();
        reset_count++;
      end
      in_reset = 1;
      time_base = 0;
      enable = 0;
      meter_limit = num_meters;
      error_count = 0;
      last_out_of_range = 0;
      response_seen = 0;
      last_valid_cycle = 0;
      last_taken_unheld.delete();
      return;
    end
    in_reset  = 0;
    last_time = time_base;

    // REGISTER WRITES
    // A write takes effect in the cycle its response is raised. A descriptor taken in the cycle
    // before is counted in that same cycle, so an ERROR_COUNT clear keeps it.
    time_load = 0;
    if (vif.monitor_cb.axi_awvalid && vif.monitor_cb.axi_awready)
      write_address = vif.monitor_cb.axi_awaddr;
    if (vif.monitor_cb.axi_wvalid && vif.monitor_cb.axi_wready)
      write_data = vif.monitor_cb.axi_wdata;
    if (vif.monitor_cb.axi_bvalid && !response_seen && vif.monitor_cb.axi_bresp == 2'b00) begin
      if (write_address == control_offset) enable = write_data[0];
      else if (write_address == meter_limit_offset) meter_limit = write_data[15:0];
      else if (write_address == error_count_offset) error_count = {31'b0, last_out_of_range};
      else if (write_address == time_offset) begin
        time_load  = 1;
        load_value = write_data & time_mask;
      end
    end
    response_seen = vif.monitor_cb.axi_bvalid && !vif.monitor_cb.axi_bready;

    // A loaded value is the time base already in the cycle its response is raised.
    if (time_load) last_time = load_value;

    // VERDICT PORTS
    if (!outputs[19] && outputs[18:0] != 0)
      sb.report_error($sformatf("verdict outputs %h while valid is low", outputs[18:0]));
    if (last_valid_cycle && last_hold && outputs != last_outputs)
      sb.report_error($sformatf(
                      "verdict outputs changed from %h to %h under hold", last_outputs, outputs));
    slot = unheld;
    if (!hold) begin
      if (outputs[19]) sb.add_verdict(int'(outputs[18:17]), outputs[16], int'(outputs[15:0]), slot);
      sb.check_missing(slot);
    end

    // DESCRIPTORS
    if (!hold && vif.monitor_cb.valid) begin
      jt_packet_record record = new();
      record.cycle = cycle;
      record.unheld = slot;
      record.timestamp = last_time;
      record.index = vif.monitor_cb.index;
      record.length = vif.monitor_cb.length;
      record.precolor = vif.monitor_cb.precolor;
      record.tag = vif.monitor_cb.tag;
      record.enable = enable;
      record.metered = enable && record.index < meter_limit;
      out_of_range = enable && !record.metered;
      if (out_of_range && error_count != 32'hFFFF_FFFF) error_count++;
      if (record.metered) begin
        if (last_taken_unheld.exists(record.index) && slot - last_taken_unheld[record.index] <= 9)
          record.distance = int'(slot - last_taken_unheld[record.index]);
        last_taken_unheld[record.index] = slot;
        taken_metered++;
      end
      taken++;
      sb.add_packet(record);
    end

    if (!hold) unheld++;
    last_out_of_range = out_of_range;
    last_hold = hold;
    last_outputs = outputs;
    last_valid_cycle = 1;
    time_base = (last_time + 1) & time_mask;
  endfunction
endclass
