// APB MASTER

class bdo_otl_apb_master;
  virtual bdo_otl_tb_if vif;
  int unsigned          timeout_cycles   = 2000;
  int unsigned          last_wait_cycles;

  function new(input virtual bdo_otl_tb_if vif);
    this.vif = vif;
  endfunction

  function void idle();
    vif.apb_req = '0;
  endfunction

  // Called at a negedge: setup phase in this cycle, access phase until PREADY
  task transfer(input bit write, input logic [APB_ADDR_W-1:0] address,
                input logic [APB_DATA_W-1:0] write_data, input logic [3:0] strobe,
                output logic [APB_DATA_W-1:0] read_data, output bit slave_error);
    apb_req_t request;
    request = '0;
    request.psel = 1'b1;
    request.pwrite = write;
    request.paddr = address;
    request.pwdata = write ? write_data : '0;
    request.pstrb = write ? strobe : 4'h0;
    vif.apb_req = request;
    @(negedge vif.clk);
    request.penable = 1'b1;
    vif.apb_req = request;

    // PREADY is looked at in the middle of the low clock phase
    last_wait_cycles = 0;
    while (1) begin
      #0.5ns;
      if (vif.apb_rsp.pready) break;
      last_wait_cycles++;
      if (last_wait_cycles >= timeout_cycles)
        $fatal(
            1,
            "APB %s at 0x%04h got no PREADY in %0d cycles",
            write ? "write" : "read",
            address,
            timeout_cycles
        );
      @(negedge vif.clk);
    end
    read_data   = vif.apb_rsp.prdata;
    slave_error = vif.apb_rsp.pslverr;
    @(negedge vif.clk);
    idle();
  endtask

  task write(input logic [APB_ADDR_W-1:0] address, input logic [APB_DATA_W-1:0] data);
    logic [APB_DATA_W-1:0] unused;
    bit                    slave_error;
    transfer(1'b1, address, data, 4'hF, unused, slave_error);
    if (slave_error) $fatal(1, "APB write to 0x%04h returned PSLVERR", address);
  endtask

  task read(input logic [APB_ADDR_W-1:0] address, output logic [APB_DATA_W-1:0] data);
    bit slave_error;
    transfer(1'b0, address, '0, 4'h0, data, slave_error);
    if (slave_error) $fatal(1, "APB read of 0x%04h returned PSLVERR", address);
  endtask
endclass
