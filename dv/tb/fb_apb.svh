class fb_apb;
  localparam int WaitStates = 1;  // every transfer, read or write

  virtual fb_tb_if vif;
  int unsigned wait_limit = 16;

  function new(virtual fb_tb_if vif);
    this.vif = vif;
  endfunction

  function void drive_idle();
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite = 1'b0;
    vif.paddr = '0;
    vif.pwdata = '0;
    vif.pstrb = '0;
    vif.pprot = '0;
  endfunction

  // One transfer. Returns the number of wait states, or -1 if PREADY never came.
  task automatic transfer(input bit write, input logic [ApbAddrW-1:0] addr, input logic [ApbDataW-1:0] wdata,
                          output logic [ApbDataW-1:0] rdata, output bit err, output int waits);
    @(negedge vif.clk);
    vif.psel = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite = write;
    vif.paddr = addr;
    vif.pwdata = wdata;
    vif.pstrb = write ? '1 : '0;
    vif.pprot = '0;

    @(negedge vif.clk);
    vif.penable = 1'b1;
    waits = 0;
    #1;
    while (!vif.pready) begin
      if (waits >= int'(wait_limit)) begin
        waits = -1;
        break;
      end
      @(negedge vif.clk);
      #1;
      waits++;
    end
    rdata = vif.prdata;
    err = vif.pslverr;

    @(negedge vif.clk);
    drive_idle();
  endtask

  task automatic write(input logic [ApbAddrW-1:0] addr, input logic [ApbDataW-1:0] wdata, output bit err);
    logic [ApbDataW-1:0] unused;
    int waits;
    transfer(1'b1, addr, wdata, unused, err, waits);
    if (waits < 0) tb_fail($sformatf("APB write to 0x%0h got no PREADY", addr));
    else if (waits != WaitStates) tb_error($sformatf("APB write to 0x%0h took %0d wait states", addr, waits));
  endtask

  task automatic read(input logic [ApbAddrW-1:0] addr, output logic [ApbDataW-1:0] rdata, output bit err);
    int waits;
    transfer(1'b0, addr, '0, rdata, err, waits);
    if (waits < 0) tb_fail($sformatf("APB read of 0x%0h got no PREADY", addr));
    else if (waits != WaitStates) tb_error($sformatf("APB read of 0x%0h took %0d wait states", addr, waits));
  endtask
endclass
