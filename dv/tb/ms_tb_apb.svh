// ============================================================================
// ms_tb_apb.svh : APB4 master driver
// ============================================================================

class ms_tb_apb;
  virtual ms_tb_cpu_if cpu;
  semaphore            lock;
  int                  wait_limit;
  bit                  allow_waits;
  int unsigned         accesses;

  function new(virtual ms_tb_cpu_if cpu);
    this.cpu    = cpu;
    lock        = new(1);
    wait_limit  = 64;
    allow_waits = 1'b0;
    accesses    = 0;
  endfunction

  function void idle();
    cpu.psel    = 1'b0;
    cpu.penable = 1'b0;
    cpu.pwrite  = 1'b0;
    cpu.paddr   = '0;
    cpu.pwdata  = '0;
    cpu.pstrb   = '0;
    cpu.pprot   = '0;
  endfunction

  // --------------------------------------------------------------------------
  // One transfer. Inputs change on the falling edge and are sampled by the
  // block on the rising edge.
  // --------------------------------------------------------------------------
  task automatic transfer(input bit write, input bit [11:0] addr, input bit [31:0] wdata,
                          input bit [3:0] strb, output bit [31:0] rdata, output bit slverr,
                          output int waits);
    lock.get();

    // Setup
    @(negedge cpu.clk);
    cpu.psel    = 1'b1;
    cpu.penable = 1'b0;
    cpu.pwrite  = write;
    cpu.paddr   = addr;
    cpu.pwdata  = write ? wdata : 32'($urandom);
    cpu.pstrb   = write ? strb : 4'b0000;
    cpu.pprot   = 3'($urandom);

    // Access
    @(negedge cpu.clk);
    cpu.penable = 1'b1;
    waits       = 0;
    forever begin
      @(posedge cpu.clk);
      if (cpu.pready === 1'b1) break;
      waits++;
      if (waits > wait_limit) begin
        tb_fail(
            $sformatf(
            "APB %s of %03h got no PREADY in %0d cycles", write ? "write" : "read", addr, wait_limit
            ));
        break;
      end
    end
    rdata  = cpu.prdata;
    slverr = cpu.pslverr;
    accesses++;

    if (waits != 0 && !allow_waits) begin
      tb_fail($sformatf("APB access to %03h took %0d wait states", addr, waits));
    end
    if ($isunknown(cpu.pslverr) || (!write && $isunknown(cpu.prdata))) begin
      tb_fail($sformatf("APB access to %03h returned unknown bits", addr));
    end

    @(negedge cpu.clk);
    idle();
    lock.put();
  endtask

  // --------------------------------------------------------------------------
  // Register access with the expected error response
  // --------------------------------------------------------------------------
  task automatic write(input bit [11:0] addr, input bit [31:0] value, input bit expect_error = 1'b0,
                       input bit [3:0] strb = 4'b1111);
    bit [31:0] rdata;
    bit        slverr;
    int        waits;
    transfer(1'b1, addr, value, strb, rdata, slverr, waits);
    tb_check(slverr == expect_error, $sformatf(
             "APB write %03h = %08h strobes %b: PSLVERR %0d, expected %0d",
             addr,
             value,
             strb,
             slverr,
             expect_error
             ));
  endtask

  task automatic read(input bit [11:0] addr, output bit [31:0] value,
                      input bit expect_error = 1'b0);
    bit slverr;
    int waits;
    transfer(1'b0, addr, '0, 4'b0000, value, slverr, waits);
    tb_check(slverr == expect_error, $sformatf(
             "APB read %03h: PSLVERR %0d, expected %0d", addr, slverr, expect_error));
  endtask

  task automatic read_expect(input bit [11:0] addr, input bit [31:0] expected,
                             input bit [31:0] mask = 32'hFFFF_FFFF);
    bit [31:0] value;
    read(addr, value);
    tb_check((value & mask) == (expected & mask), $sformatf(
             "register %03h reads %08h, expected %08h under mask %08h", addr, value, expected, mask
             ));
  endtask

endclass
