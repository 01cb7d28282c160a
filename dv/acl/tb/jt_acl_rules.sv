import jt_acl_tb_pkg::*;

// REGIONS
// A region is the set of keys that agree with a value on the bits of a mask (both 104 bits,
// laid out as the key vector). The tree's walk narrows a region by one key bit per cut.
class jt_acl_region;

  static function bit [31:0] prefix_mask(int length);
    if (length <= 0) return 32'h0;
    if (length >= 32) return 32'hFFFF_FFFF;
    return ~(32'hFFFF_FFFF >> length);
  endfunction

  // Smallest x in [low, high] with (x & mask) == value, or -1
  static function int first_in_range(bit [15:0] low, bit [15:0] high, bit [15:0] mask,
                                     bit [15:0] value);
    value &= mask;
    if (low > high) return -1;
    if ((low & mask) == value) return int'(low);
    for (int p = 0; p < 16; p++) begin
      bit [15:0] bit_p = 16'h1 << p;
      bit [15:0] below = bit_p - 16'h1;
      bit [15:0] above = ~(below | bit_p);
      bit [15:0] x;
      if (low[p]) continue;
      if (mask[p] && !value[p]) continue;
      if (((low ^ value) & mask & above) != 0) continue;
      x = (low & above) | bit_p | (value & below);
      return x <= high ? int'(x) : -1;
    end
    return -1;
  endfunction

  // Largest x in [low, high] with (x & mask) == value, or -1
  static function int last_in_range(bit [15:0] low, bit [15:0] high, bit [15:0] mask,
                                    bit [15:0] value);
    int flipped = first_in_range(~high, ~low, mask, ~value & mask);
    if (flipped < 0) return -1;
    return 16'hFFFF - flipped;
  endfunction

  static function bit prefix_meets(bit [31:0] rule_value, bit [31:0] rule_mask, bit [31:0] mask,
                                   bit [31:0] value);
    return ((rule_value ^ value) & rule_mask & mask) == 0;
  endfunction

  // Some key of the region matches the rule
  static function bit meets(tb_rule_t rule, bit [KEY_BITS-1:0] mask, bit [KEY_BITS-1:0] value);
    if (!prefix_meets(rule.src_value, rule.src_mask, mask[31:0], value[31:0])) return 0;
    if (!prefix_meets(rule.dst_value, rule.dst_mask, mask[63:32], value[63:32])) return 0;
    if (((rule.protocol_value ^ value[103:96]) & rule.protocol_mask & mask[103:96]) != 0) return 0;
    if (first_in_range(rule.src_port_low, rule.src_port_high, mask[79:64], value[79:64]) < 0)
      return 0;
    if (first_in_range(rule.dst_port_low, rule.dst_port_high, mask[95:80], value[95:80]) < 0)
      return 0;
    return 1;
  endfunction

  static function bit prefix_covers(bit [31:0] outer_value, bit [31:0] outer_mask,
                                    bit [31:0] rule_value, bit [31:0] rule_mask, bit [31:0] mask,
                                    bit [31:0] value);
    bit [31:0] fixed_mask = rule_mask | mask;
    bit [31:0] fixed_value = (rule_value & rule_mask) | (value & mask & ~rule_mask);
    if ((outer_mask & ~fixed_mask) != 0) return 0;
    return ((outer_value ^ fixed_value) & outer_mask) == 0;
  endfunction

  static function bit port_covers(bit [15:0] outer_low, bit [15:0] outer_high, bit [15:0] low,
                                  bit [15:0] high, bit [15:0] mask, bit [15:0] value);
    int first = first_in_range(low, high, mask, value);
    int last = last_in_range(low, high, mask, value);
    if (first < 0) return 1;
    return first >= int'(outer_low) && last <= int'(outer_high);
  endfunction

  // Every key of the region that matches rule also matches outer
  static function bit covers(tb_rule_t outer, tb_rule_t rule, bit [KEY_BITS-1:0] mask,
                             bit [KEY_BITS-1:0] value);
    if (!prefix_covers(outer.src_value, outer.src_mask, rule.src_value, rule.src_mask,
                       mask[31:0], value[31:0]))
      return 0;
    if (!prefix_covers(outer.dst_value, outer.dst_mask, rule.dst_value, rule.dst_mask,
                       mask[63:32], value[63:32]))
      return 0;
    if (!prefix_covers({24'h0, outer.protocol_value}, {24'h0, outer.protocol_mask},
                       {24'h0, rule.protocol_value}, {24'h0, rule.protocol_mask},
                       {24'h0, mask[103:96]}, {24'h0, value[103:96]}))
      return 0;
    if (!port_covers(outer.src_port_low, outer.src_port_high, rule.src_port_low,
                     rule.src_port_high, mask[79:64], value[79:64]))
      return 0;
    return port_covers(outer.dst_port_low, outer.dst_port_high, rule.dst_port_low,
                       rule.dst_port_high, mask[95:80], value[95:80]);
  endfunction

  // Address and protocol bits a rule fixes
  static function bit [KEY_BITS-1:0] care_mask(tb_rule_t rule);
    return {rule.protocol_mask, 32'h0, rule.dst_mask, rule.src_mask};
  endfunction

  static function bit [KEY_BITS-1:0] care_value(tb_rule_t rule);
    return {rule.protocol_value, 32'h0, rule.dst_value, rule.src_value};
  endfunction

  static function int specificity(tb_rule_t rule);
    return $countones(rule.src_mask) + $countones(rule.dst_mask);
  endfunction

  // Match fields alike, whatever the priority and ID
  static function bit same_fields(tb_rule_t a, tb_rule_t b);
    a.rule_priority = b.rule_priority;
    a.rule_id = b.rule_id;
    return same_rule(a, b);
  endfunction

  // Alike but for the valid bit
  static function bit same_rule(tb_rule_t a, tb_rule_t b);
    a.valid = 1;
    b.valid = 1;
    return pack_rule(a) == pack_rule(b);
  endfunction
endclass

// RULE SETS
// Access-list-like sets: addresses drawn from a pool of networks at mixed prefix lengths,
// service ports exact, ranged or any, and the common protocols.
class jt_acl_rule_gen;
  bit [31:0] networks[$];
  int network_lengths[$];

  // Shares in percent
  int src_any_percent = 35;
  int dst_any_percent = 8;
  int wildcard_percent = 3;
  int redundant_percent = 5;
  int order_noise = 24;
  int priority_gap = 6;

  localparam bit [15:0] SERVICE_PORTS[32] = '{20, 21, 22, 23, 25, 53, 67, 69, 80, 110, 123, 137,
                                        143, 161, 179, 389, 443, 445, 465, 514, 587, 636, 993,
                                        995, 1433, 1521, 1812, 3306, 3389, 5060, 8080, 8443};

  function new(int network_count = 24);
    new_networks(network_count);
  endfunction

  function void new_networks(int count);
    networks.delete();
    network_lengths.delete();
    repeat (count) begin
      int roll = $urandom_range(0, 99);
      int length = roll < 15 ? 8 : roll < 40 ? 16 : roll < 55 ? 12 : roll < 85 ? 24 : 20;
      networks.push_back($urandom & jt_acl_region::prefix_mask(length));
      network_lengths.push_back(length);
    end
  endfunction

  // PREFIXES
  function void random_prefix(int any_percent, output bit [31:0] value, output bit [31:0] mask);
    int pick;
    int length;
    int roll = $urandom_range(0, 99);
    if (roll < any_percent) begin
      value = 0;
      mask = 0;
      return;
    end
    pick = $urandom_range(0, networks.size() - 1);
    length = network_lengths[pick];
    roll = $urandom_range(0, 99);
    if (roll >= 80) length = $urandom_range(length, 32);
    else if (roll >= 65) length = length < 24 ? 24 : 32;
    else if (roll >= 35) length = 32;
    mask = jt_acl_region::prefix_mask(length);
    value = (networks[pick] | $urandom) & mask;
  endfunction

  // PORTS
  function void random_port(int any_percent, int exact_percent, output bit [15:0] low,
                            output bit [15:0] high);
    int roll = $urandom_range(0, 99);
    if (roll < any_percent) begin
      low = 0;
      high = 16'hFFFF;
    end else if (roll < any_percent + exact_percent) begin
      low = $urandom_range(0, 3) == 0 ? 16'($urandom_range(1024, 65535)) :
          SERVICE_PORTS[$urandom_range(0, 31)];
      high = low;
    end else begin
      case ($urandom_range(0, 4))
        0: begin
          low = 1024;
          high = 16'hFFFF;
        end
        1: begin
          low = 0;
          high = 1023;
        end
        2: begin
          int width = $urandom_range(1, 12);
          low = 16'($urandom) & ~16'((1 << width) - 1);
          high = low + 16'((1 << width) - 1);
        end
        default: begin
          low = 16'($urandom);
          high = 16'(low + $urandom_range(1, 4000));
          if (high < low) high = 16'hFFFF;
        end
      endcase
    end
  endfunction

  // RULES
  function tb_rule_t random_rule();
    tb_rule_t rule;
    int roll;
    if ($urandom_range(0, 99) < wildcard_percent) return wildcard_rule();
    rule.valid = 1;
    random_prefix(src_any_percent, rule.src_value, rule.src_mask);
    random_prefix(dst_any_percent, rule.dst_value, rule.dst_mask);
    roll = $urandom_range(0, 99);
    if (roll < 50) set_protocol(rule, 6);
    else if (roll < 75) set_protocol(rule, 17);
    else if (roll < 80) set_protocol(rule, 1);
    else if (roll < 84) set_protocol(rule, $urandom_range(0, 1) ? 47 : 50);
    else set_protocol(rule, -1);
    if (rule.protocol_mask != 0 && (rule.protocol_value == 6 || rule.protocol_value == 17)) begin
      random_port(80, 5, rule.src_port_low, rule.src_port_high);
      random_port(25, 55, rule.dst_port_low, rule.dst_port_high);
    end else if (rule.protocol_mask == 0 && $urandom_range(0, 3) == 0) begin
      random_port(100, 0, rule.src_port_low, rule.src_port_high);
      random_port(0, 70, rule.dst_port_low, rule.dst_port_high);
    end else begin
      random_port(100, 0, rule.src_port_low, rule.src_port_high);
      random_port(100, 0, rule.dst_port_low, rule.dst_port_high);
    end
    rule.rule_priority = 0;
    rule.rule_id = 0;
    return rule;
  endfunction

  // Rules that would be copied into most buckets of a tree
  function tb_rule_t wildcard_rule();
    tb_rule_t rule;
    rule.valid = 1;
    rule.src_value = 0;
    rule.src_mask = 0;
    rule.dst_value = 0;
    rule.dst_mask = 0;
    if ($urandom_range(0, 2) == 0) random_prefix(0, rule.src_value, rule.src_mask);
    if (rule.src_mask != 0) rule.src_mask &= jt_acl_region::prefix_mask($urandom_range(1, 8));
    rule.src_value &= rule.src_mask;
    case ($urandom_range(0, 3))
      0: set_protocol(rule, 6);
      1: set_protocol(rule, 17);
      2: set_protocol(rule, 1);
      default: set_protocol(rule, -1);
    endcase
    random_port(100, 0, rule.src_port_low, rule.src_port_high);
    if (rule.protocol_value == 1) random_port(100, 0, rule.dst_port_low, rule.dst_port_high);
    else random_port(10, 80, rule.dst_port_low, rule.dst_port_high);
    rule.rule_priority = 0;
    rule.rule_id = 0;
    return rule;
  endfunction

  static function void set_protocol(ref tb_rule_t rule, input int protocol);
    rule.protocol_value = protocol < 0 ? 8'h0 : 8'(protocol);
    rule.protocol_mask = protocol < 0 ? 8'h0 : 8'hFF;
  endfunction

  // One field of the rule changed, the priority kept
  function tb_rule_t change_fields(tb_rule_t rule);
    tb_rule_t other = random_rule();
    case ($urandom_range(0, 4))
      0: begin
        rule.src_value = other.src_value;
        rule.src_mask = other.src_mask;
      end
      1: begin
        rule.dst_value = other.dst_value;
        rule.dst_mask = other.dst_mask;
      end
      2: random_port(20, 60, rule.dst_port_low, rule.dst_port_high);
      3: random_port(60, 20, rule.src_port_low, rule.src_port_high);
      default: begin
        rule.protocol_value = other.protocol_value;
        rule.protocol_mask = other.protocol_mask;
      end
    endcase
    return rule;
  endfunction

  // LISTS
  // As in an access list, specific rules tend to come first and broad ones last, with some
  // disorder so that rules still shadow others. Priorities rise down the list with gaps, so
  // that edits can insert between rules. A rule that an earlier rule covers entirely is
  // dropped, but for a few, as a list carries few rules that can never match.
  function void make_list(int count, output tb_rule_t rules[$]);
    int unsigned next = $urandom_range(1, priority_gap);
    int unsigned gap = priority_gap;
    rules.delete();
    if (count * (gap + 1) / 2 > 60000) gap = 60000 * 2 / count - 1;
    if (gap < 1) gap = 1;
    while (rules.size() < count) begin
      tb_rule_t drawn[$];
      int order[$];
      int weights[$];
      repeat (count - rules.size() + count / 8 + 1) drawn.push_back(random_rule());
      // Each weight is drawn once, in order, before the sort. Some simulators evaluate a sort's
      // with expression at every compare, and a random key there breaks the sort.
      foreach (drawn[i]) begin
        order.push_back(i);
        weights.push_back(weight(drawn[i]));
      end
      order.rsort(i) with (weights[i]);
      foreach (order[k]) begin
        tb_rule_t rule = drawn[order[k]];
        bit covered = 0;
        if (rules.size() >= count) break;
        foreach (rules[earlier])
        if (jt_acl_region::covers(rules[earlier], rule, '0, '0)) begin
          covered = 1;
          break;
        end
        if (covered && $urandom_range(0, 99) >= redundant_percent) continue;
        rule.rule_priority = 16'(next);
        rules.push_back(rule);
        next += $urandom_range(1, gap);
        if (next > 16'hFFFF) next = 16'hFFFF;
      end
    end
  endfunction

  // How early in a list a rule tends to sit
  function int weight(tb_rule_t rule);
    int value = jt_acl_region::specificity(rule) + $urandom_range(0, order_noise);
    if (rule.dst_port_low == rule.dst_port_high) value += 16;
    if (rule.protocol_mask != 0) value += 8;
    return value;
  endfunction

  // A priority no rule of the list holds, or -1
  static function int free_priority(tb_rule_t rules[$]);
    bit used[int];
    foreach (rules[i]) used[int'(rules[i].rule_priority)] = 1;
    repeat (64) begin
      int value = $urandom_range(0, 16'hFFFF);
      if (rules.size() > 0 && $urandom_range(0, 1)) begin
        int near = int'(rules[$urandom_range(0, rules.size() - 1)].rule_priority);
        value = near + $urandom_range(0, 6) - 3;
      end
      if (value >= 0 && value <= 16'hFFFF && !used.exists(value)) return value;
    end
    for (int value = 0; value <= 16'hFFFF; value++) if (!used.exists(value)) return value;
    return -1;
  endfunction

  // KEYS
  static function bit [31:0] address_in(bit [31:0] value, bit [31:0] mask, int edge_kind);
    bit [31:0] free = ~mask;
    case (edge_kind)
      1: return value & mask;
      2: return (value & mask) | free;
      default: return (value & mask) | ($urandom & free);
    endcase
  endfunction

  static function bit [15:0] port_in(bit [15:0] low, bit [15:0] high, int edge_kind);
    case (edge_kind)
      1: return low;
      2: return high;
      default: return 16'($urandom_range(int'(low), int'(high)));
    endcase
  endfunction

  static function bit [7:0] protocol_in(bit [7:0] value, bit [7:0] mask);
    bit [7:0] pick;
    case ($urandom_range(0, 3))
      0: pick = 6;
      1: pick = 17;
      2: pick = 1;
      default: pick = 8'($urandom);
    endcase
    return (value & mask) | (pick & ~mask);
  endfunction

  // A key the rule matches, at an edge of its fields when edges is set
  static function tb_key_t key_in_rule(tb_rule_t rule, bit [7:0] list, bit edges = 0);
    tb_key_t key;
    key.list = list;
    key.src_addr = address_in(rule.src_value, rule.src_mask, edges ? $urandom_range(0, 2) : 0);
    key.dst_addr = address_in(rule.dst_value, rule.dst_mask, edges ? $urandom_range(0, 2) : 0);
    key.src_port = port_in(rule.src_port_low, rule.src_port_high, edges ? $urandom_range(0, 2) : 0);
    key.dst_port = port_in(rule.dst_port_low, rule.dst_port_high, edges ? $urandom_range(0, 2) : 0);
    key.protocol = protocol_in(rule.protocol_value, rule.protocol_mask);
    key.tag = 16'($urandom);
    return key;
  endfunction

  // A key that misses the rule in one field, just past one of its edges where it can
  static function tb_key_t key_past_rule(tb_rule_t rule, bit [7:0] list);
    tb_key_t key = key_in_rule(rule, list, 1);
    case ($urandom_range(0, 4))
      0:
      if (rule.src_mask != 0) key.src_addr ^= rule.src_mask & ~(rule.src_mask << 1);
      1:
      if (rule.dst_mask != 0) key.dst_addr ^= rule.dst_mask & ~(rule.dst_mask << 1);
      2:
      if (rule.dst_port_low > 0) key.dst_port = rule.dst_port_low - 1;
      else if (rule.dst_port_high < 16'hFFFF) key.dst_port = rule.dst_port_high + 1;
      3:
      if (rule.src_port_high < 16'hFFFF) key.src_port = rule.src_port_high + 1;
      else if (rule.src_port_low > 0) key.src_port = rule.src_port_low - 1;
      default:
      if (rule.protocol_mask != 0) key.protocol = rule.protocol_value ^ 8'($urandom_range(1, 255));
    endcase
    return key;
  endfunction

  function tb_key_t random_key(bit [7:0] list);
    tb_key_t key;
    key.list = list;
    key.src_addr = $urandom;
    key.dst_addr = $urandom;
    if (networks.size() > 0 && $urandom_range(0, 1)) begin
      int pick = $urandom_range(0, networks.size() - 1);
      bit [31:0] mask = jt_acl_region::prefix_mask(network_lengths[pick]);
      key.dst_addr = networks[pick] | ($urandom & ~mask);
    end
    key.src_port = 16'($urandom);
    key.dst_port = $urandom_range(0, 1) ? SERVICE_PORTS[$urandom_range(0, 31)]
        : 16'($urandom);
    key.protocol = protocol_in(0, 0);
    key.tag = 16'($urandom);
    return key;
  endfunction
endclass
