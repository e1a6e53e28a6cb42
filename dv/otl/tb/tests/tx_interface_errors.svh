// Missing and unexpected otu_tx words and misplaced sof. A sof that cuts a
// block row short gives the next row's slots all-zero lane words, and one on a
// row boundary leaves the row before it to be sent.
class tx_interface_errors extends tx_striping;
  function new(input string name, input virtual bdo_otl_tb_if vif, input bdo_otl_cfg_t cfg);
    super.new(name, vif, cfg);
  endfunction

  virtual task body();
    logic [31:0] sticky;
    int          expected_bit;
    longint      events;
    env.apply_ctrl();
    start_slots();
    wait_tx_frames(2);
    env.apb.write(OTL_REG_BLOCK_STICKY, 32'hFFFF_FFFF);
    check_no_tx_events();

    case (name)
      "tx_missing_word": begin
        env.tx_missing = 5;
        expected_bit = OTL_BLOCK_TX_MISSING;
      end
      "tx_unexpected_word": begin
        env.tx_unexpected = 5;
        expected_bit = OTL_BLOCK_TX_UNEXPECTED;
      end
      "tx_sof_late": begin
        env.tx_sof_shift = -3;
        expected_bit = OTL_BLOCK_TX_SOF_ERROR;
      end
      "tx_sof_row_early": begin
        env.tx_sof_shift = int'(ROW_OTU_WORDS);
        expected_bit = OTL_BLOCK_TX_SOF_ERROR;
      end
      "tx_sof_row_late": begin
        env.tx_sof_shift = -int'(ROW_OTU_WORDS);
        expected_bit = OTL_BLOCK_TX_SOF_ERROR;
      end
      default: begin
        env.tx_sof_shift = 5;
        expected_bit = OTL_BLOCK_TX_SOF_ERROR;
      end
    endcase
    wait_tx_frames(int'(env.tx_model.frame) + 3);

    env.apb.read(OTL_REG_BLOCK_STICKY, sticky);
    if (sticky[OTL_BLOCK_TX_SOF_ERROR:OTL_BLOCK_TX_MISSING] != 3'(1 << (expected_bit - 8)))
      env.fail($sformatf("BLOCK_STICKY %08h, expected transmit bit %0d alone", sticky,
                         expected_bit));
    events = (expected_bit == OTL_BLOCK_TX_MISSING) ? env.missing_sent :
        (expected_bit == OTL_BLOCK_TX_UNEXPECTED) ? env.unexpected_sent : env.sof_shifts_sent;
    if (events == 0) env.fail("no interface error was sent");
    if (env.event_pulses[expected_bit-8] != events)
      env.fail($sformatf("%0d transmit event pulses for %0d errors sent",
                         env.event_pulses[expected_bit-8], events));
    $display("%0d interface errors sent, sof errors in the model %0d, %0d slots after a cut row",
             events, env.tx_model.sof_errors, env.tx_model.cut_row_slots);
    if (expected_bit == OTL_BLOCK_TX_SOF_ERROR) begin
      int cut_rows = (name == "tx_sof_early" || name == "tx_sof_late") ? 1 : 0;
      expect_that(env.tx_model.sof_errors == 1, "one misplaced sof in the model");
      expect_that(env.tx_model.cut_row_slots == cut_rows * int'(ROW_OTU_WORDS), $sformatf(
                  "%0d slots after a cut row in the model, expected %0d",
                  env.tx_model.cut_row_slots, cut_rows * int'(ROW_OTU_WORDS)));
    end
    min_tx_words = 4 * FRAME_WORDS;
  endtask
endclass
