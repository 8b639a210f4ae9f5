// APB4 requester on a virtual interface: setup then access phase, byte
// strobes, zero-wait-state completer. Shared by every thread through a lock.
`ifndef APB_DRIVER_SVH
`define APB_DRIVER_SVH

class apb_driver;
  virtual ps2_apb_if vif;
  semaphore          bus_lock;
  // Access-phase cycles of CMD writes with COMMIT set, for the commit monitor.
  longint unsigned   commit_write_cycles[$];
  longint unsigned   flush_write_cycles [$];
  int unsigned       transfers;

  function new(virtual ps2_apb_if vif);
    this.vif  = vif;
    bus_lock  = new(1);
    transfers = 0;
  endfunction

  // Idle bus; called once at the drive point before any thread starts.
  function void idle();
    vif.psel    = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite  = 1'b0;
    vif.paddr   = '0;
    vif.pwdata  = '0;
    vif.pstrb   = '0;
    vif.pprot   = '0;
  endfunction

  // One transfer. Called at a drive point; returns at the drive point of the
  // cycle after the access phase, so transfers run back to back.
  task automatic transfer(input bit write, input bit [11:0] addr, input bit [31:0] wdata,
                          input bit [3:0] strb, output bit [31:0] rdata, output bit slverr,
                          output longint unsigned setup_cycle);
    bus_lock.get(1);
    vif.psel    = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite  = write;
    vif.paddr   = addr;
    vif.pwdata  = write ? wdata : $urandom();
    vif.pstrb   = write ? strb : 4'h0;
    vif.pprot   = 3'($urandom());
    setup_cycle = vif.cycle;
    #(TB_CYCLE_PS);
    vif.penable = 1'b1;
    rdata       = vif.prdata;
    slverr      = vif.pslverr;
    ps2_tb_log::check(vif.pready == 1'b1, $sformatf("pready in the access phase at 0x%03h", addr),
                      1, vif.pready);
    if (write && addr == REG_CMD && strb[0] && wdata[0]) begin
      commit_write_cycles.push_back(vif.cycle);
    end
    if (write && addr == REG_CMD && strb[0] && wdata[1]) begin
      flush_write_cycles.push_back(vif.cycle);
    end
    #(TB_CYCLE_PS);
    vif.psel    = 1'b0;
    vif.penable = 1'b0;
    transfers++;
    bus_lock.put(1);
  endtask

  task automatic read(input bit [11:0] addr, output bit [31:0] rdata);
    bit              slverr;
    longint unsigned setup_cycle;
    transfer(1'b0, addr, 32'h0, 4'h0, rdata, slverr, setup_cycle);
    ps2_tb_log::check_eq($sformatf("pslverr of a read at 0x%03h", addr), 0, slverr);
  endtask

  task automatic read_timed(input bit [11:0] addr, output bit [31:0] rdata,
                            output longint unsigned setup_cycle);
    bit slverr;
    transfer(1'b0, addr, 32'h0, 4'h0, rdata, slverr, setup_cycle);
    ps2_tb_log::check_eq($sformatf("pslverr of a read at 0x%03h", addr), 0, slverr);
  endtask

  task automatic write(input bit [11:0] addr, input bit [31:0] wdata, input bit [3:0] strb = 4'hF);
    bit              [31:0] rdata;
    bit                     slverr;
    longint unsigned        setup_cycle;
    transfer(1'b1, addr, wdata, strb, rdata, slverr, setup_cycle);
    ps2_tb_log::check_eq($sformatf("pslverr of a write at 0x%03h", addr), 0, slverr);
  endtask
endclass

`endif
