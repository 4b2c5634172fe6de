// ============================================================================
// hds_apb_driver.svh : APB4 requester with read, write and error checks
// ============================================================================

class hds_apb_driver;
  virtual hds_apb_if vif;
  virtual hds_sys_if sys;
  semaphore          lock;
  int unsigned       transfers;
  int unsigned       aborted_transfers;

  // Result of the last transfer
  bit [31:0]         last_rdata;
  bit                last_error;
  bit                last_aborted;
  int unsigned       last_wait_states;
  longint unsigned   last_done_edge;

  function new(virtual hds_apb_if vif, virtual hds_sys_if sys);
    this.vif  = vif;
    this.sys  = sys;
    this.lock = new(1);
  endfunction

  function void idle();
    vif.psel    = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite  = 1'b0;
    vif.paddr   = '0;
    vif.pwdata  = '0;
    vif.pstrb   = '0;
    vif.pprot   = '0;
  endfunction

  // --------------------------------------------------------------------------
  // One transfer. Called one nanosecond after edge e, the setup phase is
  // sampled at e + 1 and the first access phase at e + 2; otherwise the setup
  // phase waits for the next edge. A reset ends the transfer as aborted.
  // --------------------------------------------------------------------------
  task transfer(bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb,
                output bit [31:0] rdata, output bit error, output bit aborted);
    bit ready;
    lock.get(1);
    if (!at_drive_point()) begin
      @(posedge vif.clk);
      #1;
    end
    rdata   = '0;
    error   = 1'b0;
    aborted = 1'b0;
    last_wait_states = 0;

    vif.psel    = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite  = write;
    vif.paddr   = addr;
    vif.pwdata  = write ? wdata : $urandom();
    vif.pstrb   = write ? strb : 4'b0000;
    vif.pprot   = 3'($urandom_range(7));
    @(posedge vif.clk);
    #1;
    vif.penable = 1'b1;

    forever begin
      @(negedge vif.clk);
      if (sys.rst_n !== 1'b1) begin
        aborted = 1'b1;
        break;
      end
      ready = vif.pready === 1'b1;
      rdata = vif.prdata;
      error = vif.pslverr === 1'b1;
      @(posedge vif.clk);
      #1;
      if (ready) break;
      last_wait_states++;
    end
    if (aborted) begin
      @(posedge vif.clk);
      #1;
      aborted_transfers++;
    end
    last_done_edge = edge_now();
    idle();
    transfers++;
    last_rdata   = rdata;
    last_error   = error;
    last_aborted = aborted;
    lock.put(1);
  endtask

  // --------------------------------------------------------------------------
  // Convenience tasks
  // --------------------------------------------------------------------------
  task write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'b1111);
    bit [31:0] rdata;
    bit        error;
    bit        aborted;
    transfer(1'b1, addr, data, strb, rdata, error, aborted);
    if (!aborted) begin
      hds_log::check(!error, $sformatf("APB write 0x%03h = 0x%08h ended with PSLVERR", addr, data));
    end
  endtask

  task read(bit [11:0] addr, output bit [31:0] data);
    bit error;
    bit aborted;
    transfer(1'b0, addr, '0, 4'b0000, data, error, aborted);
    if (!aborted) begin
      hds_log::check(!error, $sformatf("APB read 0x%03h ended with PSLVERR", addr));
    end
  endtask

  // Reads and compares the bits under mask
  task read_expect(bit [11:0] addr, bit [31:0] expected, bit [31:0] mask = '1, string what = "");
    bit [31:0] data;
    read(addr, data);
    if (last_aborted) return;
    hds_log::check((data & mask) == (expected & mask),
                   $sformatf("APB read 0x%03h%s: 0x%08h, expected 0x%08h under mask 0x%08h",
                             addr, what == "" ? "" : {" (", what, ")"}, data, expected, mask));
  endtask

  task write_expect_error(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'b1111,
                          string what = "");
    bit [31:0] rdata;
    bit        error;
    bit        aborted;
    transfer(1'b1, addr, data, strb, rdata, error, aborted);
    if (!aborted) begin
      hds_log::check(error, $sformatf("APB write 0x%03h = 0x%08h%s: no PSLVERR", addr, data,
                                      what == "" ? "" : {" (", what, ")"}));
    end
  endtask

  task read_expect_error(bit [11:0] addr, string what = "");
    bit [31:0] rdata;
    bit        error;
    bit        aborted;
    transfer(1'b0, addr, '0, 4'b0000, rdata, error, aborted);
    if (!aborted) begin
      hds_log::check(error, $sformatf("APB read 0x%03h%s: no PSLVERR", addr,
                                      what == "" ? "" : {" (", what, ")"}));
    end
  endtask

  // Starts a write whose first access phase is sampled at edge access_edge
  task write_at(longint unsigned access_edge, bit [11:0] addr, bit [31:0] data,
                bit [3:0] strb = 4'b1111, bit expect_error = 1'b0);
    if (edge_now() + 2 > access_edge) begin
      hds_log::error($sformatf("APB write for edge %0d asked too late", access_edge));
      return;
    end
    while (edge_now() + 2 < access_edge) begin
      @(posedge vif.clk);
      #1;
    end
    if (expect_error) write_expect_error(addr, data, strb);
    else write(addr, data, strb);
  endtask
endclass
