// AXI4-Lite master of the ACL testbench, one write and one read at a time.

class jt_acl_axi_host;
  virtual jt_acl_axi_if vif;
  string name = "host";
  int unsigned errors;

  // TIMING
  // Random timing offers AW and W apart, delays AR, and holds BREADY and RREADY low for a while.
  // Fixed timing offers everything at once and takes every response at once.
  bit random_timing = 1;
  int unsigned max_delay = 3;
  int unsigned ready_stall_max = 6;
  int unsigned handshake_limit = 4000;

  bit write_busy;
  bit read_busy;
  longint unsigned resets;  // counted by the environment as each reset begins
  longint unsigned writes;
  longint unsigned reads;

  function new(virtual jt_acl_axi_if vif);
    this.vif = vif;
    idle();
  endfunction

  function void error(string message);
    errors++;
    $error("%s: %s", name, message);
  endfunction

  function void idle();
    vif.awvalid = 1'b0;
    vif.awaddr  = '0;
    vif.awprot  = '0;
    vif.wvalid  = 1'b0;
    vif.wdata   = '0;
    vif.wstrb   = '0;
    vif.bready  = 1'b0;
    vif.arvalid = 1'b0;
    vif.araddr  = '0;
    vif.arprot  = '0;
    vif.rready  = 1'b0;
  endfunction

  function int unsigned pick_delay();
    if (!random_timing) return 0;
    if ($urandom_range(0, 9) == 0) return $urandom_range(max_delay + 1, 3 * max_delay + 2);
    return ($urandom_range(0, 2) == 0) ? 0 : $urandom_range(0, max_delay);
  endfunction

  function int unsigned pick_stall();
    if (!random_timing) return 0;
    case ($urandom_range(0, 9))
      0, 1, 2, 3, 4: return 0;
      5, 6, 7, 8: return $urandom_range(1, 3);
      default: return $urandom_range(4, ready_stall_max);
    endcase
  endfunction

  // WRITE
  // An immediate write drives its channels at once, from a falling edge; any other starts at the
  // next rising edge. Reset ends the access with aborted set, also a reset that began and ended
  // while the access waited for its channel or for its first edge. The cycles returned are those
  // of the address handshake and of the first cycle BVALID is high.
  task automatic write(bit [11:0] address, bit [31:0] data, bit [3:0] strobe, output bit [1:0] resp,
                       output longint response_cycle, output longint accept_cycle,
                       output bit aborted, input bit immediate = 0);
    int unsigned address_gap = immediate ? 0 : pick_delay();
    int unsigned data_gap = immediate ? 0 : pick_delay();
    int unsigned stall = pick_stall();
    bit address_on = 0;
    bit data_on = 0;
    bit address_done = 0;
    bit data_done = 0;
    bit ready;
    int unsigned waited = 0;
    longint unsigned resets_before = resets;
    while (write_busy) @(posedge vif.clk);
    write_busy = 1;
    resp = 2'b11;
    response_cycle = -1;
    accept_cycle = -1;
    aborted = 0;
    if (!immediate) @(posedge vif.clk);
    aborted = resets != resets_before;

    // REQUEST
    while (!aborted) begin
      if (!address_done && !address_on) begin
        if (address_gap == 0) begin
          address_on = 1;
          if (immediate) begin
            vif.awvalid = 1'b1;
            vif.awaddr  = address;
            vif.awprot  = 3'($urandom);
          end else begin
            vif.awvalid <= 1'b1;
            vif.awaddr  <= address;
            vif.awprot  <= 3'($urandom);
          end
        end else address_gap--;
      end
      if (!data_done && !data_on) begin
        if (data_gap == 0) begin
          data_on = 1;
          if (immediate) begin
            vif.wvalid = 1'b1;
            vif.wdata  = data;
            vif.wstrb  = strobe;
          end else begin
            vif.wvalid <= 1'b1;
            vif.wdata  <= data;
            vif.wstrb  <= strobe;
          end
        end else data_gap--;
      end
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) begin
        aborted = 1;
        break;
      end
      if (address_on && vif.awready === 1'b1) begin
        address_on = 0;
        address_done = 1;
        accept_cycle = vif.cycle;
        vif.awvalid <= 1'b0;
      end
      if (data_on && vif.wready === 1'b1) begin
        data_on = 0;
        data_done = 1;
        vif.wvalid <= 1'b0;
      end
      if (address_done && data_done) break;
      if (++waited > handshake_limit) begin
        error($sformatf("write to 0x%03h not accepted in %0d cycles", address, waited));
        aborted = 1;
        break;
      end
    end

    // RESPONSE
    ready = (stall == 0);
    waited = 0;
    if (!aborted) begin
      vif.bready <= ready;
      forever begin
        @(posedge vif.clk);
        if (vif.rst_n !== 1'b1) begin
          aborted = 1;
          break;
        end
        if (vif.bvalid === 1'b1) begin
          if (response_cycle < 0) response_cycle = vif.cycle;
          if (ready) begin
            resp = vif.bresp;
            break;
          end
        end
        if (!ready) begin
          if (stall > 0) stall--;
          if (stall == 0) ready = 1;
        end
        vif.bready <= ready;
        if (++waited > handshake_limit) begin
          error($sformatf("write to 0x%03h not answered in %0d cycles", address, waited));
          aborted = 1;
          break;
        end
      end
    end
    vif.awvalid <= 1'b0;
    vif.wvalid  <= 1'b0;
    vif.bready  <= 1'b0;
    writes++;
    write_busy = 0;
  endtask

  // READ
  task automatic read(bit [11:0] address, output bit [31:0] data, output bit [1:0] resp,
                      output longint response_cycle, output longint accept_cycle,
                      output bit aborted, input bit immediate = 0);
    int unsigned address_gap = immediate ? 0 : pick_delay();
    int unsigned stall = pick_stall();
    bit ready;
    int unsigned waited = 0;
    longint unsigned resets_before = resets;
    while (read_busy) @(posedge vif.clk);
    read_busy = 1;
    data = 0;
    resp = 2'b11;
    response_cycle = -1;
    accept_cycle = -1;
    aborted = 0;
    if (!immediate) begin
      @(posedge vif.clk);
      repeat (address_gap) @(posedge vif.clk);
      aborted = resets != resets_before;
      if (!aborted) begin
        vif.arvalid <= 1'b1;
        vif.araddr  <= address;
        vif.arprot  <= 3'($urandom);
      end
    end else begin
      vif.arvalid = 1'b1;
      vif.araddr  = address;
      vif.arprot  = 3'($urandom);
    end
    while (!aborted) begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) begin
        aborted = 1;
        break;
      end
      if (vif.arready === 1'b1) begin
        accept_cycle = vif.cycle;
        vif.arvalid <= 1'b0;
        break;
      end
      if (++waited > handshake_limit) begin
        error($sformatf("read of 0x%03h not accepted in %0d cycles", address, waited));
        aborted = 1;
        break;
      end
    end

    ready = (stall == 0);
    waited = 0;
    if (!aborted) begin
      vif.rready <= ready;
      forever begin
        @(posedge vif.clk);
        if (vif.rst_n !== 1'b1) begin
          aborted = 1;
          break;
        end
        if (vif.rvalid === 1'b1) begin
          if (response_cycle < 0) response_cycle = vif.cycle;
          if (ready) begin
            resp = vif.rresp;
            data = vif.rdata;
            break;
          end
        end
        if (!ready) begin
          if (stall > 0) stall--;
          if (stall == 0) ready = 1;
        end
        vif.rready <= ready;
        if (++waited > handshake_limit) begin
          error($sformatf("read of 0x%03h not answered in %0d cycles", address, waited));
          aborted = 1;
          break;
        end
      end
    end
    vif.arvalid <= 1'b0;
    vif.rready  <= 1'b0;
    reads++;
    read_busy = 0;
  endtask
endclass
