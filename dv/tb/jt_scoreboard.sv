// Scoreboard that orders packets and host ops by cycle and checks both against the model.

class jt_packet_record;
  longint unsigned        cycle;
  longint unsigned        unheld;
  bit              [31:0] timestamp;
  int                     index;
  int                     length;
  int                     precolor;
  int                     tag;
  bit                     enable;
  bit                     metered;
  int                     distance;  // 0 when no packet of the meter is among the last nine taken

  bit                     expected_known;
  int                     meter_color;
  int                     mode;
  int                     expected_color;
  bit                     expected_drop;

  bit                     delivered;
  int                     delivered_color;
  bit                     delivered_drop;
  int                     delivered_tag;

  function string describe();
    return $sformatf(
        "packet tag %0h meter %0d length %0d precolor %0d cycle %0d time %0h",
        tag,
        index,
        length,
        precolor,
        cycle,
        timestamp
    );
  endfunction
endclass

typedef enum int {
  JT_EVENT_COMMIT,
  JT_EVENT_SNAPSHOT,
  JT_EVENT_COUNT,
  JT_EVENT_INIT
} jt_event_kind_e;

class jt_host_event;
  jt_event_kind_e         kind;
  int                     meter;
  jt_profile              profile;
  bit                     init;
  bit                     clear;
  longint unsigned        issue_cycle;  // no earlier than the command write
  longint unsigned        op_cycle;
  bit              [31:0] timestamp;
  bit                     resolved;
  bit                     check_snapshot;  // compare the snapshot registers

  // READBACK
  jt_profile              snap_profile;
  bit              [59:0] snap_committed;
  bit              [59:0] snap_excess;
  bit              [31:0] snap_time;
  bit              [31:0] packets                                           [3];
  bit              [39:0] bytes                                             [3];

  // MODEL RESULT
  jt_meter_state          expected;

  function new();
    snap_profile = new();
  endfunction
endclass

class jt_scoreboard;
  jt_model         model;
  jt_coverage      coverage;
  jt_packet_record pending_packets    [$];  // not yet applied to the model
  jt_packet_record open_packets       [$];  // applied or not, verdict not yet checked
  jt_host_event    events             [$];
  int              errors;
  int              max_messages;
  longint unsigned packets_checked;
  longint unsigned events_checked;
  longint unsigned verdicts_delivered;
  int              color_totals       [3];
  bit              trace;
  int              trace_meter;
  bit              keep_log;
  jt_packet_record log                [$];  // applied packets, when keep_log is set

  function new(jt_model model, jt_coverage coverage);
    this.model = model;
    this.coverage = coverage;
    max_messages = 20;
    trace = $test$plusargs("TRACE_HOST_OPS");
    if (!$value$plusargs("TRACE_METER=%d", trace_meter)) trace_meter = -1;
  endfunction

  function void report_error(string message);
    errors++;
    if (errors <= max_messages) $error("scoreboard: %s", message);
    else if (errors == max_messages + 1) $error("scoreboard: further errors are counted only");
  endfunction

  // RESET
  // Ops in flight at a reset are dropped by the design, and init clears every meter.
  function void reset();
    pending_packets.delete();
    open_packets.delete();
    events.delete();
    model.reset();
  endfunction

  // PACKETS
  function void add_packet(jt_packet_record record);
    pending_packets.push_back(record);
    open_packets.push_back(record);
    process();
  endfunction

  function void add_verdict(int color, bit drop, int tag, longint unsigned unheld);
    jt_packet_record record;
    verdicts_delivered++;
    foreach (open_packets[position]) begin
      if (!open_packets[position].delivered) begin
        record = open_packets[position];
        break;
      end
    end
    if (record == null) begin
      report_error($sformatf("verdict tag %0h without a descriptor at unheld cycle %0d", tag, unheld
                   ));
      return;
    end
    if (record.unheld + 14 != unheld)
      report_error($sformatf(
                   "%s delivered after %0d unheld cycles, expected 14",
                   record.describe(),
                   unheld - record.unheld
                   ));
    if (record.tag != tag)
      report_error($sformatf("%s delivered with tag %0h", record.describe(), tag));
    record.delivered = 1;
    record.delivered_color = color;
    record.delivered_drop = drop;
    record.delivered_tag = tag;
    if (record.expected_known) compare(record);
    retire();
  endfunction

  // A verdict due in this unheld cycle that did not appear is missing.
  function void check_missing(longint unsigned unheld);
    foreach (open_packets[position]) begin
      if (!open_packets[position].delivered) begin
        if (open_packets[position].unheld + 14 <= unheld) begin
          report_error($sformatf("%s got no verdict", open_packets[position].describe()));
          open_packets[position].delivered = 1;
          open_packets[position].delivered_color = -1;
        end
        break;
      end
    end
  endfunction

  function void compare(jt_packet_record record);
    if (record.delivered_color < 0) return;
    packets_checked++;
    if (record.delivered_color != record.expected_color || record.delivered_drop != record.expected_drop)
      report_error($sformatf(
                   "%s verdict color %0d drop %0d, model color %0d drop %0d (meter color %0d)",
                   record.describe(),
                   record.delivered_color,
                   record.delivered_drop,
                   record.expected_color,
                   record.expected_drop,
                   record.meter_color
                   ));
  endfunction

  // Drop records that are delivered and checked from the head of the open list.
  function void retire();
    while (open_packets.size() > 0 && open_packets[0].delivered && open_packets[0].expected_known) begin
      void'(open_packets.pop_front());
    end
  endfunction

  function int outstanding();
    int count = 0;
    foreach (open_packets[position]) if (!open_packets[position].delivered) count++;
    return count;
  endfunction

  // HOST EVENTS
  function jt_host_event open_event(jt_event_kind_e kind, int meter, longint unsigned issue_cycle);
    jt_host_event event_item = new();
    event_item.kind = kind;
    event_item.meter = meter;
    event_item.issue_cycle = issue_cycle;
    events.push_back(event_item);
    return event_item;
  endfunction

  function void cancel_event(jt_host_event event_item);
    foreach (events[position]) begin
      if (events[position] == event_item) begin
        events.delete(position);
        break;
      end
    end
    process();
  endfunction

  function void resolve_event(jt_host_event event_item, longint unsigned op_cycle,
                              bit [31:0] timestamp);
    event_item.op_cycle  = op_cycle;
    event_item.timestamp = timestamp;
    event_item.resolved  = 1;
    if (op_cycle < event_item.issue_cycle)
      report_error($sformatf(
                   "command on meter %0d reports time %0h, before it was written",
                   event_item.meter,
                   timestamp
                   ));
    process();
  endfunction

  // ORDERED APPLICATION
  // Packets and host ops are applied in cycle order. A packet waits while a command that was
  // written no later than its cycle has not reported its time.
  function void process();
    forever begin
      longint unsigned blocked = 64'hFFFF_FFFF_FFFF_FFFF;
      int next_event = -1;
      longint unsigned event_cycle = 64'hFFFF_FFFF_FFFF_FFFF;
      longint unsigned packet_cycle = 64'hFFFF_FFFF_FFFF_FFFF;

      foreach (events[position]) begin
        if (!events[position].resolved) begin
          if (events[position].issue_cycle < blocked) blocked = events[position].issue_cycle;
        end else if (events[position].op_cycle < event_cycle) begin
          event_cycle = events[position].op_cycle;
          next_event  = position;
        end
      end
      if (pending_packets.size() > 0) packet_cycle = pending_packets[0].cycle;

      if (next_event >= 0 && event_cycle < packet_cycle) begin
        if (event_cycle >= blocked) return;
        apply_event(events[next_event]);
        events.delete(next_event);
      end else if (pending_packets.size() > 0) begin
        if (packet_cycle >= blocked) return;
        apply_packet(pending_packets.pop_front());
      end else begin
        return;
      end
    end
  endfunction

  function void apply_packet(jt_packet_record record);
    jt_profile profile;
    if (record.metered) begin
      model.packet(record.index, record.cycle, record.timestamp, record.length, record.precolor,
                   record.meter_color, record.expected_color, record.expected_drop);
      profile = model.state(record.index).profile;
      record.mode = profile.mode;
      color_totals[record.meter_color]++;
      if (coverage != null)
        coverage.sample_packet(record.mode, record.precolor, record.meter_color,
                               profile.action[record.meter_color], record.distance);
    end else begin
      record.meter_color = JT_RED;
      record.expected_color = record.enable ? JT_RED : ((record.precolor == 3) ? JT_RED : record.precolor);
      record.expected_drop = 0;
    end
    record.expected_known = 1;
    if (record.metered && record.index == trace_meter) begin
      jt_meter_state state = model.state(record.index);
      $display("scoreboard: %s meter color %0d, buckets now %h %h", record.describe(),
               record.meter_color, state.committed, state.excess);
    end
    if (keep_log) log.push_back(record);
    if (record.delivered) compare(record);
    retire();
  endfunction

  function void apply_event(jt_host_event event_item);
    jt_meter_state expected;
    events_checked++;
    if (trace)
      $display(
          "scoreboard: host op %s on meter %0d at cycle %0d, time %0h",
          event_item.kind.name(),
          event_item.meter,
          event_item.op_cycle,
          event_item.timestamp
      );
    case (event_item.kind)
      JT_EVENT_COMMIT: begin
        model.commit(event_item.meter, event_item.op_cycle, event_item.timestamp,
                     event_item.profile, event_item.init);
        expected = model.state(event_item.meter).copy();
        if (event_item.check_snapshot) compare_snapshot(event_item, expected, "commit");
      end
      JT_EVENT_SNAPSHOT: begin
        expected = model.snapshot(event_item.meter, event_item.op_cycle, event_item.timestamp);
        compare_snapshot(event_item, expected, "snapshot");
      end
      JT_EVENT_INIT: begin
        model.reset();
        expected = model.state(event_item.meter).copy();
      end
      default: begin
        bit [31:0] packets[3];
        bit [39:0] bytes  [3];
        model.count_read(event_item.meter, event_item.clear, packets, bytes);
        expected = model.state(event_item.meter).copy();
        expected.packets = packets;
        expected.bytes = bytes;
        foreach (packets[color]) begin
          if (packets[color] != event_item.packets[color] || bytes[color] != event_item.bytes[color])
            report_error($sformatf(
                         "counter read meter %0d time %0h color %0d: packets %0d bytes %0d, model %0d and %0d",
                         event_item.meter,
                         event_item.timestamp,
                         color,
                         event_item.packets[color],
                         event_item.bytes[color],
                         packets[color],
                         bytes[color]
                         ));
        end
      end
    endcase
    event_item.expected = expected;
  endfunction

  function void compare_snapshot(jt_host_event event_item, jt_meter_state expected, string what);
    if (!event_item.snap_profile.same_as(expected.profile))
      report_error($sformatf(
                   "%s meter %0d profile [%s], model [%s]",
                   what,
                   event_item.meter,
                   event_item.snap_profile.describe(),
                   expected.profile.describe()
                   ));
    if (event_item.snap_committed != expected.committed || event_item.snap_excess != expected.excess)
      report_error($sformatf(
                   "%s meter %0d time %0h buckets %h %h, model %h %h",
                   what,
                   event_item.meter,
                   event_item.timestamp,
                   event_item.snap_committed,
                   event_item.snap_excess,
                   expected.committed,
                   expected.excess
                   ));
    if (event_item.snap_time != event_item.timestamp)
      report_error($sformatf(
                   "%s meter %0d update time %0h, command time %0h",
                   what,
                   event_item.meter,
                   event_item.snap_time,
                   event_item.timestamp
                   ));
  endfunction

  function bit idle();
    return pending_packets.size() == 0 && events.size() == 0 && outstanding() == 0;
  endfunction

  function void final_check();
    if (pending_packets.size() != 0 || events.size() != 0)
      report_error(
          $sformatf(
          "%0d packets and %0d host ops never applied", pending_packets.size(), events.size()));
    if (outstanding() != 0) report_error($sformatf("%0d verdicts never delivered", outstanding()));
  endfunction
endclass
