// Split link of one half: the records that cross to the partner chip and the link state
//
// Every record gets its own SEC-DED code and goes out in the beat of its kind, and the
// partner's beats are decoded one phase after they land. The link is up or down: half 0
// decides a link up from both alive words and announces it two slots ahead, and any cause
// found in the beats of a slot takes the link down at the end of that slot. Records of a
// slot are handed on only while the link is up and the slot showed no cause.

`include "rdg_assert.svh"

module rdg_split_link
  import rdg_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic            [SLOT_CYCLES-1:0]        phase_i,
    input  logic                                     aligned_i,
    input  logic                                     half_i,
    input  logic            [GROUP_W-1:0]            group_i,
    input  logic                                     init_done_i,
    input  logic                                     busy_i,
    input  logic                                     overdue_i,
    input  logic            [NUM_PORTS-1:0]          port_en_i,
    input  logic            [NUM_INPUTS-1:0][COUNT_W-1:0] mc_area_i,

    input  mc_link_t        [OWNED_ROWS-1:0]         mc_link_i,
    input  drop_t           [OWNED_ROWS-1:0]         drop_i,
    input  reinit_t         [OWNED_ROWS-1:0]         reinit_i,
    input  copy_t           [NUM_OUTPUTS-1:0]        copy_i,
    input  joint_request_t                           request_i,
    input  joint_decision_t                          decision_i,

    output follower_t       [OWNED_ROWS-1:0]         follower_o,
    output copy_t           [NUM_OUTPUTS-1:0]        partner_copy_o,
    output drop_t           [OWNED_ROWS-1:0]         partner_drop_o,
    output reinit_t         [OWNED_ROWS-1:0]         partner_reinit_o,
    output joint_request_t                           partner_request_o,
    output joint_decision_t                          decision_o,

    output logic                                     link_up_o,
    output logic                                     up_pending_o,
    output logic                                     link_down_o,
    output logic                                     partner_alive_o,
    output logic                                     checks_equal_o,
    output link_cause_e                              cause_o,
    output logic            [SPLIT_CHECK_W-1:0]      check_o,
    output logic            [SPLIT_CHECK_W-1:0]      partner_check_o,
    output logic            [SPLIT_SINGLE_W-1:0]     single_count_o,

    output split_link_t                              link_o,
    input  split_link_t                              link_i
);

  localparam int unsigned Half = SPLIT_HALF_ROWS;

  logic boundary;
  assign boundary = phase_i[SLOT_CYCLES-1];

  // Check of the settings
  logic [SPLIT_CHECK_W-1:0] check;

  rdg_split_check u_check (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .phase_i  (phase_i),
      .port_en_i(port_en_i),
      .mc_area_i(mc_area_i),
      .check_o  (check)
  );

  // Link state
  logic       up_q;
  logic       hold_q;
  logic [1:0] hold_left_q;
  logic       hold_busy_q;
  logic       up_next;
  logic       down_q;
  logic       take_q;
  link_cause_e cause_q;

  // Partner's alive word of the slot, kept from phase 6
  alive_t palive_q;
  logic   palive_good_q;
  logic   own_busy_q;

  // Encoders
  logic [Half-1:0][SPLIT_MC_CODE_W-1:0]        mc_low_code;
  logic [Half-1:0][SPLIT_MC_CODE_W-1:0]        mc_high_code;
  logic [Half-1:0][SPLIT_DROP_CODE_W-1:0]      drop_code;
  logic [OWNED_ROWS-1:0][SPLIT_REINIT_CODE_W-1:0] reinit_code;
  logic [NUM_OUTPUTS-1:0][SPLIT_COPY_CODE_W-1:0]  copy_code;
  logic [SPLIT_DECISION_CODE_W-1:0]            decision_code;
  logic [SPLIT_REQUEST_CODE_W-1:0]             request_code;
  logic [SPLIT_ALIVE_CODE_W-1:0]               alive_code;

  mc_link_t        [OWNED_ROWS-1:0] tx_mc;
  drop_t           [OWNED_ROWS-1:0] tx_drop_q;
  reinit_t         [OWNED_ROWS-1:0] tx_reinit_q;
  copy_t           [NUM_OUTPUTS-1:0] tx_copy;
  joint_request_t                   tx_request_q;
  joint_decision_t                  tx_decision_q;
  joint_decision_t                  tx_decision;
  alive_t                           tx_alive;
  joint_request_t                   tx_request;
  logic            [Half-1:0][SPLIT_MC_CODE_W-1:0]   mc_high_q;
  logic                             drop_high_phase;

  // Link output registers
  logic [Half-1:0][SPLIT_MC_CODE_W-1:0]           link_mc_q;
  logic [Half-1:0][SPLIT_DROP_CODE_W-1:0]         link_drop_q;
  logic [OWNED_ROWS-1:0][SPLIT_REINIT_CODE_W-1:0] link_reinit_q;
  logic [SPLIT_DRAIN_CODE_W-1:0]                  link_drain_q;
  logic [SPLIT_ALIVE_CODE_W-1:0]                  link_alive_q;

  assign drop_high_phase = phase_i[2];

  for (genvar r = 0; r < OWNED_ROWS; r++) begin : g_tx_rows
    assign tx_mc[r] = up_next ? mc_link_i[r] : '0;

    rdg_secded_enc #(
        .DATA_WIDTH(REINIT_RECORD_W)
    ) u_reinit_enc (
        .data_i(tx_reinit_q[r]),
        .code_o(reinit_code[r])
    );
  end

  for (genvar r = 0; r < Half; r++) begin : g_tx_half_rows
    rdg_secded_enc #(
        .DATA_WIDTH(MC_LINK_W)
    ) u_mc_low_enc (
        .data_i(tx_mc[r]),
        .code_o(mc_low_code[r])
    );

    rdg_secded_enc #(
        .DATA_WIDTH(MC_LINK_W)
    ) u_mc_high_enc (
        .data_i(tx_mc[Half+r]),
        .code_o(mc_high_code[r])
    );

    // The lower and the upper drop records share one encoder, one phase each
    rdg_secded_enc #(
        .DATA_WIDTH(DROP_RECORD_W)
    ) u_drop_enc (
        .data_i(drop_high_phase ? tx_drop_q[Half+r] : tx_drop_q[r]),
        .code_o(drop_code[r])
    );
  end

  for (genvar o = 0; o < NUM_OUTPUTS; o++) begin : g_tx_copy
    assign tx_copy[o] = (phase_i[BEAT_COPY-1] && up_q) ? copy_i[o] : '0;

    rdg_secded_enc #(
        .DATA_WIDTH(COPY_RECORD_W)
    ) u_copy_enc (
        .data_i(tx_copy[o]),
        .code_o(copy_code[o])
    );
  end

  // Half 0 sends a joint decision while up, or its own link-up decision while down
  always_comb begin
    tx_decision = '0;
    if (!half_i) begin
      if (hold_q) begin
        tx_decision.kind = JOINT_LINK_UP;
        tx_decision.countdown = hold_left_q;
      end else if (up_q) begin
        tx_decision = tx_decision_q;
      end
    end
  end

  always_comb begin
    tx_alive           = '0;
    tx_alive.aligned   = aligned_i;
    tx_alive.init_done = init_done_i;
    tx_alive.up        = up_q || hold_q;
    tx_alive.busy      = busy_i;
    tx_alive.half      = half_i;
    tx_alive.group     = group_i;
    tx_alive.check     = check;
  end

  rdg_secded_enc #(
      .DATA_WIDTH(DECISION_W)
  ) u_decision_enc (
      .data_i(tx_decision),
      .code_o(decision_code)
  );

  assign tx_request = (half_i && up_q) ? tx_request_q : '0;

  rdg_secded_enc #(
      .DATA_WIDTH(REQUEST_W)
  ) u_request_enc (
      .data_i(tx_request),
      .code_o(request_code)
  );

  rdg_secded_enc #(
      .DATA_WIDTH(ALIVE_W)
  ) u_alive_enc (
      .data_i(tx_alive),
      .code_o(alive_code)
  );

  // Transmit registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_mc_q     <= '0;
      link_drop_q   <= '0;
      link_reinit_q <= '0;
      link_drain_q  <= '0;
      link_alive_q  <= '0;
      mc_high_q     <= '0;
      tx_drop_q     <= '0;
      tx_reinit_q   <= '0;
      tx_request_q  <= '0;
      tx_decision_q <= '0;
    end else begin
      if (phase_i[7]) begin
        link_mc_q <= mc_low_code;
        mc_high_q <= mc_high_code;
      end else if (phase_i[0]) begin
        link_mc_q <= mc_high_q;
      end else if (phase_i[1]) begin
        link_mc_q <= '0;
      end

      if (phase_i[0]) begin
        tx_drop_q   <= up_q ? drop_i : '0;
        tx_reinit_q <= up_q ? reinit_i : '0;
      end

      if (phase_i[1] || phase_i[2]) link_drop_q <= drop_code;
      else if (phase_i[3]) link_drop_q <= '0;

      if (phase_i[1]) tx_request_q <= request_i;

      // A decision is sent in the slot after the drain hands it over and once more
      if (phase_i[7]) begin
        if (decision_i.kind != JOINT_NONE) begin
          tx_decision_q <= decision_i;
          tx_decision_q.countdown <= 2'd2;
        end else if (tx_decision_q.countdown == 2'd2) begin
          tx_decision_q.countdown <= 2'd1;
        end else begin
          tx_decision_q <= '0;
        end
      end

      if (phase_i[3]) begin
        link_reinit_q <= reinit_code;
        link_drain_q  <= half_i ? SPLIT_DRAIN_CODE_W'(request_code) : decision_code;
        link_alive_q  <= alive_code;
      end else if (phase_i[4]) begin
        link_reinit_q <= '0;
        link_drain_q  <= '0;
        link_alive_q  <= '0;
      end
    end
  end

  // The copy records reach the link output from the queue manager's register through the
  // encoder alone, because they are valid only from phase 5 and their beat is phase 6.
  assign link_o.mc     = link_mc_q;
  assign link_o.drop   = link_drop_q;
  assign link_o.reinit = link_reinit_q;
  assign link_o.drain  = link_drain_q;
  assign link_o.alive  = link_alive_q;
  assign link_o.copy   = copy_code;

  // Decoders
  // The syndromes are not used, only the flags.
  // verilator lint_off PINCONNECTEMPTY
  follower_t [Half-1:0] rx_mc;
  logic [Half-1:0] mc_single;
  logic [Half-1:0] mc_double;
  drop_t [Half-1:0] rx_drop;
  logic [Half-1:0] drop_single;
  logic [Half-1:0] drop_double;
  reinit_t [OWNED_ROWS-1:0] rx_reinit;
  logic [OWNED_ROWS-1:0] reinit_single;
  logic [OWNED_ROWS-1:0] reinit_double;
  copy_t [NUM_OUTPUTS-1:0] rx_copy;
  logic [NUM_OUTPUTS-1:0] copy_single;
  logic [NUM_OUTPUTS-1:0] copy_double;
  joint_decision_t rx_decision;
  logic decision_single;
  logic decision_double;
  joint_request_t rx_request;
  logic request_single;
  logic request_double;
  alive_t rx_alive;
  logic alive_single;
  logic alive_double;

  logic mc_high_phase;
  logic [Half-1:0][SPLIT_DROP_CODE_W-1:0] rx_drop_code;

  assign mc_high_phase = phase_i[BEAT_MC_HIGH+1];

  for (genvar r = 0; r < Half; r++) begin : g_rx_half_rows
    // The mc field holds the lower rows in phase 2 and the upper rows in phase 3
    rdg_secded_dec #(
        .DATA_WIDTH(MC_LINK_W)
    ) u_mc_dec (
        .code_i        (link_i.mc[r]),
        .data_o        (rx_mc[r]),
        .single_error_o(mc_single[r]),
        .double_error_o(mc_double[r]),
        .syndrome_o    ()
    );

    assign rx_drop_code[r] = link_i.drop[r];

    rdg_secded_dec #(
        .DATA_WIDTH(DROP_RECORD_W)
    ) u_drop_dec (
        .code_i        (rx_drop_code[r]),
        .data_o        (rx_drop[r]),
        .single_error_o(drop_single[r]),
        .double_error_o(drop_double[r]),
        .syndrome_o    ()
    );
  end

  for (genvar r = 0; r < OWNED_ROWS; r++) begin : g_rx_rows
    rdg_secded_dec #(
        .DATA_WIDTH(REINIT_RECORD_W)
    ) u_reinit_dec (
        .code_i        (link_i.reinit[r]),
        .data_o        (rx_reinit[r]),
        .single_error_o(reinit_single[r]),
        .double_error_o(reinit_double[r]),
        .syndrome_o    ()
    );
  end

  for (genvar o = 0; o < NUM_OUTPUTS; o++) begin : g_rx_copy
    rdg_secded_dec #(
        .DATA_WIDTH(COPY_RECORD_W)
    ) u_copy_dec (
        .code_i        (link_i.copy[o]),
        .data_o        (rx_copy[o]),
        .single_error_o(copy_single[o]),
        .double_error_o(copy_double[o]),
        .syndrome_o    ()
    );
  end

  rdg_secded_dec #(
      .DATA_WIDTH(DECISION_W)
  ) u_decision_dec (
      .code_i        (link_i.drain),
      .data_o        (rx_decision),
      .single_error_o(decision_single),
      .double_error_o(decision_double),
      .syndrome_o    ()
  );

  rdg_secded_dec #(
      .DATA_WIDTH(REQUEST_W)
  ) u_request_dec (
      .code_i        (link_i.drain[SPLIT_REQUEST_CODE_W-1:0]),
      .data_o        (rx_request),
      .single_error_o(request_single),
      .double_error_o(request_double),
      .syndrome_o    ()
  );

  rdg_secded_dec #(
      .DATA_WIDTH(ALIVE_W)
  ) u_alive_dec (
      .code_i        (link_i.alive),
      .data_o        (rx_alive),
      .single_error_o(alive_single),
      .double_error_o(alive_double),
      .syndrome_o    ()
  );

  // verilator lint_on PINCONNECTEMPTY

  // Half 0 reads the partner's drain word as a request and half 1 as a decision
  logic drain_single;
  logic drain_double;
  assign drain_single = half_i ? decision_single : request_single;
  assign drain_double = half_i ? decision_double : request_double;

  // Causes of the slot, complete in phase 6
  logic        record_double_q;
  logic        copy_double_q;
  logic        overdue_q;
  logic        record_double_now;
  link_cause_e cause_now;
  logic        take_now;

  assign record_double_now = record_double_q || copy_double_q || (|reinit_double) || drain_double;

  always_comb begin
    cause_now = LINK_CAUSE_NONE;
    if (alive_double || !rx_alive.aligned || !rx_alive.init_done) cause_now = LINK_CAUSE_ALIVE;
    else if (!rx_alive.up) cause_now = LINK_CAUSE_PARTNER;
    else if (rx_alive.check != check) cause_now = LINK_CAUSE_CHECK;
    else if (record_double_now) cause_now = LINK_CAUSE_RECORD;
    else if (rx_alive.group != group_i || rx_alive.half == half_i) cause_now = LINK_CAUSE_STRAP;
    else if (overdue_q) cause_now = LINK_CAUSE_DECISION;
  end

  assign take_now = up_q && cause_now == LINK_CAUSE_NONE;

  // The request word goes to half 0's sequencer in phase 6, straight from the link input
  // register through the decoder, so that the decision can be registered at its end.
  always_comb begin
    partner_request_o = '0;
    if (phase_i[BEAT_STATE+1] && !half_i && take_now) partner_request_o = rx_request;
  end

  // Link-up decision of half 0, from the alive words of the slot before
  logic decide_up;
  assign decide_up = !half_i && !up_q && !hold_q && palive_good_q && !palive_q.up &&
      palive_q.aligned && palive_q.init_done && palive_q.half != half_i &&
      palive_q.group == group_i && palive_q.check == check && aligned_i && init_done_i &&
      !own_busy_q && !palive_q.busy;

  // The link comes up in the announced slot when the partner said up in the slot before
  logic come_up;
  assign come_up = hold_q && hold_left_q == 2'd1 && !hold_busy_q && palive_good_q &&
      palive_q.up && palive_q.aligned && palive_q.init_done && palive_q.check == check;

  assign up_next = up_q ? !down_q : come_up;

  // Received records
  follower_t [OWNED_ROWS-1:0] follower_q;
  drop_t     [OWNED_ROWS-1:0] rx_drop_q;
  reinit_t   [OWNED_ROWS-1:0] rx_reinit_q;
  copy_t     [NUM_OUTPUTS-1:0] out_copy_q;
  drop_t     [OWNED_ROWS-1:0] out_drop_q;
  reinit_t   [OWNED_ROWS-1:0] out_reinit_q;
  joint_decision_t rx_decision_q;
  logic [1:0]      rx_decision_left_q;
  joint_decision_t decision_q;
  logic [SPLIT_SINGLE_W-1:0] single_acc_q;
  logic [SPLIT_SINGLE_W-1:0] single_count_q;
  logic [SPLIT_SINGLE_W-1:0] single_now;
  logic partner_alive_q;
  logic checks_equal_q;
  logic [SPLIT_CHECK_W-1:0] partner_check_q;

  always_comb begin
    single_now = '0;
    if (phase_i[BEAT_MC_LOW+1] || phase_i[BEAT_MC_HIGH+1]) begin
      for (int r = 0; r < Half; r++) single_now += SPLIT_SINGLE_W'(mc_single[r]);
    end
    if (phase_i[BEAT_DROP_LOW+1] || phase_i[BEAT_DROP_HIGH+1]) begin
      for (int r = 0; r < Half; r++) single_now += SPLIT_SINGLE_W'(drop_single[r]);
    end
    if (phase_i[BEAT_STATE+1]) begin
      for (int r = 0; r < OWNED_ROWS; r++) single_now += SPLIT_SINGLE_W'(reinit_single[r]);
      single_now += SPLIT_SINGLE_W'(drain_single) + SPLIT_SINGLE_W'(alive_single);
    end
    if (phase_i[BEAT_COPY+1]) begin
      for (int o = 0; o < NUM_OUTPUTS; o++) single_now += SPLIT_SINGLE_W'(copy_single[o]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      follower_q         <= '0;
      rx_drop_q          <= '0;
      rx_reinit_q        <= '0;
      out_copy_q         <= '0;
      out_drop_q         <= '0;
      out_reinit_q       <= '0;
      record_double_q    <= 1'b0;
      copy_double_q      <= 1'b0;
      overdue_q          <= 1'b0;
      palive_q           <= '0;
      palive_good_q      <= 1'b0;
      own_busy_q         <= 1'b0;
      partner_alive_q    <= 1'b0;
      checks_equal_q     <= 1'b0;
      partner_check_q    <= '0;
      take_q             <= 1'b0;
      down_q             <= 1'b0;
      cause_q            <= LINK_CAUSE_NONE;
      up_q               <= 1'b0;
      hold_q             <= 1'b0;
      hold_left_q        <= '0;
      hold_busy_q        <= 1'b0;
      rx_decision_q      <= '0;
      rx_decision_left_q <= '0;
      decision_q         <= '0;
      single_acc_q       <= '0;
      single_count_q     <= '0;
    end else begin
      // Multicast beats
      if (phase_i[BEAT_MC_LOW+1] || phase_i[BEAT_MC_HIGH+1]) begin
        for (int r = 0; r < Half; r++) begin
          follower_q[(mc_high_phase ? Half : 0)+r] <=
              (up_q && !mc_double[r]) ? rx_mc[r] : '0;
        end
        if (|mc_double) record_double_q <= 1'b1;
      end

      // Drop beats
      if (phase_i[BEAT_DROP_LOW+1] || phase_i[BEAT_DROP_HIGH+1]) begin
        for (int r = 0; r < Half; r++) begin
          rx_drop_q[(phase_i[BEAT_DROP_HIGH+1] ? Half : 0)+r] <= drop_double[r] ? '0 : rx_drop[r];
        end
        if (|drop_double) record_double_q <= 1'b1;
      end

      // Reinit, drain and alive beat: the causes of the slot
      if (phase_i[BEAT_STATE+1]) begin
        for (int r = 0; r < OWNED_ROWS; r++) begin
          rx_reinit_q[r] <= reinit_double[r] ? '0 : rx_reinit[r];
        end
        follower_q    <= '0;
        palive_q      <= rx_alive;
        palive_good_q <= !alive_double;
        partner_alive_q <= !alive_double && rx_alive.aligned && rx_alive.init_done;
        if (!alive_double) begin
          checks_equal_q  <= rx_alive.check == check;
          partner_check_q <= rx_alive.check;
        end
        take_q <= take_now;
        down_q <= up_q && !take_now;
        if (up_q && !take_now) cause_q <= cause_now;

        // Half 1 keeps the first good copy of a decision, whatever happens to the link later
        if (half_i && !drain_double && !alive_double) begin
          if (rx_decision.kind == JOINT_LINK_UP) begin
            if (!up_q && !hold_q && rx_decision.countdown != 2'd0) begin
              hold_q      <= 1'b1;
              hold_left_q <= rx_decision.countdown;
              hold_busy_q <= 1'b0;
            end
          end else if (rx_decision.kind != JOINT_NONE && take_now &&
                       rx_decision_q.kind == JOINT_NONE && rx_decision.countdown != 2'd0) begin
            rx_decision_q      <= rx_decision;
            rx_decision_left_q <= rx_decision.countdown;
          end
        end
      end

      // Copy beat and slot boundary
      if (phase_i[BEAT_COPY+1]) begin
        for (int o = 0; o < NUM_OUTPUTS; o++) begin
          out_copy_q[o] <= (take_q && !copy_double[o]) ? rx_copy[o] : '0;
        end
        copy_double_q   <= up_next && (|copy_double);
        out_drop_q      <= take_q ? rx_drop_q : '0;
        out_reinit_q    <= take_q ? rx_reinit_q : '0;
        record_double_q <= 1'b0;
        down_q          <= 1'b0;
        take_q          <= 1'b0;
        up_q            <= up_next;

        if (decide_up) begin
          hold_q      <= 1'b1;
          hold_left_q <= 2'd2;
          hold_busy_q <= 1'b0;
        end else if (hold_q) begin
          hold_left_q <= hold_left_q - 2'd1;
          if (hold_left_q == 2'd1) hold_q <= 1'b0;
        end

        // Decisions that take effect in the next slot
        decision_q <= '0;
        if (!half_i) begin
          if (tx_decision_q.countdown == 2'd1) begin
            decision_q <= tx_decision_q;
            decision_q.countdown <= 2'd0;
          end
        end else if (rx_decision_q.kind != JOINT_NONE) begin
          rx_decision_left_q <= rx_decision_left_q - 2'd1;
          if (rx_decision_left_q == 2'd1) begin
            decision_q <= rx_decision_q;
            decision_q.countdown <= 2'd0;
            rx_decision_q <= '0;
          end
        end

        single_count_q <= single_acc_q + single_now;
        single_acc_q   <= '0;
      end else begin
        single_acc_q <= single_acc_q + single_now;
      end

      if (phase_i[0]) begin
        out_copy_q   <= '0;
        out_drop_q   <= '0;
        out_reinit_q <= '0;
        decision_q   <= '0;
        overdue_q    <= overdue_i;
      end

      if (phase_i[3]) begin
        own_busy_q <= busy_i;
        if (hold_q && busy_i) hold_busy_q <= 1'b1;
      end
    end
  end

  assign follower_o       = follower_q;
  assign partner_copy_o   = out_copy_q;
  assign partner_drop_o   = out_drop_q;
  assign partner_reinit_o = out_reinit_q;
  assign decision_o       = decision_q;
  assign link_up_o        = up_q;
  assign up_pending_o     = hold_q;
  assign link_down_o      = down_q;
  assign partner_alive_o  = partner_alive_q;
  assign checks_equal_o   = checks_equal_q;
  assign cause_o          = cause_q;
  assign check_o          = check;
  assign partner_check_o  = partner_check_q;
  assign single_count_o   = single_count_q;

  // Invariants
  logic any_follower;
  logic any_partner_record;

  always_comb begin
    any_follower = 1'b0;
    for (int r = 0; r < OWNED_ROWS; r++) any_follower |= follower_q[r].valid;
    any_partner_record = 1'b0;
    for (int r = 0; r < OWNED_ROWS; r++) begin
      any_partner_record |= out_drop_q[r].valid || out_reinit_q[r].valid;
    end
    for (int o = 0; o < NUM_OUTPUTS; o++) any_partner_record |= out_copy_q[o].valid;
  end

  `RDG_ASSERT(a_no_follower_while_down, any_follower |-> up_q, clk_i, rst_ni)
  `RDG_ASSERT(a_no_record_while_down, any_partner_record |-> up_q, clk_i, rst_ni)
  `RDG_ASSERT(a_up_only_when_announced, boundary && !up_q && up_next |-> hold_q &&
              hold_left_q == 2'd1, clk_i, rst_ni)
  `RDG_ASSERT(a_double_takes_down, phase_i[BEAT_STATE+1] && up_q && record_double_now |=>
              down_q && !up_next, clk_i, rst_ni)
  `RDG_ASSERT(a_down_only_when_up, down_q |-> up_q, clk_i, rst_ni)
  `RDG_ASSERT(a_no_send_while_down, link_mc_q != '0 || link_drop_q != '0 ||
              link_reinit_q != '0 |-> up_q, clk_i, rst_ni)
  `RDG_ASSERT(a_decision_spacing, phase_i[7] && decision_i.kind != JOINT_NONE |->
              tx_decision_q.countdown != 2'd2, clk_i, rst_ni)
  `RDG_ASSERT(a_hold_half0_announces, hold_q && !half_i |-> hold_left_q != 2'd0, clk_i,
              rst_ni)
  `RDG_ASSERT_KNOWN(a_state_known, {up_q, hold_q, down_q}, clk_i, rst_ni)

endmodule
