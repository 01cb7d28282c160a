// Queue-manager model: packet FIFOs per queue and the heads they offer.

class jt_shp_qm;
  int num_queues;
  string name = "qm";
  int unsigned errors;

  // ARRIVALS
  bit enabled;
  int unsigned arrival_percent = 30;  // chance of an arrival in a cycle
  int unsigned burst_max = 4;  // packets of one arrival, all to one queue
  int unsigned hot_percent = 30;
  int hot_queues[$];
  int unsigned hot_node_percent = 20;
  int hot_node = 0;
  int length_kind = JT_SHP_LENGTH_MIXED;
  int unsigned depth_max = 24;
  int active_queues[$];  // arrivals go only here when not empty

  // HEADS
  int unsigned head_now_percent = 50;  // next head in the cycle of the dequeue
  int unsigned head_delay_max = 12;
  int unsigned duplicate_percent = 0;
  int unsigned range_percent = 0;
  int unsigned range_edge_percent = 0;  // out-of-range heads for queue Q itself
  bit illegal_hold;

  // STATE
  int fifo[][$];
  bit outstanding[];  // head sent and not yet dequeued
  bit waiting[];  // in the ready list
  longint unsigned ready_at[];
  int ready_list[$];
  longint unsigned arrivals;
  longint unsigned heads_sent;
  longint unsigned duplicates_sent;
  longint unsigned ranges_sent;

  function new(int num_queues);
    this.num_queues = num_queues;
    fifo = new[num_queues];
    outstanding = new[num_queues];
    waiting = new[num_queues];
    ready_at = new[num_queues];
  endfunction

  function void error(string message);
    errors++;
    $error("%s: %s", name, message);
  endfunction

  // Every packet stays queued. A reset drops the heads, so each non-empty queue sends its head
  // again from the first cycle after it.
  function void on_reset();
    ready_list.delete();
    foreach (fifo[q]) begin
      outstanding[q] = 0;
      waiting[q] = 0;
      if (fifo[q].size() != 0) make_ready(q, 0);
    end
  endfunction

  function void make_ready(int queue, longint unsigned cycle);
    ready_at[queue] = cycle;
    if (!waiting[queue]) begin
      waiting[queue] = 1;
      ready_list.push_back(queue);
    end
  endfunction

  function int pick_length();
    int unsigned roll = $urandom_range(0, 99);
    case (length_kind)
      JT_SHP_LENGTH_SHORT: return (roll < 5) ? 0 : $urandom_range(1, 128);
      JT_SHP_LENGTH_LONG: return (roll < 20) ? 16383 : $urandom_range(1500, 16383);
      default: begin
        if (roll < 2) return 0;
        if (roll < 10) return $urandom_range(1, 63);
        if (roll < 45) return 64;
        if (roll < 80) return $urandom_range(65, 1518);
        if (roll < 92) return $urandom_range(1519, 9216);
        if (roll < 97) return $urandom_range(9217, 16382);
        return 16383;
      end
    endcase
  endfunction

  function int pick_queue();
    int unsigned roll = $urandom_range(0, 99);
    if (active_queues.size() != 0) return active_queues[$urandom_range(0, active_queues.size() - 1)];
    if (roll < hot_percent && hot_queues.size() != 0)
      return hot_queues[$urandom_range(0, hot_queues.size() - 1)];
    if (roll < hot_percent + hot_node_percent) begin
      int queue = hot_node * 16 + $urandom_range(0, 15);
      if (queue < num_queues) return queue;
    end
    return $urandom_range(0, num_queues - 1);
  endfunction

  // Add one packet to a queue and offer its head if it is at the front.
  function void push_packet(int queue, int length, longint unsigned cycle);
    if (fifo[queue].size() >= depth_max) return;
    fifo[queue].push_back(length);
    arrivals++;
    if (fifo[queue].size() == 1 && !outstanding[queue]) make_ready(queue, cycle);
  endfunction

  function void arrive(longint unsigned cycle);
    int queue;
    int count;
    if (!enabled || $urandom_range(0, 99) >= arrival_percent) return;
    queue = pick_queue();
    count = $urandom_range(1, burst_max);
    repeat (count) push_packet(queue, pick_length(), cycle);
  endfunction

  // DEQUEUE
  // The next head may go out in the same cycle as the dequeue.
  function void on_dequeue(int queue, int length, longint unsigned cycle);
    if (queue >= num_queues || fifo[queue].size() == 0 || !outstanding[queue]) begin
      error($sformatf("dequeue of queue %0d with no head sent", queue));
      return;
    end
    if (fifo[queue][0] != length)
      error($sformatf("dequeue of queue %0d with length %0d, head length %0d", queue, length,
                      fifo[queue][0]));
    void'(fifo[queue].pop_front());
    outstanding[queue] = 0;
    if (fifo[queue].size() != 0) begin
      longint unsigned delay = 0;
      if ($urandom_range(0, 99) >= head_now_percent) begin
        delay = $urandom_range(1, head_delay_max);
        if ($urandom_range(0, 19) == 0) delay += $urandom_range(0, 20 * head_delay_max);
      end
      make_ready(queue, cycle + delay);
    end
  endfunction

  // HEAD OF THIS CYCLE
  // Takes one ready queue from the front of the ready list, or sends an illegal head when a test
  // asks for them.
  function void next_head(longint unsigned cycle, output bit valid, output int queue,
                          output int length);
    valid = 0;
    queue = 0;
    length = 0;
    if (!illegal_hold && range_percent != 0 && num_queues < 4096 &&
        $urandom_range(0, 99) < range_percent) begin
      valid = 1;
      if (range_edge_percent != 0 && $urandom_range(0, 99) < range_edge_percent)
        queue = num_queues;
      else queue = $urandom_range(num_queues, 4095);
      length = pick_length();
      ranges_sent++;
      return;
    end
    if (!illegal_hold && duplicate_percent != 0 && $urandom_range(0, 99) < duplicate_percent) begin
      int candidate = $urandom_range(0, num_queues - 1);
      if (outstanding[candidate]) begin
        valid = 1;
        queue = candidate;
        length = pick_length();
        duplicates_sent++;
        return;
      end
    end
    for (int position = 0; position < ready_list.size() && position < 8; position++) begin
      int candidate = ready_list[position];
      if (ready_at[candidate] <= cycle) begin
        ready_list.delete(position);
        waiting[candidate] = 0;
        if (fifo[candidate].size() == 0 || outstanding[candidate]) begin
          position--;
          continue;
        end
        valid = 1;
        queue = candidate;
        length = fifo[candidate][0];
        outstanding[candidate] = 1;
        heads_sent++;
        return;
      end
    end
  endfunction

  function int backlog();
    int total = 0;
    foreach (fifo[q]) total += fifo[q].size();
    return total;
  endfunction
endclass
