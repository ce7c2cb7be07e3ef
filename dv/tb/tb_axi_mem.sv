// ============================================================================
// tb_axi_mem.sv : random AXI4 master against the slave memory model
// ============================================================================

module tb_axi_mem;

  import ms_tb_pkg::*;

  localparam int IDS = 32;
  localparam int BEAT = 32;
  localparam longint unsigned READ_AREA = 64'h12_3400_0000;
  localparam longint unsigned WRITE_AREA = 64'h45_6700_0000;
  localparam int AREA_BYTES = 3 * 4096;
  localparam int ERROR_BEATS = 4;

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;

  logic [  4:0] axi_awid = '0;
  logic [ 39:0] axi_awaddr = '0;
  logic [  7:0] axi_awlen = '0;
  logic [  2:0] axi_awsize = 3'd5;
  logic [  1:0] axi_awburst = 2'b01;
  logic [  3:0] axi_awcache = 4'b0011;
  logic [  2:0] axi_awprot = '0;
  logic         axi_awvalid = 1'b0;
  logic         axi_awready;
  logic [255:0] axi_wdata = '0;
  logic [ 31:0] axi_wstrb = '0;
  logic         axi_wlast = 1'b0;
  logic         axi_wvalid = 1'b0;
  logic         axi_wready;
  logic [  4:0] axi_bid;
  logic [  1:0] axi_bresp;
  logic         axi_bvalid;
  logic         axi_bready = 1'b0;
  logic [  4:0] axi_arid = '0;
  logic [ 39:0] axi_araddr = '0;
  logic [  7:0] axi_arlen = '0;
  logic [  2:0] axi_arsize = 3'd5;
  logic [  1:0] axi_arburst = 2'b01;
  logic [  3:0] axi_arcache = 4'b0011;
  logic [  2:0] axi_arprot = '0;
  logic         axi_arvalid = 1'b0;
  logic         axi_arready;
  logic [  4:0] axi_rid;
  logic [255:0] axi_rdata;
  logic [  1:0] axi_rresp;
  logic         axi_rlast;
  logic         axi_rvalid;
  logic         axi_rready = 1'b0;

  always #1 clk = ~clk;

  ms_tb_axi_mem u_axi (.*);

  ms_tb_memory     memory;
  longint unsigned cycle = 0;
  byte unsigned    shadow                    [longint unsigned];
  bit              read_busy                 [IDS];
  longint unsigned read_addr                 [IDS];
  int              read_left                 [IDS];
  longint unsigned read_issue                [IDS];
  int              reads_done = 0;
  int              reordered = 0;
  int              interleaved = 0;
  int              read_errors = 0;
  int              write_errors = 0;
  int              writes_done = 0;
  longint unsigned last_finished = 0;
  int              last_rid = -1;
  bit              last_rlast = 1'b1;
  int              writes_expected_error = 0;
  int              b_pending = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // --------------------------------------------------------------------------
  // Reads: data, order of beats within an ID and error responses
  // --------------------------------------------------------------------------
  task automatic issue_read(longint unsigned area, int ids_limit);
    int              id;
    int              len;
    longint unsigned addr;
    forever begin
      id = $urandom_range(ids_limit - 1);
      if (!read_busy[id]) break;
      @(posedge clk);
    end
    len  = $urandom_range(15);
    addr = area + BEAT * $urandom_range(AREA_BYTES / BEAT - 16);
    if ((addr % 4096) + (len + 1) * BEAT > 4096) len = int'((4096 - addr % 4096) / BEAT) - 1;
    read_busy[id]  = 1'b1;
    read_addr[id]  = addr;
    read_left[id]  = len + 1;
    read_issue[id] = cycle;
    @(negedge clk);
    axi_arid    = 5'(id);
    axi_araddr  = addr[39:0];
    axi_arlen   = 8'(len);
    axi_arvalid = 1'b1;
    do @(posedge clk); while (!axi_arready);
    @(negedge clk);
    axi_arvalid = 1'b0;
  endtask

  always @(posedge clk) begin
    int         id;
    bit [255:0] expected;
    if (rst_n && axi_rvalid && axi_rready) begin
      id = int'(axi_rid);
      if (!read_busy[id]) begin
        tb_fail($sformatf("read data for idle ID %0d", id));
      end else begin
        for (int i = 0; i < 32; i++) begin
          expected[8*i+:8] = shadow.exists(read_addr[id] + i) ? shadow[read_addr[id]+i] :
              memory.peek(read_addr[id] + i);
        end
        if (memory.read_error.exists(read_addr[id])) begin
          tb_check(axi_rresp == 2'(memory.read_error[read_addr[id]]), $sformatf(
                   "beat %010h: RRESP %0d, injected %0d",
                   read_addr[id],
                   axi_rresp,
                   memory.read_error[read_addr[id]]
                   ));
          read_errors++;
        end else begin
          tb_check(axi_rresp == 2'b00 && axi_rdata == expected, $sformatf(
                   "beat %010h: RRESP %0d, data %h, expected %h",
                   read_addr[id],
                   axi_rresp,
                   axi_rdata,
                   expected
                   ));
        end
        tb_check(axi_rlast == (read_left[id] == 1), $sformatf(
                 "ID %0d: RLAST %0d with %0d beats left", id, axi_rlast, read_left[id]));
        if (!last_rlast && last_rid != id) interleaved++;
        last_rid   = id;
        last_rlast = axi_rlast;
        read_addr[id] += BEAT;
        read_left[id]--;
        if (read_left[id] == 0) begin
          read_busy[id] = 1'b0;
          reads_done++;
          if (read_issue[id] < last_finished) reordered++;
          last_finished = read_issue[id];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Writes: random strobes, one AWID, responses in order
  // --------------------------------------------------------------------------
  task automatic issue_write(longint unsigned area, bit fill);
    int                      len;
    longint unsigned         addr;
    bit                      error;
    bit              [255:0] data;
    bit              [ 31:0] strb;
    len  = $urandom_range(15);
    addr = area + BEAT * $urandom_range(AREA_BYTES / BEAT - 16);
    if ((addr % 4096) + (len + 1) * BEAT > 4096) len = int'((4096 - addr % 4096) / BEAT) - 1;
    error = 1'b0;
    for (int beat = 0; beat <= len; beat++) begin
      if (memory.write_error.exists(addr + BEAT * beat)) error = 1'b1;
    end
    writes_expected_error += error;
    b_pending++;

    @(negedge clk);
    axi_awaddr  = addr[39:0];
    axi_awlen   = 8'(len);
    axi_awvalid = 1'b1;
    do @(posedge clk); while (!axi_awready);
    @(negedge clk);
    axi_awvalid = 1'b0;
    for (int beat = 0; beat <= len; beat++) begin
      data = {8{$urandom}};
      strb = fill ? '1 : $urandom;
      axi_wdata = data;
      axi_wstrb = strb;
      axi_wlast = beat == len;
      axi_wvalid = 1'b1;
      do @(posedge clk); while (!axi_wready);
      if (!memory.write_error.exists(addr + BEAT * beat)) begin
        for (int i = 0; i < 32; i++) begin
          if (strb[i]) shadow[addr+BEAT*beat+i] = data[8*i+:8];
        end
      end
      @(negedge clk);
      axi_wvalid = 1'b0;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && axi_bvalid && axi_bready) begin
      tb_check(axi_bid == 0, $sformatf("BID %0d", axi_bid));
      if (axi_bresp != 2'b00) write_errors++;
      writes_done++;
      b_pending--;
    end
  end

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  task automatic drain(int limit);
    int waited;
    bit busy;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      busy = b_pending != 0;
      foreach (read_busy[i]) busy |= read_busy[i];
    end while (busy && waited < limit);
    tb_check(!busy, $sformatf("transfers still open after %0d cycles", limit));
  endtask

  initial begin
    int bursts;

    memory    = new();
    u_axi.mem = memory;
    if (!$value$plusargs("bursts=%d", bursts)) bursts = 400;
    for (int i = 0; i < AREA_BYTES; i++) memory.poke(READ_AREA + i, 8'($urandom));
    for (int i = 0; i < ERROR_BEATS; i++) begin
      memory.read_error[READ_AREA+BEAT*(4*i+3)]   = (i % 2) ? MS_RESP_DECERR : MS_RESP_SLVERR;
      memory.write_error[WRITE_AREA+BEAT*(4*i+3)] = MS_RESP_SLVERR;
    end

    repeat (4) @(negedge clk);
    rst_n      = 1'b1;
    axi_rready = 1'b1;
    axi_bready = 1'b1;

    // Reads from many IDs at once, writes beside them
    fork
      for (int i = 0; i < bursts; i++) issue_read(READ_AREA, IDS);
      for (int i = 0; i < bursts / 2; i++) issue_write(WRITE_AREA, 1'b0);
    join
    drain(5000);

    // Read back what was written
    for (int i = 0; i < bursts / 4; i++) issue_read(WRITE_AREA, 4);
    drain(5000);

    $display(
        "tb_axi_mem: %0d reads, %0d writes, %0d reordered, %0d interleaved, %0d reads in flight",
        reads_done, writes_done, reordered, interleaved, u_axi.rd_outstanding_max);
    tb_check(reordered > 0, "no read burst finished out of issue order");
    tb_check(interleaved > 0, "no read burst was interleaved with another");
    tb_check(read_errors > 0, "no injected read error was returned");
    tb_check(write_errors == writes_expected_error, $sformatf(
             "%0d write errors, %0d expected", write_errors, writes_expected_error));
    tb_check(u_axi.rd_outstanding_max > 8, "fewer than 9 reads were ever in flight");
    if (tb_errors == 0 && tb_checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    wait (cycle >= 200_000);
    $error("watchdog");
    $display("TEST FAILED");
    $fatal(1, "watchdog");
  end

endmodule
