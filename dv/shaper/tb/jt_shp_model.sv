// Reference model of the shaper buckets, exact in 2^-24 clocks.

class jt_shp_model;
  int num_queues;
  int num_nodes;

  jt_shp_profile_s queue_profile[];
  jt_shp_profile_s node_profile[];
  jt_shp_profile_s port_profile;
  jt_shp_tat_t queue_tat[];
  jt_shp_tat_t node_tat[];
  jt_shp_tat_t port_tat;

  function new(int num_queues);
    this.num_queues = num_queues;
    num_nodes = num_queues / 16;
    queue_profile = new[num_queues];
    node_profile = new[num_nodes];
    queue_tat = new[num_queues];
    node_tat = new[num_nodes];
    reset();
  endfunction

  static function jt_shp_profile_s zero_profile();
    jt_shp_profile_s profile;
    profile.enable = 0;
    profile.adjust = 0;
    profile.tolerance = 0;
    profile.mant = 0;
    profile.expo = 0;
    return profile;
  endfunction

  // Reset and init leave every entity disabled and unshaped at a TAT of zero.
  function void reset();
    foreach (queue_profile[q]) begin
      queue_profile[q] = zero_profile();
      queue_tat[q] = 0;
    end
    foreach (node_profile[n]) begin
      node_profile[n] = zero_profile();
      node_tat[n] = 0;
    end
    port_profile = zero_profile();
    port_tat = 0;
  endfunction

  // BUCKET ARITHMETIC
  static function jt_shp_tat_t cost(int length, int adjust, jt_shp_profile_s profile);
    jt_shp_tat_t bytes = length + adjust;
    if (bytes < 0) bytes = 0;
    return (bytes * jt_shp_tat_t'(profile.mant)) <<< profile.expo;
  endfunction

  static function jt_shp_tat_t at_time(longint unsigned time_value);
    return jt_shp_tat_t'(time_value) <<< 24;
  endfunction

  static function jt_shp_tat_t refill_tat(longint unsigned time_value, longint unsigned tolerance);
    return (jt_shp_tat_t'(time_value) - jt_shp_tat_t'(tolerance)) <<< 24;
  endfunction

  static function jt_shp_tat_t debit(jt_shp_tat_t tat, longint unsigned time_value,
                                     jt_shp_profile_s profile, int adjust, int length);
    jt_shp_tat_t floor = refill_tat(time_value, profile.tolerance);
    return ((tat > floor) ? tat : floor) + cost(length, adjust, profile);
  endfunction

  static function bit due(jt_shp_tat_t tat, longint unsigned time_value);
    return tat <= at_time(time_value);
  endfunction

  // Wake time: the TAT rounded up to a whole clock.
  static function longint wake(jt_shp_tat_t tat);
    jt_shp_tat_t whole = tat >>> 24;
    if ((whole <<< 24) != tat) whole += 1;
    return longint'(whole);
  endfunction

  // OPS
  function void dequeue(int queue, int length, longint unsigned time_value);
    int node = queue / 16;
    int adjust = node_profile[node].adjust;
    queue_tat[queue] = debit(queue_tat[queue], time_value, queue_profile[queue], adjust, length);
    node_tat[node] = debit(node_tat[node], time_value, node_profile[node], adjust, length);
    port_tat = debit(port_tat, time_value, port_profile, port_profile.adjust, length);
  endfunction

  function void commit(int target, int index, jt_shp_profile_s profile, bit refill,
                       longint unsigned time_value);
    case (target)
      JT_SHP_TARGET_QUEUE: begin
        queue_profile[index] = profile;
        if (refill) queue_tat[index] = refill_tat(time_value, profile.tolerance);
      end
      JT_SHP_TARGET_NODE: begin
        node_profile[index] = profile;
        if (refill) node_tat[index] = refill_tat(time_value, profile.tolerance);
      end
      default: begin
        port_profile = profile;
        if (refill) port_tat = refill_tat(time_value, profile.tolerance);
      end
    endcase
  endfunction

  // QUERIES
  function jt_shp_tat_t tat(int target, int index);
    case (target)
      JT_SHP_TARGET_QUEUE: return queue_tat[index];
      JT_SHP_TARGET_NODE: return node_tat[index];
      default: return port_tat;
    endcase
  endfunction

  function jt_shp_profile_s profile(int target, int index);
    case (target)
      JT_SHP_TARGET_QUEUE: return queue_profile[index];
      JT_SHP_TARGET_NODE: return node_profile[index];
      default: return port_profile;
    endcase
  endfunction

  // The debit a dequeue of the given queue makes on the target's bucket.
  function jt_shp_tat_t debit_of(int target, int index, jt_shp_tat_t tat, int queue, int length,
                                 longint unsigned time_value);
    int node = queue / 16;
    case (target)
      JT_SHP_TARGET_QUEUE:
      return debit(tat, time_value, queue_profile[index], node_profile[node].adjust, length);
      JT_SHP_TARGET_NODE:
      return debit(tat, time_value, node_profile[index], node_profile[node].adjust, length);
      default: return debit(tat, time_value, port_profile, port_profile.adjust, length);
    endcase
  endfunction

  // Whether a dequeue of the queue touches the target's bucket.
  function bit touches(int target, int index, int queue);
    case (target)
      JT_SHP_TARGET_QUEUE: return queue == index;
      JT_SHP_TARGET_NODE: return queue / 16 == index;
      default: return 1;
    endcase
  endfunction
endclass
