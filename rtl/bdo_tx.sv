// Transmit pipeline: overhead insertion, BIP-8, FEC area and scrambling.

module bdo_tx
  import bdo_pkg::*;
#(
    parameter bdo_cfg_t CFG = BDO_CFG_DEFAULT,
    parameter type client_tx_req_t = bdo_pkg::client_tx_req_t,
    parameter type client_tx_rsp_t = bdo_pkg::client_tx_rsp_t,
    parameter type line_tx_t = bdo_pkg::line_tx_t
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              run,  // released reset, for data paths
    input  logic                              line_tx_slot,
    output client_tx_req_t                    client_tx_req,
    input  client_tx_rsp_t                    client_tx_rsp,
    output line_tx_t                          line_tx,
    input  tx_cfg_t                           tx_cfg,
    input  trail_cfg_t     [  MAX_TRAILS-1:0] trail_cfg,
    input  chan_cfg_t                         chan_cfg,
    input  logic                              ram_ready,
    output ram_req_t                          ram_req,
    input  ram_rsp_t                          ram_rsp,
    input  bwd_info_t      [  MAX_TRAILS-1:0] bwd_info,
    output logic           [  MAX_TRAILS-1:0] bwd_take,
    input  gcc_pair_t      [GCC_CHANNELS-1:0] gcc_tx_head,
    output logic           [GCC_CHANNELS-1:0] gcc_tx_pop,
    output tx_events_t                        events,
    output logic           [             3:0] latency
);

  // TYPES AND CONSTANTS
  localparam int unsigned MAX_LATENCY = 15;
  localparam int unsigned PIPE_DEPTH = 3;  // D, from the response cycle to line_tx
  localparam int unsigned ROW_CHANNELS = 3;  // row 4: GCC1, GCC2, APS/PCC, PSI
  localparam int unsigned COL_RESERVED = 13;  // row 1, columns 13 and 14
  localparam int unsigned APS_BYTES = 4;
  localparam wir_t LAST_WORD = wir_t'(ROW_WORDS - 1);
  localparam wir_t TAIL_WORD = wir_t'(OPU_LAST_WORD);
  localparam row_t LAST_ROW = row_t'(ROWS - 1);

  typedef struct packed {
    row_t  row;
    wir_t  word;
    mfas_t mfas;
  } position_t;

  typedef enum logic [1:0] {
    SPAN_NONE = 2'd0,  // words 96 to 101, FEC area only
    SPAN_HEAD = 2'd1,  // word 0, OPU from lane 14
    SPAN_FULL = 2'd2,  // words 1 to 94
    SPAN_TAIL = 2'd3   // word 95, OPU up to lane 23
  } opu_span_e;

  typedef logic [ROWS-1:0][OH_COLS-1:0][7:0] oh_bytes_t;
  typedef logic [ROWS-1:0][OH_COLS-1:0] oh_enables_t;

  function automatic position_t next_position(input position_t position);
    position_t next;
    next = position;
    if (position.word == LAST_WORD) begin
      next.word = '0;
      next.row  = position.row + 1'b1;
      if (position.row == LAST_ROW) begin
        next.mfas = position.mfas + 1'b1;
      end
    end else begin
      next.word = position.word + 1'b1;
    end
    return next;
  endfunction

  function automatic opu_span_e word_span(input wir_t word);
    if (word == '0) return SPAN_HEAD;
    if (word < TAIL_WORD) return SPAN_FULL;
    if (word == TAIL_WORD) return SPAN_TAIL;
    return SPAN_NONE;
  endfunction

  function automatic logic lane_in_opu(input opu_span_e span, input int unsigned lane);
    case (span)
      SPAN_HEAD: return lane >= OPU_FIRST_LANE;
      SPAN_FULL: return 1'b1;
      SPAN_TAIL: return lane <= OPU_LAST_LANE;
      default:   return 1'b0;
    endcase
  endfunction

  function automatic logic lane_in_fec(input opu_span_e span, input int unsigned lane);
    return (span == SPAN_NONE) || ((span == SPAN_TAIL) && (lane > OPU_LAST_LANE));
  endfunction

  function automatic logic [7:0] lane_byte(input word_t word, input int unsigned lane);
    return word[WORD_BITS-1-8*lane-:8];
  endfunction

  // LAUNCH
  // The core reset is released on a clock edge by its synchronizer, so it can gate the slot
  // directly and no request leaves while the unit is held in reset.
  logic      launch;
  position_t issue_q;

  assign launch = line_tx_slot && run;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_q <= '0;
    end else if (launch) begin
      issue_q <= next_position(issue_q);
    end
  end

  always_comb begin
    client_tx_req       = '0;
    client_tx_req.valid = launch;
    client_tx_req.sof   = (issue_q.row == '0) && (issue_q.word == '0);
    client_tx_req.row   = issue_q.row;
    client_tx_req.word  = issue_q.word;
    client_tx_req.mfas  = issue_q.mfas;
  end

  // PIPELINE, D = 3
  // Slot in cycle t0, response in t0 + L, join register in t0 + L + 1, insertion register in
  // t0 + L + 2 and line_tx in t0 + L + 3. The BIP-8 fold and sum run beside the data path.

  // Only the valid bit of a token is delayed, and it is dropped once answered. Tokens stay in
  // order, so a second position counter at the join rebuilds the markers.
  //
  // A new latency is taken when no earlier word awaits its response, or with the request of
  // word 0 of row 1. The words then in flight keep their latency in a second token line. When
  // the latency shrinks, those still awaiting when the first word of the new latency is due
  // are dropped, because line_tx cannot carry them in order, and the join position jumps to
  // that first word, which is word 0 of row 1.
  typedef logic [MAX_LATENCY:0] ages_t;  // bit k: launched k cycles ago

  function automatic ages_t ages_up_to(input logic [3:0] limit);
    ages_t mask;
    for (int unsigned age = 0; age <= MAX_LATENCY; age++) begin
      mask[age] = age <= limit;
    end
    return mask;
  endfunction

  ages_t       in_flight_q;  // latency in use, answered and unlaunched ages clear
  ages_t       before_q;  // words requested before the last take, same form
  logic  [3:0] latency_q;
  logic  [3:0] before_latency_q;
  logic        resync_q;  // the next word of the latency in use joins as word 0 of row 1
  mfas_t       resync_mfas_q;

  logic        sof_request;
  logic        latency_idle;
  logic        take;
  logic        take_frame;
  logic  [3:0] latency_now;
  ages_t       now_ages;
  ages_t       before_ages;
  logic  [3:0] before_latency;
  logic        now_due;
  logic        before_due;
  logic        drop;
  logic        rsp_expected;
  logic        resync_now;
  mfas_t       resync_mfas;

  assign sof_request = client_tx_req.valid && client_tx_req.sof;
  assign latency_idle = (in_flight_q == '0) && (before_q == '0);
  assign take = (tx_cfg.client_latency != latency_q) && (latency_idle || sof_request);
  assign take_frame = take && !latency_idle;
  assign latency_now = take ? tx_cfg.client_latency : latency_q;

  always_comb begin
    now_ages       = take_frame ? ages_t'(launch) : (in_flight_q | ages_t'(launch));
    before_ages    = take_frame ? in_flight_q : before_q;
    before_latency = take_frame ? latency_q : before_latency_q;
  end

  assign now_due      = now_ages[latency_now];
  assign drop         = now_due && (before_ages != '0);
  assign before_due   = before_ages[before_latency] && !now_due;
  assign rsp_expected = now_due || before_due;
  assign resync_now   = take_frame || resync_q;
  assign resync_mfas  = take_frame ? issue_q.mfas : resync_mfas_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q      <= '0;
      before_q         <= '0;
      latency_q        <= '0;
      before_latency_q <= '0;
      resync_q         <= 1'b0;
      resync_mfas_q    <= '0;
    end else begin
      in_flight_q      <= (now_ages << 1) & ages_up_to(latency_now);
      before_q         <= drop ? '0 : (before_ages << 1) & ages_up_to(before_latency);
      latency_q        <= latency_now;
      before_latency_q <= before_latency;
      resync_q         <= resync_now && !now_due;
      resync_mfas_q    <= resync_mfas;
    end
  end

  assign latency = latency_q;

  // JOIN
  position_t  arrive_q;  // position of the next token to join
  position_t  arrive;
  logic       join_valid_q;
  position_t  join_position_q;
  word_t      join_data_q;
  tx_events_t events_q;

  always_comb begin
    arrive = arrive_q;
    if (now_due && resync_now) begin
      arrive = '{row: '0, word: '0, mfas: resync_mfas};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrive_q        <= '0;
      join_valid_q    <= 1'b0;
      join_position_q <= '0;
      events_q        <= '0;
    end else begin
      join_valid_q            <= rsp_expected;
      events_q.missing_rsp    <= rsp_expected && !client_tx_rsp.valid;
      events_q.unexpected_rsp <= !rsp_expected && client_tx_rsp.valid;
      events_q.latency_drop   <= drop;
      if (rsp_expected) begin
        arrive_q        <= next_position(arrive);
        join_position_q <= arrive;
      end
    end
  end

  // A missing response is sent as all-ones
  always_ff @(posedge clk) begin
    if (rsp_expected) begin
      join_data_q <= client_tx_rsp.valid ? client_tx_rsp.data : '1;
    end
  end

  assign events = events_q;

  // INSERTION CONTROL
  logic                       maint_active;
  logic [           7:0]      maint_pattern;
  logic                       join_word_zero;
  logic                       row_passing;
  logic [MAX_TRAILS-1:0]      level_insert;
  logic                       ftfl_insert;
  logic                       aps_insert;
  logic                       gcc1_insert;
  logic                       gcc2_insert;
  logic                       psi_insert;
  logic [MAX_TRAILS-1:0][7:0] staged_tti;
  logic [           7:0]      staged_psi;
  logic [           7:0]      staged_ftfl;
  logic [           1:0][7:0] bip_closed_q;  // 0: last frame closed, 1: the frame before

  assign maint_active   = tx_cfg.maint != MAINT_NONE;
  assign join_word_zero = join_position_q.word == '0;
  assign row_passing    = join_valid_q && join_word_zero;

  always_comb begin
    case (tx_cfg.maint)
      MAINT_AIS: maint_pattern = PATTERN_AIS;
      MAINT_LCK: maint_pattern = PATTERN_LCK;
      MAINT_OCI: maint_pattern = PATTERN_OCI;
      default:   maint_pattern = '0;
    endcase
  end

  // PM and PSI give way to a maintenance signal, TCM levels do not
  always_comb begin
    for (int unsigned trail = 0; trail < MAX_TRAILS; trail++) begin
      level_insert[trail] = trail_present(CFG, trail) && (trail_cfg[trail].mode == MODE_TERMINATE);
    end
    level_insert[TRAIL_PM] = level_insert[TRAIL_PM] && !maint_active;
  end

  assign ftfl_insert = CFG.ftfl && chan_cfg.ins_ftfl
                       && (tx_cfg.maint != MAINT_LCK) && (tx_cfg.maint != MAINT_OCI);
  assign aps_insert  = CFG.aps && chan_cfg.ins_aps
                       && (join_position_q.mfas[2:0] == chan_cfg.aps_level);
  assign gcc1_insert = CFG.gcc && chan_cfg.ins_gcc1;
  assign gcc2_insert = CFG.gcc && chan_cfg.ins_gcc2;
  assign psi_insert = level_insert[TRAIL_PM];

  function automatic logic [7:0] gcc_byte(input gcc_pair_t head, input int unsigned index,
                                          input logic [7:0] idle);
    return head.valid[index] ? head.data[index] : idle;
  endfunction

  // INSERTION TABLE
  // Every inserted byte sits at a fixed lane of word 0 of its row, so one table entry per
  // row and lane, selected by the row of the passing word, serves every level.
  oh_bytes_t   insert_byte;
  oh_enables_t insert_enable;

  always_comb begin
    insert_byte   = '0;
    insert_enable = '0;

    // FAS and MFAS
    for (int unsigned lane = 0; lane < FAS_BYTES; lane++) begin
      insert_enable[ROW_SM][lane] = 1'b1;
      insert_byte[ROW_SM][lane]   = (lane < FAS_BYTES / 2) ? FAS_OA1 : FAS_OA2;
    end
    insert_enable[ROW_SM][COL_MFAS-1]  = 1'b1;
    insert_byte[ROW_SM][COL_MFAS-1]    = join_position_q.mfas;

    // SM
    insert_enable[ROW_SM][COL_SM-1+:3] = '1;
    insert_byte[ROW_SM][COL_SM-1]      = staged_tti[TRAIL_SM];
    insert_byte[ROW_SM][COL_SM]        = bip_closed_q[0];
    if (level_insert[TRAIL_SM]) begin
      insert_byte[ROW_SM][COL_SM+1] = {
        bwd_info[TRAIL_SM].bei_biae, bwd_info[TRAIL_SM].bdi, tx_cfg.sm_iae, 2'b00
      };
    end else begin
      insert_byte[ROW_SM][COL_SM+1] = {5'b00000, tx_cfg.sm_iae, 2'b00};
    end

    // GCC0 and reserved bytes
    insert_enable[ROW_SM][COL_GCC0-1+:2] = '1;
    if (CFG.gcc) begin
      insert_byte[ROW_SM][COL_GCC0-1] = gcc_byte(gcc_tx_head[0], 0, chan_cfg.gcc_idle);
      insert_byte[ROW_SM][COL_GCC0]   = gcc_byte(gcc_tx_head[0], 1, chan_cfg.gcc_idle);
    end
    insert_enable[ROW_SM][COL_RESERVED-1+:2] = '1;

    // PM and TCM levels
    for (int unsigned trail = 1; trail < MAX_TRAILS; trail++) begin
      if (trail_present(CFG, trail)) begin
        insert_enable[trail_row(trail)][trail_col(trail)-1+:3] = {3{level_insert[trail]}};
        insert_byte[trail_row(trail)][trail_col(trail)-1] = staged_tti[trail];
        insert_byte[trail_row(trail)][trail_col(trail)] = bip_closed_q[1];
        insert_byte[trail_row(trail)][trail_col(trail)+1] = {
            bwd_info[trail].bei_biae, bwd_info[trail].bdi, trail_cfg[trail].tx_stat};
      end
    end

    // FTFL
    insert_enable[ROW_FTFL][COL_FTFL-1] = ftfl_insert;
    insert_byte[ROW_FTFL][COL_FTFL-1] = staged_ftfl;

    // GCC1 and GCC2
    insert_enable[ROW_CHANNELS][COL_GCC1-1+:2] = {2{gcc1_insert}};
    insert_enable[ROW_CHANNELS][COL_GCC2-1+:2] = {2{gcc2_insert}};
    if (CFG.gcc) begin
      insert_byte[ROW_CHANNELS][COL_GCC1-1] = gcc_byte(gcc_tx_head[1], 0, chan_cfg.gcc_idle);
      insert_byte[ROW_CHANNELS][COL_GCC1]   = gcc_byte(gcc_tx_head[1], 1, chan_cfg.gcc_idle);
      insert_byte[ROW_CHANNELS][COL_GCC2-1] = gcc_byte(gcc_tx_head[2], 0, chan_cfg.gcc_idle);
      insert_byte[ROW_CHANNELS][COL_GCC2]   = gcc_byte(gcc_tx_head[2], 1, chan_cfg.gcc_idle);
    end

    // APS/PCC
    insert_enable[ROW_CHANNELS][COL_APS-1+:APS_BYTES] = {APS_BYTES{aps_insert}};
    for (int unsigned index = 0; index < APS_BYTES; index++) begin
      insert_byte[ROW_CHANNELS][COL_APS-1+index] = chan_cfg.aps_value[31-8*index-:8];
    end

    // PSI
    insert_enable[ROW_CHANNELS][COL_PSI-1] = psi_insert;
    insert_byte[ROW_CHANNELS][COL_PSI-1]   = staged_psi;
  end

  // Takes and pops in the cycle the bytes are sampled
  always_comb begin
    bwd_take = '0;
    for (int unsigned trail = 0; trail < MAX_TRAILS; trail++) begin
      bwd_take[trail] = row_passing && level_insert[trail]
                        && (join_position_q.row == row_t'(trail_row(trail)));
    end
  end

  assign gcc_tx_pop[0] = CFG.gcc && row_passing && (join_position_q.row == row_t'(ROW_SM));
  assign gcc_tx_pop[1] = gcc1_insert && row_passing
                         && (join_position_q.row == row_t'(ROW_CHANNELS));
  assign gcc_tx_pop[2] = gcc2_insert && row_passing
                         && (join_position_q.row == row_t'(ROW_CHANNELS));

  // INSERTION
  opu_span_e       join_span;
  logic      [7:0] data_byte;
  word_t           insert_data;
  logic            oh_valid_q;
  logic            oh_sof_q;
  opu_span_e       oh_span_q;
  word_t           oh_data_q;

  assign join_span = word_span(join_position_q.word);

  always_comb begin
    insert_data = '0;
    data_byte   = '0;
    for (int unsigned lane = 0; lane < WORD_BYTES; lane++) begin
      data_byte = lane_byte(join_data_q, lane);

      // Maintenance signal
      if (maint_active) begin
        if (lane_in_opu(join_span, lane)) begin
          data_byte = maint_pattern;
        end else if (join_word_zero && (join_position_q.row != row_t'(ROW_SM))
                     && (lane < OPU_FIRST_LANE)) begin
          if (!((tx_cfg.maint == MAINT_AIS) && (join_position_q.row == row_t'(ROW_FTFL))
                && (lane == COL_FTFL - 1))) begin
            data_byte = maint_pattern;
          end
        end
      end

      // Overhead
      if (lane < OH_COLS) begin
        if (join_word_zero && insert_enable[join_position_q.row][lane]) begin
          data_byte = insert_byte[join_position_q.row][lane];
        end
      end

      // FEC area
      if (lane_in_fec(join_span, lane) && !tx_cfg.fec_pass) begin
        data_byte = '0;
      end

      insert_data[WORD_BITS-1-8*lane-:8] = data_byte;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oh_valid_q <= 1'b0;
      oh_sof_q   <= 1'b0;
      oh_span_q  <= SPAN_NONE;
    end else begin
      oh_valid_q <= join_valid_q;
      oh_sof_q   <= join_valid_q && join_word_zero && (join_position_q.row == '0);
      oh_span_q  <= join_span;
    end
  end

  always_ff @(posedge clk) begin
    if (join_valid_q) begin
      oh_data_q <= insert_data;
    end
  end

  // STAGING
  bdo_tx_stage #(
      .CFG      (CFG),
      .ram_req_t(ram_req_t),
      .ram_rsp_t(ram_rsp_t)
  ) u_stage (
      .clk       (clk),
      .rst_n     (rst_n),
      .row_passed(row_passing),
      .pass_row  (join_position_q.row),
      .pass_mfas (join_position_q.mfas),
      .ram_ready (ram_ready),
      .ram_req   (ram_req),
      .ram_rsp   (ram_rsp),
      .tti       (staged_tti),
      .psi       (staged_psi),
      .ftfl      (staged_ftfl)
  );

  // BIP-8
  // One sum serves every level. A frame closes when word 0 of the next frame reaches the sum,
  // not at its last OPU word, because a lower latency can drop that word and the frame must
  // still close over the words it sent. The close comes two cycles after word 0 is inserted,
  // so the SM byte takes the last closed frame and the later rows the frame before it.
  logic [7:0] bip_word;
  logic [7:0] bip_word_q;
  logic       bip_valid_q;
  logic       bip_sof_q;
  logic [7:0] bip_sum_q;

  always_comb begin
    bip_word = '0;
    for (int unsigned lane = 0; lane < WORD_BYTES; lane++) begin
      if (lane_in_opu(oh_span_q, lane)) begin
        bip_word = bip_word ^ lane_byte(oh_data_q, lane);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bip_valid_q <= 1'b0;
      bip_sof_q   <= 1'b0;
      bip_word_q  <= '0;
    end else begin
      bip_valid_q <= oh_valid_q;
      bip_sof_q   <= oh_sof_q;
      if (oh_valid_q) begin
        bip_word_q <= bip_word;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bip_sum_q    <= '0;
      bip_closed_q <= '0;
    end else if (bip_valid_q) begin
      if (bip_sof_q) begin
        bip_sum_q    <= bip_word_q;
        bip_closed_q <= {bip_closed_q[0], bip_sum_q};
      end else begin
        bip_sum_q <= bip_sum_q ^ bip_word_q;
      end
    end
  end

  // SCRAMBLER
  word_t keystream;
  word_t scramble_mask;
  logic  line_valid_q;
  logic  line_sof_q;
  word_t line_data_q;

  bdo_scrambler u_scrambler (
      .clk        (clk),
      .rst_n      (rst_n),
      .advance    (oh_valid_q),
      .frame_start(oh_valid_q && oh_sof_q),
      .keystream  (keystream)
  );

  assign scramble_mask = oh_sof_q ? {{(8 * FAS_BYTES) {1'b0}}, {(WORD_BITS - 8 * FAS_BYTES) {1'b1}}}
                                  : '1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid_q <= 1'b0;
      line_sof_q   <= 1'b0;
    end else begin
      line_valid_q <= oh_valid_q;
      line_sof_q   <= oh_valid_q && oh_sof_q;
    end
  end

  always_ff @(posedge clk) begin
    if (oh_valid_q) begin
      line_data_q <= oh_data_q ^ (keystream & scramble_mask);
    end
  end

  always_comb begin
    line_tx       = '0;
    line_tx.valid = line_valid_q;
    line_tx.data  = line_data_q;
    line_tx.sof   = line_sof_q;
  end

  // UNUSED INPUTS
  logic unused_inputs;

  always_comb begin
    unused_inputs = ram_rsp.rvalid;
    for (int unsigned trail = 0; trail < MAX_TRAILS; trail++) begin
      unused_inputs = unused_inputs ^ trail_cfg[trail].tim_action ^ (^trail_cfg[trail].tx_stat);
    end
    unused_inputs = unused_inputs ^ (^chan_cfg.expected_pt) ^ (^gcc_tx_head);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [MAX_LATENCY+PIPE_DEPTH-1:0]      check_launch_q;  // bit k: launched k + 1 cycles ago
  logic [            MAX_TRAILS-1:0]      check_taken_q;  // taken in the frame at insertion
  logic [          GCC_CHANNELS-1:0]      check_popped_q;
  logic [            MAX_TRAILS-1:0][7:0] check_third_q;
  logic                                   check_frame_start;

  assign check_frame_start = row_passing && (join_position_q.row == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_launch_q <= '0;
      check_taken_q  <= '0;
      check_popped_q <= '0;
      check_third_q  <= '0;
    end else begin
      check_launch_q <= {check_launch_q[MAX_LATENCY+PIPE_DEPTH-2:0], launch};
      check_taken_q  <= (check_frame_start ? '0 : check_taken_q) | bwd_take;
      check_popped_q <= (check_frame_start ? '0 : check_popped_q) | gcc_tx_pop;
      for (int unsigned trail = 0; trail < MAX_TRAILS; trail++) begin
        check_third_q[trail] <= insert_byte[trail_row(trail)][trail_col(trail)+1];
      end
    end
  end

  // Fixed latency L + D under any slot pattern, once the latency has settled
  logic [4:0] check_settled_q;  // cycles since the latency in use changed, saturating
  logic [3:0] check_latency_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_settled_q <= '0;
      check_latency_q <= '0;
    end else begin
      check_latency_q <= latency_q;
      if (latency_q != check_latency_q) begin
        check_settled_q <= '0;
      end else if (check_settled_q != '1) begin
        check_settled_q <= check_settled_q + 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    (latency_q == check_latency_q) && (int'(check_settled_q) > MAX_LATENCY + PIPE_DEPTH)
    |-> line_tx.valid == check_launch_q[int'(latency_q)+PIPE_DEPTH-1]);

  assert property (@(posedge clk) disable iff (!rst_n) line_tx.sof |-> line_tx.valid);

  // Latency take point: a new value never waits past a request of word 0 of row 1, words in
  // flight have one earlier latency, and only a smaller latency drops words
  logic [3:0] check_last_latency_q;
  logic       check_take_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_last_latency_q <= '0;
      check_take_q         <= 1'b0;
    end else begin
      check_last_latency_q <= latency_q;
      check_take_q         <= take;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    sof_request && (tx_cfg.client_latency != latency_q) |-> take);

  assert property (@(posedge clk) disable iff (!rst_n)
    latency_q != check_last_latency_q |-> check_take_q);

  assert property (@(posedge clk) disable iff (!rst_n) take_frame |-> before_q == '0);

  assert property (@(posedge clk) disable iff (!rst_n) drop |-> latency_now < before_latency);

  assert property (@(posedge clk) disable iff (!rst_n) now_due && resync_now |-> sof_request
    || resync_q);

  assert property (@(posedge clk) disable iff (!rst_n)
    !(events.missing_rsp && events.unexpected_rsp));

  // One take per inserted level byte, carrying the byte sent
  logic [MAX_TRAILS-1:0] check_take_due;
  logic [MAX_TRAILS-1:0] check_third_sent;

  always_comb begin
    for (int unsigned trail = 0; trail < MAX_TRAILS; trail++) begin
      check_take_due[trail] = row_passing && (int'(join_position_q.row) == trail_row(trail)) &&
          trail_present(CFG, trail) && (trail_cfg[trail].mode == MODE_TERMINATE) &&
          ((trail != int'(TRAIL_PM)) || !maint_active);
      check_third_sent[trail] = lane_byte(oh_data_q, trail_col(trail) + 1) == check_third_q[trail];
    end
  end

  for (genvar trail = 0; trail < MAX_TRAILS; trail++) begin : g_check_take
    assert property (@(posedge clk) disable iff (!rst_n)
      bwd_take[trail] |-> !(check_taken_q[trail] && !check_frame_start));

    assert property (@(posedge clk) disable iff (!rst_n)
      bwd_take[trail] |=> oh_valid_q && check_third_sent[trail]);

    assert property (@(posedge clk) disable iff (!rst_n) check_take_due[trail] == bwd_take[trail]);
  end

  for (genvar channel = 0; channel < GCC_CHANNELS; channel++) begin : g_check_pop
    if (CFG.gcc) begin : g_present
      assert property (@(posedge clk) disable iff (!rst_n)
        gcc_tx_pop[channel] |-> !(check_popped_q[channel] && !check_frame_start));
    end else begin : g_absent
      assert property (@(posedge clk) disable iff (!rst_n) !gcc_tx_pop[channel]);
    end
  end

  // Every BIP-8 byte sent is the BIP-8 of frame N-2 over the words that reached insertion,
  // closed at the next word 0 of row 1, so a frame short of dropped words counts what it sent
  logic [           7:0]      check_bip_word;
  logic [           7:0]      check_bip_sum_q;
  logic [           1:0][7:0] check_bip_closed_q;  // 0: last frame closed, 1: the frame before
  logic [           7:0]      check_bip_expected;
  logic [MAX_TRAILS-1:0]      check_bip_due_q;  // the word now after insertion carries the byte
  logic [MAX_TRAILS-1:0]      check_bip_sent;

  always_comb begin
    check_bip_word = '0;
    for (int unsigned lane = 0; lane < WORD_BYTES; lane++) begin
      if (lane_in_opu(oh_span_q, lane)) begin
        check_bip_word = check_bip_word ^ lane_byte(oh_data_q, lane);
      end
    end
  end

  assign check_bip_expected = oh_sof_q ? check_bip_closed_q[0] : check_bip_closed_q[1];

  always_comb begin
    for (int unsigned trail = 0; trail < MAX_TRAILS; trail++) begin
      check_bip_sent[trail] = lane_byte(oh_data_q, trail_col(trail)) == check_bip_expected;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_bip_sum_q    <= '0;
      check_bip_closed_q <= '0;
      check_bip_due_q    <= '0;
    end else begin
      if (oh_valid_q && oh_sof_q) begin
        check_bip_sum_q    <= check_bip_word;
        check_bip_closed_q <= {check_bip_closed_q[0], check_bip_sum_q};
      end else if (oh_valid_q) begin
        check_bip_sum_q <= check_bip_sum_q ^ check_bip_word;
      end
      for (int unsigned trail = 0; trail < MAX_TRAILS; trail++) begin
        check_bip_due_q[trail] <= row_passing && (int'(join_position_q.row) == trail_row(trail)) &&
            insert_enable[trail_row(trail)][trail_col(trail)];
      end
    end
  end

  for (genvar trail = 0; trail < MAX_TRAILS; trail++) begin : g_check_bip
    assert property (@(posedge clk) disable iff (!rst_n)
      check_bip_due_q[trail] |-> oh_valid_q && check_bip_sent[trail]);
  end
`endif

endmodule
