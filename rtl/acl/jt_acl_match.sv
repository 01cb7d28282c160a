// Rule fields against a key.
module jt_acl_match
  import jt_acl_pkg::*;
(
    // The caller owns the valid bit, and the rank only orders matches.
    /* verilator lint_off UNUSEDSIGNAL */
    input  rule_t rule,
    /* verilator lint_on UNUSEDSIGNAL */
    input  key_t  key,
    output logic  match
);

  logic src_addr_match;
  logic dst_addr_match;
  logic src_port_match;
  logic dst_port_match;
  logic protocol_match;

  // PREFIXES
  assign src_addr_match = ((key.src_addr ^ rule.src_value) & rule.src_mask) == '0;
  assign dst_addr_match = ((key.dst_addr ^ rule.dst_value) & rule.dst_mask) == '0;

  // PORT RANGES
  assign src_port_match = (key.src_port >= rule.src_port_low) && (key.src_port <= rule.src_port_high);
  assign dst_port_match = (key.dst_port >= rule.dst_port_low) && (key.dst_port <= rule.dst_port_high);

  // PROTOCOL
  assign protocol_match = ((key.protocol ^ rule.protocol_value) & rule.protocol_mask) == '0;

  assign match = src_addr_match && dst_addr_match && src_port_match && dst_port_match &&
      protocol_match;

endmodule
