// APB DRIVER
class fth_apb_driver;
  virtual fth_apb_if vif;
  fth_rng rng;
  int idle_percent = 30;
  bit locked;

  int accesses;
  int errors;  // PSLVERR on an access expected to succeed

  function new(virtual fth_apb_if vif, fth_rng rng);
    this.vif = vif;
    this.rng = rng;
  endfunction

  task idle();
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite <= 1'b0;
    vif.paddr <= '0;
    vif.pwdata <= '0;
    vif.pstrb <= '0;
    vif.pprot <= '0;
  endtask

  // Abandons an access cut short by reset
  function void release_lock();
    locked = 1'b0;
  endfunction

  task access (bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
               output bit slverr, input bit [3:0] strb = 4'hF);
    while (locked) @(posedge vif.clk);
    locked = 1'b1;
    while (rng.chance(idle_percent)) @(posedge vif.clk);

    // Setup phase
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= write;
    vif.paddr <= addr;
    vif.pwdata <= write ? wdata : rng.next32();
    vif.pstrb <= write ? strb : 4'h0;
    vif.pprot <= 3'(rng.next32());
    @(posedge vif.clk);

    // Access phase
    vif.penable <= 1'b1;
    do @(posedge vif.clk); while (!vif.pready && vif.rst_n);
    rdata  = vif.prdata;
    slverr = vif.pslverr;
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    accesses++;
    locked = 1'b0;
  endtask

  task write(bit [11:0] addr, bit [31:0] data);
    bit [31:0] unused;
    bit slverr;
    access (1'b1, addr, data, unused, slverr);
    if (slverr) begin
      errors++;
      $display("apb: PSLVERR on write of %h to %h", data, addr);
    end
  endtask

  task read(bit [11:0] addr, output bit [31:0] data);
    bit slverr;
    access (1'b0, addr, '0, data, slverr);
    if (slverr) begin
      errors++;
      $display("apb: PSLVERR on read of %h", addr);
    end
  endtask

  // Starts a read whose setup phase is sampled at the first edge with reset
  // released. The caller releases reset on the same edge as this call.
  task read_at_release(bit [11:0] addr, output bit [31:0] data, output bit ready);
    while (locked) @(posedge vif.clk);
    locked = 1'b1;
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= 1'b0;
    vif.paddr <= addr;
    vif.pstrb <= 4'h0;
    @(posedge vif.clk);
    vif.penable <= 1'b1;
    @(posedge vif.clk);
    ready = vif.pready;
    data  = vif.prdata;
    while (!vif.pready) @(posedge vif.clk);
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    accesses++;
    locked = 1'b0;
  endtask

  // Starts a read whose setup phase is sampled at a reset edge. Its access
  // phase is held by the reset and completes in the first cycle after it.
  task read_in_reset(bit [11:0] addr, output bit [31:0] data);
    while (locked) @(posedge vif.clk);
    locked = 1'b1;
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= 1'b0;
    vif.paddr <= addr;
    vif.pstrb <= 4'h0;
    @(posedge vif.clk);
    vif.penable <= 1'b1;
    do @(posedge vif.clk); while (!vif.pready);
    data = vif.prdata;
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    accesses++;
    locked = 1'b0;
  endtask
endclass
