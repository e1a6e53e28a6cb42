// RAM-window access in the first cycle after reset ends
class apb_ram_after_reset extends bdo_test_base;
  localparam int ROUNDS = 6;

  function new(input string name, input virtual bdo_tb_if vif, input bdo_cfg_t cfg);
    super.new(name, vif, cfg);
  endfunction

  // Reads and writes by turns, with the access phase starting in cycle 0 or 1
  virtual task body();
    logic [APB_DATA_W-1:0] data;
    logic [APB_DATA_W-1:0] written;
    bit                    slave_error;
    for (int round = 0; round < ROUNDS; round++) begin
      bit          write = round % 2 == 1;
      longint      first_access = longint'((round / 2) % 2);
      reg_addr_t   address = REG_RAM_WINDOW + reg_addr_t'(4 * $urandom_range(15));
      apb_access_e kind = write ? APB_RAM_WRITE : APB_RAM_READ;
      longint      start;
      longint      limit;
      longint      waited;
      env.wait_cycles($urandom_range(2 * FRAME_CYCLES, 100));
      env.reset($urandom_range(6, 1));
      env.far_end.start($urandom_range(WORD_BYTES - 1));
      env.wait_cycles(1 + first_access);

      // The setup phase is in this cycle
      start = env.cycle + 1 - env.accept_from;
      written = $urandom;
      env.apb.transfer(write, address, written, data, slave_error);
      limit = apb_complete_by(env.cfg, kind, start) - start;
      waited = longint'(env.apb.last_wait_cycles);
      if (slave_error) env.fail($sformatf("%s after reset returned PSLVERR", apb_access_name(kind)));
      if (waited < longint'(apb_wait_min(kind)) || waited > limit)
        env.fail($sformatf("%s from cycle %0d after reset waited %0d cycles, %0d to %0d allowed",
                           apb_access_name(kind), start, waited, apb_wait_min(kind),
                           limit));
      $display("%s from cycle %0d after reset waited %0d cycles (at most %0d)",
               apb_access_name(kind), start, waited, limit);

      if (write) begin
        env.apb.read(address, data);
        if (data != written)
          env.fail($sformatf("RAM-window word 0x%04h reads %08h after writing %08h", address, data,
                             written));
      end else if (data != '0)
        env.fail($sformatf("RAM-window word after the clear walk reads %08h", data));
    end
  endtask
endclass
