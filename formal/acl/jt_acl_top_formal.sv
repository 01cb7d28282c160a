// Proof harness for the ACL lookup: the whole block between free keys, hold, reset and host port.
module jt_acl_top_formal
  import jt_acl_pkg::*;
#(
    parameter int NUM_LISTS     = 4,
    parameter int LEVELS        = 2,
    parameter int LEVEL_SIZE    = 16,
    parameter int WAYS          = 4,
    parameter int ROWS          = 8,
    parameter int RULE_IDS      = 64,
    parameter int SPILL_ENTRIES = 4,
    parameter int WATCHED_TABLE = -1,  // table code of the slot order proof, -1 for none
    parameter bit COMMANDS      = 0,
    parameter bit RESULTS       = 0,
    parameter bit ENTRY         = 0,
    parameter int ENTRY_WINDOW  = 1024  // unheld cycles with at least one idle slot
) (
    input logic clk,

    // FREE INPUTS
    input logic                    reset,          // a reset after the first cycle
    input logic                    up_acl_valid,
    input logic [      LIST_W-1:0] up_acl_list,
    input key_t                    up_acl_key,
    input logic [       TAG_W-1:0] up_acl_tag,
    input logic                    down_acl_hold,
    input logic                    s_axi_awvalid,
    input logic [  AXI_ADDR_W-1:0] s_axi_awaddr,
    input logic                    s_axi_wvalid,
    input logic [  AXI_DATA_W-1:0] s_axi_wdata,
    input logic [AXI_DATA_W/8-1:0] s_axi_wstrb,
    input logic                    s_axi_bready,
    input logic                    s_axi_arvalid,
    input logic [  AXI_ADDR_W-1:0] s_axi_araddr,
    input logic                    s_axi_rready,
    input logic [     INDEX_W-1:0] watched_index
);

  localparam int LATENCY = lookup_latency(LEVELS);
  localparam int OUT_STAGE = LATENCY - 1;  // the output register
  localparam int COUNT_W = $clog2(LATENCY + 1);
  localparam int RESULT_BITS = index_bits(RULE_IDS);

  localparam logic [AXI_ADDR_W-1:0] ADDR_COMMAND = 12'h00C;
  localparam logic [AXI_ADDR_W-1:0] ADDR_STAGE0 = 12'h040;
  localparam logic [1:0] RESP_OKAY = 2'b00;

  // COMPLETION EDGES
  // A command granted in cycle g completes at its k-th unheld edge after g.
  // A write changes its table at that edge, so its slot is then in stage
  // k - 1, the table's home stage.
  function automatic int completion_edges(int code, logic read);
    if (code == int'(TABLE_ROOT)) return read ? 4 : 1;
    if (code <= MAX_LEVELS) return 4 * code + (read ? 4 : 1);
    if (code == int'(TABLE_SPILL)) return 5;
    if (code == int'(TABLE_BUCKET)) return 4 * LEVELS + (read ? 8 : 5);
    return 4 * LEVELS + (read ? 14 : 11);
  endfunction

  function automatic int home_stage(int code);
    return completion_edges(code, 1'b0) - 1;
  endfunction

  function automatic logic [COUNT_W-1:0] command_edges(command_t command);
    return COUNT_W'(completion_edges(int'(command.target), command.read));
  endfunction

  // A legal command names a table of the build and an index inside it.
  function automatic logic command_legal(logic [AXI_DATA_W-1:0] word);
    logic [3:0] code;
    logic [INDEX_W-1:0] index;
    code  = word[19:16];
    index = word[INDEX_W-1:0];
    if (code == 4'd0) return 32'(index) < NUM_LISTS;
    if (code <= 4'd4) return 32'(code) <= LEVELS && 32'(index) < LEVEL_SIZE;
    if (code == 4'd5) return 32'(index[INDEX_W-1:3]) < ROWS && 32'(index[2:0]) < WAYS;
    if (code == 4'd6) return 32'(index) < SPILL_ENTRIES;
    if (code == 4'd7) return 32'(index) < RULE_IDS;
    return 1'b0;
  endfunction

  // RESET
  // Reset is applied in the first cycle and may come again in any later one.
  logic started_r = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started_r <= 1'b1;
  end

  assign rst_n = started_r && !reset;

  // DESIGN
  logic                    acl_down_valid;
  logic                    acl_down_hit;
  logic [   RULE_ID_W-1:0] acl_down_rule_id;
  logic [    RESULT_W-1:0] acl_down_result;
  logic                    acl_down_error;
  logic [       TAG_W-1:0] acl_down_tag;
  logic                    s_axi_awready;
  logic                    s_axi_wready;
  logic                    s_axi_bvalid;
  logic [             1:0] s_axi_bresp;
  logic                    s_axi_arready;
  logic                    s_axi_rvalid;
  logic [  AXI_DATA_W-1:0] s_axi_rdata;
  logic [             1:0] s_axi_rresp;

  jt_acl_top #(
      .NUM_LISTS    (NUM_LISTS),
      .LEVELS       (LEVELS),
      .LEVEL_SIZE   (LEVEL_SIZE),
      .WAYS         (WAYS),
      .ROWS         (ROWS),
      .RULE_IDS     (RULE_IDS),
      .SPILL_ENTRIES(SPILL_ENTRIES)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .up_acl_valid    (up_acl_valid),
      .up_acl_list     (up_acl_list),
      .up_acl_src_addr (up_acl_key.src_addr),
      .up_acl_dst_addr (up_acl_key.dst_addr),
      .up_acl_src_port (up_acl_key.src_port),
      .up_acl_dst_port (up_acl_key.dst_port),
      .up_acl_protocol (up_acl_key.protocol),
      .up_acl_tag      (up_acl_tag),
      .down_acl_hold   (down_acl_hold),
      .acl_down_valid  (acl_down_valid),
      .acl_down_hit    (acl_down_hit),
      .acl_down_rule_id(acl_down_rule_id),
      .acl_down_result (acl_down_result),
      .acl_down_error  (acl_down_error),
      .acl_down_tag    (acl_down_tag),
      .s_axi_awvalid   (s_axi_awvalid),
      .s_axi_awready   (s_axi_awready),
      .s_axi_awaddr    (s_axi_awaddr),
      .s_axi_awprot    (3'b000),
      .s_axi_wvalid    (s_axi_wvalid),
      .s_axi_wready    (s_axi_wready),
      .s_axi_wdata     (s_axi_wdata),
      .s_axi_wstrb     (s_axi_wstrb),
      .s_axi_bvalid    (s_axi_bvalid),
      .s_axi_bready    (s_axi_bready),
      .s_axi_bresp     (s_axi_bresp),
      .s_axi_arvalid   (s_axi_arvalid),
      .s_axi_arready   (s_axi_arready),
      .s_axi_araddr    (s_axi_araddr),
      .s_axi_arprot    (3'b000),
      .s_axi_rvalid    (s_axi_rvalid),
      .s_axi_rready    (s_axi_rready),
      .s_axi_rdata     (s_axi_rdata),
      .s_axi_rresp     (s_axi_rresp)
  );

  logic unheld;

  assign unheld = !down_acl_hold;

  // HOST PORT RECORD
  // Built from the AXI handshakes alone. A write takes effect at the edge
  // that raises its response, which is seen here in the first cycle BVALID
  // is high, and OKAY says that it did.
  logic                   aw_full_r;
  logic [AXI_ADDR_W-1:0]  aw_address_r;
  logic                   w_full_r;
  logic [AXI_DATA_W-1:0]  w_data_r;
  logic [AXI_DATA_W/8-1:0] w_strobe_r;
  logic                   bvalid_r;
  logic                   response_rise;
  logic                   write_took;
  logic                   write_stage;
  logic [STAGE_WORDS-1:0][AXI_DATA_W-1:0] stage_r;
  logic [STAGE_WORDS-1:0][AXI_DATA_W-1:0] stage_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_full_r    <= 1'b0;
      aw_address_r <= '0;
      w_full_r     <= 1'b0;
      w_data_r     <= '0;
      w_strobe_r   <= '0;
      bvalid_r     <= 1'b0;
      stage_r      <= '0;
    end else begin
      if (s_axi_awvalid && s_axi_awready) begin
        aw_full_r    <= 1'b1;
        aw_address_r <= s_axi_awaddr;
      end else if (s_axi_bvalid && s_axi_bready) begin
        aw_full_r <= 1'b0;
      end
      if (s_axi_wvalid && s_axi_wready) begin
        w_full_r   <= 1'b1;
        w_data_r   <= s_axi_wdata;
        w_strobe_r <= s_axi_wstrb;
      end else if (s_axi_bvalid && s_axi_bready) begin
        w_full_r <= 1'b0;
      end
      bvalid_r <= s_axi_bvalid;
      stage_r  <= stage_now;
    end
  end

  assign response_rise = s_axi_bvalid && !bvalid_r;
  assign write_took = response_rise && s_axi_bresp == RESP_OKAY;
  assign write_stage = write_took && aw_address_r[AXI_ADDR_W-1:5] == ADDR_STAGE0[AXI_ADDR_W-1:5] &&
      aw_address_r[1:0] == 2'b00;

  always_comb begin
    stage_now = stage_r;
    if (write_stage) stage_now[aw_address_r[4:2]] = w_data_r;
  end

  // COMMAND RECORD
  // Pending from acceptance to the grant, granted from the grant to the
  // completion edge, counted in unheld edges after the grant cycle.
  logic                  accept_now;
  command_t              command_r;
  command_t              command_now;
  logic [STAGE_W-1:0]    data_r;
  logic [STAGE_W-1:0]    data_now;
  logic                  data_known_r;  // a command was accepted since the start
  logic                  data_known_now;
  logic                  pending_r;
  logic                  pending_now;
  logic                  grant_now;
  logic                  granted_r;
  logic [COUNT_W-1:0]    edges_r;
  logic                  complete_now;
  logic                  busy_r;
  logic                  busy_now;

  assign accept_now = write_took && aw_address_r == ADDR_COMMAND;

  always_comb begin
    command_now = command_r;
    data_now = data_r;
    if (accept_now) begin
      command_now.read = w_data_r[24];
      command_now.target = table_e'(w_data_r[19:16]);
      command_now.index = w_data_r[INDEX_W-1:0];
      data_now = stage_r;
    end
  end

  assign data_known_now = accept_now || data_known_r;
  assign pending_now = accept_now || pending_r;
  assign grant_now = pending_now && !up_acl_valid && unheld;
  assign complete_now = granted_r && unheld && edges_r == command_edges(command_r) - 1'b1;
  assign busy_now = accept_now || busy_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      command_r <= '0;
      pending_r <= 1'b0;
      granted_r <= 1'b0;
      edges_r   <= '0;
      busy_r    <= 1'b0;
    end else begin
      command_r <= command_now;
      pending_r <= pending_now && !grant_now;
      busy_r    <= busy_now && !complete_now;
      if (grant_now) begin
        granted_r <= 1'b1;
        edges_r   <= '0;
      end else if (complete_now) begin
        granted_r <= 1'b0;
      end else if (granted_r && unheld) begin
        edges_r <= edges_r + 1'b1;
      end
    end
  end

  // The in-flight entry has no reset, and an acceptance whose response a
  // reset hides may still have loaded it. The record knows it again from the
  // first acceptance after a reset.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_known_r <= 1'b0;
    end else begin
      data_known_r <= data_known_now;
      data_r       <= data_now;
    end
  end

  // SLOTS
  // Entry s is the slot in stage Ss, the last one the output register. A
  // slot enters at every unheld edge: a key, else a pending command, else
  // nothing.
  slot_t entering;
  slot_t carried[0:OUT_STAGE];

  always_comb begin
    entering = '0;
    if (up_acl_valid) begin
      entering.kind       = SLOT_LOOKUP;
      entering.list       = up_acl_list;
      entering.key        = up_acl_key;
      entering.tag        = up_acl_tag;
      entering.list_error = 32'(up_acl_list) >= NUM_LISTS;
    end else if (pending_now) begin
      entering.kind    = SLOT_COMMAND;
      entering.command = command_now;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage <= OUT_STAGE; stage++) carried[stage] <= '0;
    end else if (unheld) begin
      carried[0] <= entering;
      for (int stage = 1; stage <= OUT_STAGE; stage++) carried[stage] <= carried[stage-1];
    end
  end

  function automatic logic is_command(slot_t slot, int code, logic read);
    return slot.kind == SLOT_COMMAND && int'(slot.command.target) == code &&
        slot.command.read == read;
  endfunction

  // A slot register holds the carried slot. The command of a home stage
  // register has no reset, so an idle slot left by a reset under hold may
  // carry any command down the pipeline, and in an idle slot it is not
  // compared.
  function automatic logic holds_slot(slot_t held, slot_t slot);
    if (slot.kind == SLOT_IDLE) return held[SLOT_W-1:COMMAND_W] == slot[SLOT_W-1:COMMAND_W];
    return held == slot;
  endfunction

  // SLOT INVARIANTS
  // Every slot register of the units holds the carried slot, and each
  // unit's own flags follow from it. These are proved with the properties.
  localparam bit INVARIANTS = COMMANDS || RESULTS || WATCHED_TABLE >= 0;

  always_comb begin
    if (rst_n && INVARIANTS) begin
      for (int stage = 0; stage <= OUT_STAGE; stage++) begin
        assert (carried[stage].kind != slot_kind_e'(2'd3));
        if (carried[stage].kind != SLOT_LOOKUP) begin
          assert (carried[stage].list == '0 && carried[stage].key == '0 &&
                  carried[stage].tag == '0 && !carried[stage].list_error);
        end
        if (carried[stage].kind != SLOT_COMMAND) assert (carried[stage].command == '0);
      end
      assert (holds_slot(dut.ing_slot_s0, carried[0]));
      assert (holds_slot(dut.u_root.slot_r1, carried[1]));
      assert (holds_slot(dut.u_root.slot_r2, carried[2]));
      assert (holds_slot(dut.u_root.slot_r3, carried[3]));
      assert (holds_slot(dut.lvl_down_slot[0], carried[4]));
      assert (holds_slot(dut.u_bkt.slot_r[1], carried[4*LEVELS+5]));
      assert (holds_slot(dut.u_bkt.slot_r[2], carried[4*LEVELS+6]));
      assert (holds_slot(dut.u_bkt.slot_r[3], carried[4*LEVELS+7]));
      assert (holds_slot(dut.u_bkt.slot_r[4], carried[4*LEVELS+8]));
      assert (holds_slot(dut.bkt_res_slot, carried[4*LEVELS+9]));
      for (int stage = 1; stage <= 3; stage++) begin
        assert (dut.u_bkt.access_r[stage].read == is_command(
            carried[4*LEVELS+4+stage], TABLE_BUCKET, 1'b1));
        if (carried[4*LEVELS+4+stage].kind != SLOT_IDLE) begin
          assert (dut.u_bkt.access_r[stage].way == carried[4*LEVELS+4+stage].command.index[2:0]);
        end
      end
      assert (dut.u_res.write_s10 == is_command(carried[4*LEVELS+10], TABLE_RESULT, 1'b0));
      if (carried[4*LEVELS+10].kind == SLOT_COMMAND) begin
        assert (dut.u_res.address_s10 == RESULT_BITS'(carried[4*LEVELS+10].command.index));
      end
    end
  end

  for (genvar level = 0; level <= LEVELS; level++) begin : g_level_slots
    localparam int HOME = 4 * level;

    if (level == 0) begin : g_root
      always_comb begin
        if (rst_n && INVARIANTS) begin
          assert (dut.u_root.command_read_r1 == is_command(carried[1], TABLE_ROOT, 1'b1));
          assert (dut.u_root.command_read_r2 == is_command(carried[2], TABLE_ROOT, 1'b1));
          assert (dut.u_root.command_read_r3 == is_command(carried[3], TABLE_ROOT, 1'b1));
          assert (dut.u_root.lookup_read_r1 == (carried[1].kind == SLOT_LOOKUP && !carried[1].list_error));
          assert (dut.u_root.lookup_read_r2 == (carried[2].kind == SLOT_LOOKUP && !carried[2].list_error));
          assert (dut.u_root.lookup_read_r3 == (carried[3].kind == SLOT_LOOKUP && !carried[3].list_error));
        end
      end
    end else begin : g_level
      always_comb begin
        if (rst_n && INVARIANTS) begin
          assert (holds_slot(dut.g_level[level].u_lvl.slot_r1, carried[HOME+1]));
          assert (holds_slot(dut.g_level[level].u_lvl.slot_r2, carried[HOME+2]));
          assert (holds_slot(dut.g_level[level].u_lvl.slot_r3, carried[HOME+3]));
          assert (holds_slot(dut.lvl_down_slot[level], carried[HOME+4]));
          assert (dut.g_level[level].u_lvl.command_read_r1 == is_command(carried[HOME+1], level, 1'b1));
          assert (dut.g_level[level].u_lvl.command_read_r2 == is_command(carried[HOME+2], level, 1'b1));
          assert (dut.g_level[level].u_lvl.command_read_r3 == is_command(carried[HOME+3], level, 1'b1));
          if (carried[HOME+1].kind != SLOT_LOOKUP) assert (!dut.g_level[level].u_lvl.lookup_read_r1);
          if (carried[HOME+2].kind != SLOT_LOOKUP) assert (!dut.g_level[level].u_lvl.lookup_read_r2);
          if (carried[HOME+3].kind != SLOT_LOOKUP) assert (!dut.g_level[level].u_lvl.lookup_read_r3);
        end
      end
    end
  end

  // The result unit carries only the lookup's tag, error and the readback
  // flag past the merge.
  for (genvar stage = 0; stage < 4; stage++) begin : g_result_slots
    localparam int S = 4 * LEVELS + 10 + stage;
    logic lookup;
    logic readback;
    logic list_error;
    logic [TAG_W-1:0] tag;

    if (stage == 0) begin : g_s10
      assign {lookup, readback, list_error, tag} = {dut.u_res.track_s10.lookup,
          dut.u_res.track_s10.readback, dut.u_res.track_s10.list_error, dut.u_res.track_s10.tag};
    end else if (stage == 1) begin : g_s11
      assign {lookup, readback, list_error, tag} = {dut.u_res.track_s11.lookup,
          dut.u_res.track_s11.readback, dut.u_res.track_s11.list_error, dut.u_res.track_s11.tag};
    end else if (stage == 2) begin : g_s12
      assign {lookup, readback, list_error, tag} = {dut.u_res.track_s12.lookup,
          dut.u_res.track_s12.readback, dut.u_res.track_s12.list_error, dut.u_res.track_s12.tag};
    end else begin : g_s13
      assign {lookup, readback, list_error, tag} = {dut.u_res.track_s13.lookup,
          dut.u_res.track_s13.readback, dut.u_res.track_s13.list_error, dut.u_res.track_s13.tag};
    end

    always_comb begin
      if (rst_n && INVARIANTS) begin
        assert (lookup == (carried[S].kind == SLOT_LOOKUP));
        assert (readback == is_command(carried[S], TABLE_RESULT, 1'b1));
        assert (list_error == carried[S].list_error);
        assert (tag == carried[S].tag);
      end
    end
  end

  // COMMAND INVARIANTS
  // The host registers hold the record, the granted command's slot is in the
  // stage its edge count gives, and every other command slot has passed its
  // completion. The entry bound needs none of these.
  logic [TABLE_RESULT:TABLE_ROOT] done_bits;

  always_comb begin
    for (int code = 0; code <= int'(TABLE_RESULT); code++) begin
      done_bits[code] = dut.units_csr_completion[code].done;
    end
  end

  always_comb begin
    if (rst_n && INVARIANTS) begin
      a_pending : assert (dut.u_csr.cmd_pending == pending_now);
      a_busy : assert (dut.u_csr.cmd_busy == busy_now);
      a_completion : assert ((done_bits != '0) == complete_now);
      a_grant : assert (dut.ing_csr_grant == grant_now);
      a_one_in_flight : assert (!(accept_now && busy_r));
      assert (dut.u_csr.write_address_full == aw_full_r && dut.u_csr.write_address == aw_address_r);
      assert (dut.u_csr.write_data_full == w_full_r && dut.u_csr.write_data == w_data_r);
      assert (dut.u_csr.write_strobe == w_strobe_r);
      if (s_axi_bvalid) assert (aw_full_r && w_full_r);
      if (s_axi_awready) assert (!aw_full_r);
      if (s_axi_wready) assert (!w_full_r);
      assert (dut.u_csr.stage_words == stage_now);
      assert (dut.u_csr.command == command_now);
      if (data_known_now) assert (dut.u_csr.csr_units_data == data_now);
      if (busy_now) assert (data_known_now);
      if (accept_now) a_accept_legal : assert (w_strobe_r == '1 && command_legal(w_data_r));
      if (busy_r) begin
        assert (command_legal({7'd0, command_r.read, 4'd0, 4'(command_r.target), command_r.index}));
      end
      assert (busy_r == (pending_r || granted_r));
      assert (!(pending_r && granted_r));
      if (granted_r) begin
        assert (edges_r < command_edges(command_r));
        assert (carried[edges_r].kind == SLOT_COMMAND && carried[edges_r].command == command_r);
      end
      for (int stage = 0; stage <= OUT_STAGE; stage++) begin
        if (carried[stage].kind == SLOT_COMMAND && !(granted_r && COUNT_W'(stage) == edges_r)) begin
          assert (COUNT_W'(stage) >= command_edges(carried[stage].command));
        end
      end
    end
  end

  // COMMANDS
  // Every table is written by its own write command in the unheld cycle of
  // the completion edge, and by nothing else.
  logic [TABLE_RESULT:TABLE_ROOT] write_strobes;
  logic [TABLE_RESULT:TABLE_ROOT] write_due;
  logic [TABLE_RESULT:TABLE_ROOT] read_due;

  always_comb begin
    for (int code = 0; code <= int'(TABLE_RESULT); code++) begin
      write_due[code] = 1'b0;
      read_due[code] = 1'b0;
      if (code <= LEVELS || code > MAX_LEVELS) begin
        write_due[code] = unheld && is_command(carried[home_stage(code)], code, 1'b0);
        read_due[code] = is_command(carried[home_stage(code)], code, 1'b1);
      end
    end
  end

  logic [MAX_LEVELS:1] level_strobes;

  for (genvar level = 1; level <= MAX_LEVELS; level++) begin : g_level_strobe
    if (level <= LEVELS) begin : g_present
      assign level_strobes[level] = dut.g_level[level].u_lvl.ram_write;
    end else begin : g_absent
      assign level_strobes[level] = 1'b0;
    end
  end

  always_comb begin
    write_strobes = '0;
    write_strobes[TABLE_ROOT] = dut.u_root.ram_write;
    write_strobes[TABLE_LEVEL4:TABLE_LEVEL1] = level_strobes;
    write_strobes[TABLE_SPILL] = dut.u_spl.entry_write != '0;
    write_strobes[TABLE_BUCKET] = dut.u_bkt.way_write != '0;
    write_strobes[TABLE_RESULT] = dut.u_res.memory_write;
  end

  if (COMMANDS) begin : g_commands
    logic               legal_waiting;
    logic [STAGE_W-1:0] readback_r;
    logic               waited_r;  // a legal command write waited since the last response
    logic               down_acl_hold_r;

    assign legal_waiting = aw_address_r == ADDR_COMMAND && w_strobe_r == '1 && command_legal(w_data_r);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        waited_r <= 1'b0;
        down_acl_hold_r <= 1'b0;
      end else begin
        if (aw_full_r && w_full_r && !s_axi_bvalid && legal_waiting && busy_now) waited_r <= 1'b1;
        else if (response_rise) waited_r <= 1'b0;
        down_acl_hold_r <= down_acl_hold;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) readback_r <= '0;
      else if (complete_now && command_r.read) readback_r <= dut.u_csr.completion_data;
    end

    always_comb begin
      if (rst_n) begin
        if (complete_now) a_completion_table : assert (done_bits[command_r.target]);
        a_write_once : assert (write_strobes == write_due);
        if (write_due[TABLE_ROOT]) begin
          a_root_address : assert (32'(dut.u_root.ram_address) == 32'(command_r.index));
        end
        if (write_due[TABLE_SPILL]) begin
          a_spill_entry : assert (32'(dut.u_spl.entry_write) == 32'(1) << command_r.index);
        end
        if (write_due[TABLE_BUCKET]) begin
          a_bucket_way : assert (32'(dut.u_bkt.way_write) == 32'(1) << command_r.index[2:0]);
          a_bucket_row : assert (32'(dut.u_bkt.home_row) == 32'(command_r.index[INDEX_W-1:3]));
        end
        if (write_due[TABLE_RESULT]) begin
          a_result_address : assert (32'(dut.u_res.address_s10) == 32'(command_r.index));
        end
        if (read_due[TABLE_ROOT]) begin
          a_root_read : assert (dut.u_root.ram_read && 32'(dut.u_root.ram_address) == 32'(command_r.index));
        end
        if (read_due[TABLE_BUCKET]) begin
          a_bucket_read : assert (dut.u_bkt.way_read[command_r.index[2:0]] &&
                                  32'(dut.u_bkt.home_row) == 32'(command_r.index[INDEX_W-1:3]));
        end
        if (read_due[TABLE_RESULT]) begin
          a_result_read : assert (dut.u_res.memory_read &&
                                  32'(dut.u_res.address_s10) == 32'(command_r.index));
        end
        if (aw_full_r && w_full_r && !s_axi_bvalid && !(legal_waiting && busy_now)) begin
          a_write_answered : assert (dut.u_csr.write_fire);
        end
        if (aw_full_r && w_full_r && !s_axi_bvalid && legal_waiting && busy_now) begin
          a_command_waits : assert (!dut.u_csr.write_fire);
        end
        a_readback : assert (dut.u_csr.read_words == readback_r);
      end
    end

    for (genvar level = 1; level <= LEVELS; level++) begin : g_level_commands
      always_comb begin
        if (rst_n && write_due[level]) begin
          a_level_address : assert (32'(dut.g_level[level].u_lvl.ram_address) == 32'(command_r.index));
        end
        if (rst_n && read_due[level]) begin
          a_level_read : assert (dut.g_level[level].u_lvl.ram_read &&
                                 32'(dut.g_level[level].u_lvl.ram_address) == 32'(command_r.index));
        end
      end
    end

    // REACHED CASES
    always_comb begin
      if (rst_n) begin
        cover (complete_now && command_r.target == TABLE_BUCKET && command_r.read);
        cover (complete_now && command_r.target == TABLE_SPILL && command_r.read && down_acl_hold_r);
        cover (accept_now && waited_r);
        cover (complete_now && command_r.target == TABLE_ROOT && command_r.read &&
               edges_r == 3 && down_acl_hold == 1'b0 && carried[1].kind == SLOT_LOOKUP);
        cover (aw_full_r && w_full_r && !s_axi_bvalid && legal_waiting && busy_now && granted_r);
        cover (accept_now && grant_now);
        cover (pending_r && up_acl_valid && unheld);
        cover (granted_r && down_acl_hold && edges_r == 2);
      end
    end
  end

  // KEYS TO RESULTS
  // Every result is the key taken LATENCY unheld cycles before, in order,
  // and nothing else is presented. Under hold the result ports keep their
  // values.
  if (RESULTS) begin : g_results
    logic reset_seen_r = 1'b0;
    logic held_r;
    result_t result_r;
    logic valid_r;
    result_t result_now;

    assign result_now = '{
            hit: acl_down_hit,
            rule_id: acl_down_rule_id,
            result: acl_down_result,
            error: acl_down_error,
            tag: acl_down_tag
        };

    always_ff @(posedge clk) begin
      if (started_r && !rst_n) reset_seen_r <= 1'b1;
      held_r   <= rst_n && down_acl_hold;
      valid_r  <= acl_down_valid;
      result_r <= result_now;
    end

    always_comb begin
      if (rst_n) begin
        a_result_valid : assert (acl_down_valid == (carried[OUT_STAGE].kind == SLOT_LOOKUP));
        if (acl_down_valid) begin
          a_result_tag : assert (acl_down_tag == carried[OUT_STAGE].tag);
          a_result_error : assert (acl_down_error == carried[OUT_STAGE].list_error);
        end else begin
          a_result_zero : assert (result_now == '0);
        end
        if (held_r) a_result_held : assert (acl_down_valid == valid_r && result_now == result_r);
      end
    end

    // The track registers of the result unit are zero apart from lookups.
    always_comb begin
      if (rst_n && dut.u_res.track_s13.lookup == 1'b0) begin
        assert (dut.u_res.track_s13.list_error == 1'b0 && dut.u_res.track_s13.tag == '0);
      end
    end

    always_comb begin
      if (rst_n) begin
        cover (acl_down_valid && held_r && carried[OUT_STAGE-1].kind == SLOT_LOOKUP);
        cover (acl_down_valid && carried[OUT_STAGE-1].kind == SLOT_COMMAND);
        cover (acl_down_valid && acl_down_error);
        cover (acl_down_valid && reset_seen_r);
      end
    end
  end

  // COMMAND ENTRY
  // The upstream leaves an idle slot in every 1,024 unheld cycles, so a run
  // of keys is at most 1,023 unheld cycles long. A pending command waits at
  // most that long, because it takes the first idle slot.
  if (ENTRY) begin : g_entry
    localparam int RUN_W = $clog2(ENTRY_WINDOW + 1);
    logic [RUN_W-1:0] key_run_r;
    logic [RUN_W-1:0] wait_r;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        key_run_r <= '0;
        wait_r    <= '0;
      end else begin
        if (unheld) key_run_r <= up_acl_valid ? key_run_r + 1'b1 : '0;
        if (!dut.csr_ing_pending || dut.ing_csr_grant) wait_r <= '0;
        else if (unheld) wait_r <= wait_r + 1'b1;
      end
    end

    always_comb begin
      if (rst_n && unheld && up_acl_valid) assume (32'(key_run_r) < ENTRY_WINDOW - 1);
    end

    always_comb begin
      if (rst_n) begin
        a_entry_bound : assert (32'(wait_r) < ENTRY_WINDOW);
        assert (wait_r <= key_run_r);
        if (!dut.csr_ing_pending) assert (wait_r == '0);
      end
    end

    always_comb begin
      if (rst_n) begin
        cover (dut.ing_csr_grant && wait_r == 3 && key_run_r == 3);
      end
    end
  end

  // SLOT ORDER
  // The solver picks one entry of the watched table, which is then kept.
  // The harness holds its value as of every slot: a write command of the
  // entry sets it when the command's slot enters, and the value goes down
  // the pipeline with each slot. Every lookup and read command that reads
  // the entry must find the value its own slot carries. Reset clears the
  // list enable and spill valid bits and keeps the rest, and a command that
  // reset cut short counts as written only if its slot had reached the
  // home stage.
  if (WATCHED_TABLE >= 0) begin : g_order
    localparam int T = WATCHED_TABLE;
    localparam bit IS_ROOT = T == int'(TABLE_ROOT);
    localparam bit IS_LEVEL = T >= 1 && T <= MAX_LEVELS;
    localparam bit IS_BUCKET = T == int'(TABLE_BUCKET);
    localparam bit IS_SPILL = T == int'(TABLE_SPILL);
    localparam bit IS_RESULT = T == int'(TABLE_RESULT);
    localparam int HOME = home_stage(T);
    localparam int CAPTURE = completion_edges(T, 1'b1) - 1;
    localparam int COMPARE = IS_ROOT ? 4 : IS_LEVEL ? HOME + 4 : IS_BUCKET ? HOME + 3 :
        IS_SPILL ? HOME : OUT_STAGE;
    localparam int LAST = COMPARE > CAPTURE ? COMPARE : CAPTURE;
    localparam int ENTRY_W = IS_ROOT ? ROOT_W : IS_LEVEL ? NODE_W : IS_RESULT ? RESULT_W : RULE_W;
    localparam int WORD_W = IS_ROOT ? ROOT_RAM_W : ENTRY_W;  // the memory word
    localparam int ENTRIES = IS_ROOT ? NUM_LISTS : IS_LEVEL ? LEVEL_SIZE : IS_BUCKET ? ROWS :
        IS_SPILL ? SPILL_ENTRIES : RULE_IDS;  // rows for the bucket
    localparam int ENTRY_BITS = index_bits(ENTRIES);

    function automatic logic [ENTRY_W-1:0] cleared(logic [ENTRY_W-1:0] value);
      logic [ENTRY_W-1:0] result;
      result = value;
      if (IS_ROOT) result[ENTRY_W-1] = 1'b0;
      if (IS_SPILL) result[0] = 1'b0;
      return result;
    endfunction

    // WATCHED ENTRY
    logic [   INDEX_W-1:0] watched_r;
    logic [ENTRY_BITS-1:0] entry;  // the row of a bucket index
    logic [           2:0] way;

    always_ff @(posedge clk) begin
      watched_r <= watched_index;
    end

    always_comb begin
      assume (command_legal({12'd0, 4'(T), watched_index}));
      if (started_r) assume (watched_index == watched_r);
    end

    assign entry = IS_BUCKET ? watched_index[3+:ENTRY_BITS] : watched_index[ENTRY_BITS-1:0];
    assign way = watched_index[2:0];

    // STORAGE AND READ PORT OF THE DESIGN
    logic [ENTRY_W-1:0] storage_of[ENTRIES];
    logic [ENTRY_W-1:0] storage;
    logic               ram_fire;
    logic               ram_valid_r1;
    logic               ram_valid_r2;
    logic [ WORD_W-1:0] ram_data_r1;
    logic [ WORD_W-1:0] ram_data_r2;
    logic [ WORD_W-1:0] ram_data;
    logic               lookup_reads;  // the lookup at home reads the entry

    if (IS_ROOT) begin : g_root
      for (genvar index = 0; index < ENTRIES; index++) begin : g_entry
        assign storage_of[index] = {
          dut.u_root.g_root.list_enable[index], dut.u_root.u_memory.g_flops.memory[index]
        };
      end
      assign ram_fire = dut.u_root.u_memory.read_fire;
      assign ram_valid_r1 = dut.u_root.u_memory.read_valid_r1;
      assign ram_valid_r2 = dut.u_root.u_memory.read_valid_r2;
      assign ram_data_r1 = dut.u_root.u_memory.g_flops.read_data_r1;
      assign ram_data_r2 = dut.u_root.u_memory.g_flops.read_data_r2;
      assign ram_data = dut.u_root.u_memory.read_data;
      assign lookup_reads = !carried[HOME].list_error &&
          carried[HOME].list[ENTRY_BITS-1:0] == entry;
    end else if (IS_LEVEL) begin : g_level
      for (genvar index = 0; index < ENTRIES; index++) begin : g_entry
        assign storage_of[index] = dut.g_level[T].u_lvl.u_memory.g_flops.memory[index];
      end
      assign ram_fire = dut.g_level[T].u_lvl.u_memory.read_fire;
      assign ram_valid_r1 = dut.g_level[T].u_lvl.u_memory.read_valid_r1;
      assign ram_valid_r2 = dut.g_level[T].u_lvl.u_memory.read_valid_r2;
      assign ram_data_r1 = dut.g_level[T].u_lvl.u_memory.g_flops.read_data_r1;
      assign ram_data_r2 = dut.g_level[T].u_lvl.u_memory.g_flops.read_data_r2;
      assign ram_data = dut.g_level[T].u_lvl.u_memory.read_data;
      assign lookup_reads = dut.lvl_down_walk[T-1].entry.kind == KIND_NODE &&
          dut.lvl_down_walk[T-1].child[ENTRY_BITS-1:0] == entry;
    end else if (IS_BUCKET) begin : g_bucket
      logic [RULE_W-1:0] words[WAYS][ROWS];
      logic fires[WAYS];
      logic valid_r1[WAYS];
      logic valid_r2[WAYS];
      logic [RULE_W-1:0] data_r1[WAYS];
      logic [RULE_W-1:0] data_r2[WAYS];
      logic [RULE_W-1:0] data[WAYS];
      leaf_t leaf;

      for (genvar way_index = 0; way_index < WAYS; way_index++) begin : g_way
        for (genvar row = 0; row < ROWS; row++) begin : g_row
          assign words[way_index][row] = dut.u_bkt.g_way[way_index].u_ram.g_flops.memory[row];
        end
        assign fires[way_index] = dut.u_bkt.g_way[way_index].u_ram.read_fire;
        assign valid_r1[way_index] = dut.u_bkt.g_way[way_index].u_ram.read_valid_r1;
        assign valid_r2[way_index] = dut.u_bkt.g_way[way_index].u_ram.read_valid_r2;
        assign data_r1[way_index] = dut.u_bkt.g_way[way_index].u_ram.g_flops.read_data_r1;
        assign data_r2[way_index] = dut.u_bkt.g_way[way_index].u_ram.g_flops.read_data_r2;
        assign data[way_index] = dut.u_bkt.g_way[way_index].u_ram.read_data;
      end
      for (genvar row = 0; row < ROWS; row++) begin : g_entry
        assign storage_of[row] = words[way][row];
      end
      assign ram_fire = fires[way];
      assign ram_valid_r1 = valid_r1[way];
      assign ram_valid_r2 = valid_r2[way];
      assign ram_data_r1 = data_r1[way];
      assign ram_data_r2 = data_r2[way];
      assign ram_data = data[way];
      assign leaf = leaf_t'(dut.lvl_down_walk[LEVELS].entry);
      assign lookup_reads = leaf.kind == KIND_LEAF && leaf.row[ENTRY_BITS-1:0] == entry;
    end else if (IS_SPILL) begin : g_spill
      for (genvar index = 0; index < ENTRIES; index++) begin : g_entry
        assign storage_of[index] = {dut.u_spl.entry_fields[index], dut.u_spl.entry_valid[index]};
      end
      assign ram_fire = 1'b0;
      assign ram_valid_r1 = 1'b0;
      assign ram_valid_r2 = 1'b0;
      assign ram_data_r1 = '0;
      assign ram_data_r2 = '0;
      assign ram_data = '0;
      assign lookup_reads = 1'b1;
    end else begin : g_result
      for (genvar index = 0; index < ENTRIES; index++) begin : g_entry
        assign storage_of[index] = dut.u_res.u_result_memory.g_flops.memory[index];
      end
      assign ram_fire = dut.u_res.u_result_memory.read_fire;
      assign ram_valid_r1 = dut.u_res.u_result_memory.read_valid_r1;
      assign ram_valid_r2 = dut.u_res.u_result_memory.read_valid_r2;
      assign ram_data_r1 = dut.u_res.u_result_memory.g_flops.read_data_r1;
      assign ram_data_r2 = dut.u_res.u_result_memory.g_flops.read_data_r2;
      assign ram_data = dut.u_res.u_result_memory.read_data;
      assign lookup_reads = dut.u_res.track_s10.hit &&
          dut.u_res.track_s10.rule_id[ENTRY_BITS-1:0] == entry;
    end

    assign storage = storage_of[entry];

    // VALUES CARRIED WITH THE SLOTS
    // snap[s] is the entry after every slot up to the one in Ss. stored is
    // the entry after every slot that has passed the home stage.
    logic [0:LAST+1][ENTRY_W-1:0] snap;
    logic [ENTRY_W-1:0] stored;
    logic [ENTRY_W-1:0] entering_snap;
    logic               watched_home;
    logic [0:LAST+1]    watched_f;  // read the entry at home
    logic [0:LAST+1]    fire_f;  // read the memory at home
    logic [0:LAST+1]    behind_f;  // entered right behind a write that changed the entry
    logic [0:LAST+1]    held_f;  // held between home and here
    logic               changed_r;  // the slot in S0 is a write that changed the entry
    logic               reset_seen_r;  // a reset came after a write of the entry
    logic               written_r;
    logic               read_watch_r;
    logic [ENTRY_W-1:0] read_expected_r;

    function automatic logic writes_entry(slot_t slot);
      return is_command(slot, T, 1'b0) && slot.command.index == watched_index;
    endfunction

    function automatic logic reads_entry(slot_t slot);
      return is_command(slot, T, 1'b1) && slot.command.index == watched_index;
    endfunction

    assign entering_snap = writes_entry(entering) ? data_now[ENTRY_W-1:0] : snap[0];
    assign watched_home = reads_entry(carried[HOME]) ||
        (carried[HOME].kind == SLOT_LOOKUP && lookup_reads);

    always_ff @(posedge clk) begin
      if (!started_r || !rst_n) begin
        stored <= cleared(started_r ? stored : storage);
        for (int stage = 0; stage <= LAST + 1; stage++) begin
          snap[stage]      <= cleared(started_r ? stored : storage);
          watched_f[stage] <= 1'b0;
          fire_f[stage]    <= 1'b0;
          behind_f[stage]  <= 1'b0;
          held_f[stage]    <= 1'b0;
        end
        changed_r    <= 1'b0;
        reset_seen_r <= started_r && written_r;
        written_r    <= started_r && written_r;
        read_watch_r <= 1'b0;
      end else begin
        if (unheld) begin
          stored    <= snap[HOME];
          snap[0]   <= entering_snap;
          changed_r <= writes_entry(entering) && entering_snap != snap[0];
          behind_f[0] <= changed_r && entering.kind == SLOT_LOOKUP;
          held_f[0] <= 1'b0;
          for (int stage = 1; stage <= LAST + 1; stage++) begin
            snap[stage]      <= snap[stage-1];
            watched_f[stage] <= watched_f[stage-1];
            fire_f[stage]    <= fire_f[stage-1];
            behind_f[stage]  <= behind_f[stage-1];
            held_f[stage]    <= held_f[stage-1];
          end
          watched_f[HOME+1] <= watched_home;
          fire_f[HOME+1]    <= ram_fire;
          held_f[HOME+1]    <= 1'b0;
          if (writes_entry(entering)) written_r <= 1'b1;
        end else begin
          for (int stage = HOME + 1; stage <= LAST + 1; stage++) held_f[stage] <= 1'b1;
        end
        if (grant_now && reads_entry(entering)) begin
          read_watch_r    <= 1'b1;
          read_expected_r <= snap[0];
        end else if (accept_now) begin
          read_watch_r <= 1'b0;
        end
      end
    end

    // INVARIANTS
    // The design holds the stored value, the value before home changes only
    // at a write of the entry, which is the command in flight, and the read
    // port holds the carried value of a slot that read the entry.
    // The stored value lives through a reset, which the design applies at
    // once and the harness at the edge that ends it.
    always_comb begin
      if (started_r) assert (storage == (rst_n ? stored : cleared(stored)));
      if (rst_n) begin
        assert (stored == snap[HOME+1]);
        for (int stage = 0; stage <= HOME; stage++) begin
          if (writes_entry(carried[stage])) assert (snap[stage] == data_now[ENTRY_W-1:0]);
          else assert (snap[stage] == snap[stage+1]);
        end
        for (int stage = 0; stage <= CAPTURE; stage++) begin
          if (reads_entry(carried[stage])) begin
            assert (read_watch_r && snap[stage] == read_expected_r);
            if (stage > HOME) assert (watched_f[stage]);
          end
        end
        if (read_watch_r) begin
          assert (!pending_r && command_r.read && int'(command_r.target) == T &&
                  command_r.index == watched_index);
        end
      end
    end

    if (!IS_SPILL) begin : g_read_port
      always_comb begin
        if (rst_n) begin
          assert (ram_valid_r1 == fire_f[HOME+1]);
          assert (ram_valid_r2 == fire_f[HOME+2]);
          for (int stage = HOME + 1; stage <= HOME + 3; stage++) begin
            if (watched_f[stage]) assert (fire_f[stage]);
          end
          if (watched_f[HOME+1]) assert (ram_data_r1 == snap[HOME+1][WORD_W-1:0]);
          if (watched_f[HOME+2]) assert (ram_data_r2 == snap[HOME+2][WORD_W-1:0]);
          if (watched_f[HOME+3]) assert (ram_data == snap[HOME+3][WORD_W-1:0]);
        end
      end
    end

    if (IS_ROOT) begin : g_root_invariants
      always_comb begin
        if (rst_n) begin
          if (watched_f[1]) assert (dut.u_root.g_root.enable_r1 == snap[1][ROOT_W-1]);
          if (watched_f[2]) assert (dut.u_root.g_root.enable_r2 == snap[2][ROOT_W-1]);
          if (watched_f[3]) assert (dut.u_root.g_root.enable_r3 == snap[3][ROOT_W-1]);
          for (int stage = 1; stage <= 3; stage++) begin
            if (carried[stage].kind == SLOT_LOOKUP) begin
              assert (fire_f[stage] == !carried[stage].list_error);
            end
          end
        end
      end
    end

    if (IS_LEVEL) begin : g_level_invariants
      always_comb begin
        if (rst_n) begin
          assert (dut.g_level[T].u_lvl.lookup_read_r1 ==
                  (carried[HOME+1].kind == SLOT_LOOKUP && fire_f[HOME+1]));
          assert (dut.g_level[T].u_lvl.lookup_read_r2 ==
                  (carried[HOME+2].kind == SLOT_LOOKUP && fire_f[HOME+2]));
          assert (dut.g_level[T].u_lvl.lookup_read_r3 ==
                  (carried[HOME+3].kind == SLOT_LOOKUP && fire_f[HOME+3]));
        end
      end
    end

    if (IS_RESULT) begin : g_result_invariants
      always_comb begin
        if (rst_n) begin
          if (dut.u_res.track_s10.lookup && dut.u_res.track_s10.hit) begin
            assert (dut.u_res.address_s10 == dut.u_res.track_s10.rule_id[ENTRY_BITS-1:0]);
          end
          if (watched_f[HOME+1] && carried[HOME+1].kind == SLOT_LOOKUP) begin
            assert (dut.u_res.track_s11.hit &&
                    dut.u_res.track_s11.rule_id[ENTRY_BITS-1:0] == entry);
          end
          if (watched_f[HOME+2] && carried[HOME+2].kind == SLOT_LOOKUP) begin
            assert (dut.u_res.track_s12.hit &&
                    dut.u_res.track_s12.rule_id[ENTRY_BITS-1:0] == entry);
          end
          if (watched_f[HOME+3] && carried[HOME+3].kind == SLOT_LOOKUP) begin
            assert (dut.u_res.track_s13.hit &&
                    dut.u_res.track_s13.rule_id[ENTRY_BITS-1:0] == entry);
          end
        end
      end
    end

    // PROPERTIES
    logic compared;

    assign compared = rst_n && carried[COMPARE].kind == SLOT_LOOKUP && watched_f[COMPARE] ||
        IS_SPILL && rst_n && carried[COMPARE].kind == SLOT_LOOKUP;

    if (IS_ROOT) begin : g_root_order
      root_t expected;

      assign expected = root_t'(snap[COMPARE]);

      always_comb begin
        if (compared) begin
          if (expected.enable) begin
            a_root_order : assert (!dut.lvl_down_walk[0].use_global &&
                                   dut.lvl_down_walk[0].entry == expected.node &&
                                   dut.lvl_down_walk[0].default_result == expected.default_result &&
                                   dut.lvl_spl_mask == expected.spill_mask);
          end else begin
            a_root_disabled : assert (dut.lvl_down_walk[0].use_global && dut.lvl_spl_mask == '0);
          end
        end
      end
    end else if (IS_LEVEL) begin : g_level_order
      always_comb begin
        if (compared) a_level_order : assert (dut.lvl_down_walk[T].entry == node_t'(snap[COMPARE]));
      end
    end else if (IS_BUCKET) begin : g_bucket_order
      rule_t way_rules[WAYS];

      for (genvar way_index = 0; way_index < WAYS; way_index++) begin : g_way
        assign way_rules[way_index] = dut.u_bkt.way_rule[way_index];
      end

      always_comb begin
        if (compared) a_bucket_order : assert (way_rules[way] == rule_t'(snap[COMPARE]));
      end
    end else if (IS_SPILL) begin : g_spill_order
      rule_t entry_rules[SPILL_ENTRIES];

      for (genvar index = 0; index < SPILL_ENTRIES; index++) begin : g_entry
        assign entry_rules[index] = dut.u_spl.entry_rule[index];
      end

      always_comb begin
        if (compared) a_spill_order : assert (entry_rules[entry] == rule_t'(snap[COMPARE]));
      end
    end else begin : g_result_order
      always_comb begin
        if (compared) begin
          a_result_order : assert (acl_down_hit && acl_down_result == snap[COMPARE][RESULT_W-1:0]);
        end
      end
    end

    always_comb begin
      if (rst_n && read_watch_r && !dut.u_csr.cmd_busy) begin
        a_read_order : assert (dut.u_csr.read_words == STAGE_W'(read_expected_r));
      end
    end

    // REACHED CASES
    // The result table's compare comes too late in the pipeline for the
    // later cases to be reached in a short search, and the bucket's for a
    // reset after a write.
    always_comb begin
      if (compared) begin
        cover (snap[0] != snap[COMPARE]);
        cover (IS_SPILL ? down_acl_hold : held_f[COMPARE]);
        if (!IS_RESULT) cover (behind_f[COMPARE]);
        if (HOME <= 8) cover (reset_seen_r);
      end
      if (rst_n && read_watch_r && !dut.u_csr.cmd_busy) begin
        if (!IS_RESULT) cover (1'b1);
        if (HOME <= 8) cover (written_r);
      end
    end
  end

endmodule
