// Split link testbench: both halves of a group back to back through the link registers

`timescale 1ns / 1ps

module tb_rdg_split_link;

  import rdg_pkg::*;
  import rdg_unit_check_pkg::report_result;

  localparam int unsigned MaxCycles = 2_000_000;
  localparam int unsigned Half = SPLIT_HALF_ROWS;
  localparam int unsigned StreamWidth = NUM_PORTS + NUM_INPUTS * SPLIT_AREA_W;

  // Record kinds for error injection
  localparam int unsigned KindMc = 0;
  localparam int unsigned KindDrop = 1;
  localparam int unsigned KindReinit = 2;
  localparam int unsigned KindDrain = 3;
  localparam int unsigned KindAlive = 4;
  localparam int unsigned KindCopy = 5;
  localparam int unsigned Kinds = 6;
  localparam int unsigned MaxFlips = 3;

  logic clk;
  logic [1:0] rst_n;
  logic [SLOT_CYCLES-1:0] phase;
  int unsigned phase_index;
  logic waiting;

  // Inputs of each half
  logic            [1:0]                              aligned;
  logic            [1:0][GROUP_W-1:0]                 group;
  logic            [1:0]                              init_done;
  logic            [1:0]                              busy;
  logic            [1:0]                              overdue;
  logic            [1:0][NUM_PORTS-1:0]               port_en;
  logic            [1:0][NUM_INPUTS-1:0][COUNT_W-1:0] mc_area;
  mc_link_t        [1:0][OWNED_ROWS-1:0]              mc_link;
  drop_t           [1:0][OWNED_ROWS-1:0]              drop;
  reinit_t         [1:0][OWNED_ROWS-1:0]              reinit;
  copy_t           [1:0][NUM_OUTPUTS-1:0]             copy;
  joint_request_t  [1:0]                              request;
  joint_decision_t [1:0]                              decision;

  // Outputs of each half
  follower_t       [1:0][OWNED_ROWS-1:0]  follower;
  copy_t           [1:0][NUM_OUTPUTS-1:0] partner_copy;
  drop_t           [1:0][OWNED_ROWS-1:0]  partner_drop;
  reinit_t         [1:0][OWNED_ROWS-1:0]  partner_reinit;
  joint_request_t  [1:0]                  partner_request;
  joint_decision_t [1:0]                  decision_out;
  logic            [1:0]                  link_up;
  logic            [1:0]                  up_pending;
  logic            [1:0]                  link_down;
  logic            [1:0]                  partner_alive;
  logic            [1:0]                  checks_equal;
  link_cause_e     [1:0]                  cause;
  logic            [1:0][SPLIT_CHECK_W-1:0] check;
  logic            [1:0][SPLIT_CHECK_W-1:0] partner_check;
  logic            [1:0][SPLIT_SINGLE_W-1:0] single_count;
  split_link_t     [1:0]                  link_out;
  split_link_t     [1:0]                  link_in;

  for (genvar h = 0; h < 2; h++) begin : g_half
    rdg_split_link dut (
        .clk_i            (clk),
        .rst_ni           (rst_n[h]),
        .phase_i          (phase),
        .aligned_i        (aligned[h]),
        .half_i           (1'(h)),
        .group_i          (group[h]),
        .init_done_i      (init_done[h]),
        .busy_i           (busy[h]),
        .overdue_i        (overdue[h]),
        .port_en_i        (port_en[h]),
        .mc_area_i        (mc_area[h]),
        .mc_link_i        (mc_link[h]),
        .drop_i           (drop[h]),
        .reinit_i         (reinit[h]),
        .copy_i           (copy[h]),
        .request_i        (request[h]),
        .decision_i       (decision[h]),
        .follower_o       (follower[h]),
        .partner_copy_o   (partner_copy[h]),
        .partner_drop_o   (partner_drop[h]),
        .partner_reinit_o (partner_reinit[h]),
        .partner_request_o(partner_request[h]),
        .decision_o       (decision_out[h]),
        .link_up_o        (link_up[h]),
        .up_pending_o     (up_pending[h]),
        .link_down_o      (link_down[h]),
        .partner_alive_o  (partner_alive[h]),
        .checks_equal_o   (checks_equal[h]),
        .cause_o          (cause[h]),
        .check_o          (check[h]),
        .partner_check_o  (partner_check[h]),
        .single_count_o   (single_count[h]),
        .link_o           (link_out[h]),
        .link_i           (link_in[h])
    );
  end

  initial clk = 1'b0;
  always #1 clk = ~clk;

  int unsigned cycles = 0;

  always @(posedge clk) begin
    cycles++;
    if (cycles > MaxCycles) begin
      $error("watchdog: %0d cycles", cycles);
      $display("TEST FAILED");
      $finish;
    end
  end

  task automatic fail(string message);
    rdg_unit_check_pkg::fail(message);
    if (rdg_unit_check_pkg::errors > 20) begin
      report_result();
      $finish;
    end
  endtask

  // Link between the chips: the sender's output register, then the receiver's input
  // register, each reset with its own chip. Flips and lost alive words are applied on the
  // way into the input register, in the clock of their beat.
  split_link_t [1:0] out_reg;
  split_link_t [1:0] in_reg;
  logic        [1:0] alive_lost;

  function automatic int unsigned beat_of(int unsigned kind, int unsigned index);
    case (kind)
      KindMc:     return (index < Half) ? BEAT_MC_LOW : BEAT_MC_HIGH;
      KindDrop:   return (index < Half) ? BEAT_DROP_LOW : BEAT_DROP_HIGH;
      KindCopy:   return BEAT_COPY;
      default:    return BEAT_STATE;
    endcase
  endfunction

  // Masks of one slot, per receiver and beat
  split_link_t [1:0][SLOT_CYCLES-1:0] beat_mask;

  for (genvar h = 0; h < 2; h++) begin : g_link
    always_ff @(posedge clk or negedge rst_n[h]) begin
      if (!rst_n[h]) out_reg[h] <= '0;
      else out_reg[h] <= link_out[h];
    end

    always_ff @(posedge clk or negedge rst_n[h]) begin
      if (!rst_n[h]) begin
        in_reg[h] <= '0;
      end else begin
        in_reg[h] <= out_reg[1-h] ^ (waiting ? '0 : beat_mask[h][phase_index]);
        if (!waiting && phase_index == BEAT_STATE && alive_lost[h]) in_reg[h].alive <= '0;
      end
    end

    assign link_in[h] = in_reg[h];
  end

  // Extended Hamming code, built from its definition: check bit j at position 2^j, data
  // bits in the other positions from 3 up, then the overall parity.
  function automatic int unsigned check_count(int unsigned width);
    int unsigned r;
    r = 1;
    while ((1 << r) < width + r + 1) r++;
    return r;
  endfunction

  function automatic logic [127:0] encode(logic [127:0] data, int unsigned width);
    int unsigned r;
    int unsigned position;
    int unsigned index;
    logic [127:0] word;
    logic [7:0] checks;
    r = check_count(width);
    checks = '0;
    index = 0;
    position = 1;
    while (index < width) begin
      if ((position & (position - 1)) != 0) begin
        if (data[index]) begin
          for (int unsigned j = 0; j < r; j++) begin
            if (position & (1 << j)) checks[j] = ~checks[j];
          end
        end
        index++;
      end
      position++;
    end
    word = '0;
    for (int unsigned i = 0; i < width; i++) word[i] = data[i];
    for (int unsigned j = 0; j < r; j++) word[width+j] = checks[j];
    word[width+r] = ^word;
    return word;
  endfunction

  // CRC-16 of the settings, bit by bit from the first bit of the stream
  function automatic logic [15:0] settings_check(logic [NUM_PORTS-1:0] enables,
                                                 logic [NUM_INPUTS-1:0][COUNT_W-1:0] areas);
    logic [15:0] crc;
    logic bit_value;
    logic feedback;
    crc = 16'hFFFF;
    for (int i = NUM_PORTS - 1; i >= 0; i--) begin
      feedback = crc[15] ^ enables[i];
      crc = {crc[14:0], 1'b0} ^ (feedback ? 16'h1021 : 16'h0000);
    end
    for (int i = 0; i < NUM_INPUTS; i++) begin
      for (int b = 6; b >= 0; b--) begin
        bit_value = (b < COUNT_W) ? areas[i][b] : 1'b0;
        feedback = crc[15] ^ bit_value;
        crc = {crc[14:0], 1'b0} ^ (feedback ? 16'h1021 : 16'h0000);
      end
    end
    return crc;
  endfunction

  // Counts of what the run saw, so that a run that never brought the link up fails
  int unsigned slots_up [2];
  int unsigned downs [2];
  int unsigned ups [2];
  int unsigned decisions_seen [2];
  int unsigned followers_seen = 0;
  int unsigned singles_seen = 0;
  int unsigned causes_seen [8];

  // Model of both halves, one step per slot
  typedef struct {
    logic up;
    logic hold;
    int unsigned hold_left;
    logic hold_busy;
    link_cause_e cause_last;
    joint_decision_t tx_decision;
    joint_decision_t rx_decision;
    int unsigned rx_left;
    logic copy_double;
    alive_t palive;
    logic palive_good;
    logic [15:0] partner_check;
    logic partner_alive;
    logic checks_equal;
  } half_state_t;

  half_state_t state [2];

  // Stimulus of the slot as each half hands it over
  mc_link_t        [1:0][OWNED_ROWS-1:0]  mc_prev;
  drop_t           [1:0][OWNED_ROWS-1:0]  drop_slot;
  reinit_t         [1:0][OWNED_ROWS-1:0]  reinit_slot;
  copy_t           [1:0][NUM_OUTPUTS-1:0] copy_slot;
  joint_request_t  [1:0]                  request_slot;
  logic            [1:0]                  in_reset;

  // Expected outputs of the slot and of phase 0 of the next
  follower_t       [1:0][OWNED_ROWS-1:0]  exp_follower;
  joint_request_t  [1:0]                  exp_request;
  logic            [1:0]                  exp_down;
  copy_t           [1:0][NUM_OUTPUTS-1:0] exp_copy;
  drop_t           [1:0][OWNED_ROWS-1:0]  exp_drop;
  reinit_t         [1:0][OWNED_ROWS-1:0]  exp_reinit;
  joint_decision_t [1:0]                  exp_decision;
  int unsigned exp_single [2];

  // Flips of the slot: per receiver, the kind, index, bits and count of each
  int unsigned flip_count [2];
  int unsigned flip_kind [2][MaxFlips];
  int unsigned flip_index [2][MaxFlips];
  logic        flip_double [2][MaxFlips];

  function automatic int unsigned code_width(int unsigned kind, int unsigned receiver);
    case (kind)
      KindMc:     return SPLIT_MC_CODE_W;
      KindDrop:   return SPLIT_DROP_CODE_W;
      KindReinit: return SPLIT_REINIT_CODE_W;
      KindDrain:  return receiver == 0 ? SPLIT_REQUEST_CODE_W : SPLIT_DECISION_CODE_W;
      KindAlive:  return SPLIT_ALIVE_CODE_W;
      default:    return SPLIT_COPY_CODE_W;
    endcase
  endfunction

  function automatic int unsigned kind_lanes(int unsigned kind);
    case (kind)
      KindMc, KindDrop, KindReinit: return OWNED_ROWS;
      KindCopy: return NUM_OUTPUTS;
      default: return 1;
    endcase
  endfunction

  function automatic logic is_flipped(int unsigned receiver, int unsigned kind,
                                      int unsigned index, logic want_double);
    for (int unsigned f = 0; f < flip_count[receiver]; f++) begin
      if (flip_kind[receiver][f] == kind && flip_index[receiver][f] == index &&
          flip_double[receiver][f] == want_double) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic logic doubled(int unsigned receiver, int unsigned kind, int unsigned index);
    return is_flipped(receiver, kind, index, 1'b1);
  endfunction

  // Plan the flips of one slot and build the masks of each beat
  int unsigned error_percent = 0;
  int unsigned double_percent = 30;
  int unsigned lost_alive_percent = 0;

  task automatic plan_flips();
    int unsigned kind;
    int unsigned index;
    int unsigned width;
    int unsigned first;
    int unsigned second;
    logic taken;
    logic [SPLIT_MC_CODE_W-1:0] mc_mask;
    logic [SPLIT_DROP_CODE_W-1:0] drop_mask;
    logic [SPLIT_REINIT_CODE_W-1:0] reinit_mask;
    logic [SPLIT_DRAIN_CODE_W-1:0] drain_mask;
    logic [SPLIT_ALIVE_CODE_W-1:0] alive_mask;
    logic [SPLIT_COPY_CODE_W-1:0] copy_mask;
    beat_mask = '0;
    for (int unsigned h = 0; h < 2; h++) begin
      flip_count[h] = 0;
      alive_lost[h] = ($urandom_range(99) < lost_alive_percent);
      if ($urandom_range(99) >= error_percent) continue;
      for (int unsigned f = 0; f < MaxFlips; f++) begin
        if (f > 0 && $urandom_range(1) == 0) break;
        kind = $urandom_range(Kinds - 1);
        index = $urandom_range(kind_lanes(kind) - 1);
        taken = 1'b0;
        for (int unsigned g = 0; g < flip_count[h]; g++) begin
          if (flip_kind[h][g] == kind && flip_index[h][g] == index) taken = 1'b1;
        end
        if (taken) continue;
        if (kind == KindAlive && alive_lost[h]) continue;
        width = code_width(kind, h);
        first = $urandom_range(width - 1);
        second = (first + 1 + $urandom_range(width - 2)) % width;
        flip_kind[h][flip_count[h]] = kind;
        flip_index[h][flip_count[h]] = index;
        flip_double[h][flip_count[h]] = ($urandom_range(99) < double_percent);
        mc_mask = '0;
        drop_mask = '0;
        reinit_mask = '0;
        drain_mask = '0;
        alive_mask = '0;
        copy_mask = '0;
        case (kind)
          KindMc: begin
            mc_mask[first] = 1'b1;
            if (flip_double[h][flip_count[h]]) mc_mask[second] = 1'b1;
            beat_mask[h][beat_of(kind, index)].mc[index%Half] = mc_mask;
          end
          KindDrop: begin
            drop_mask[first] = 1'b1;
            if (flip_double[h][flip_count[h]]) drop_mask[second] = 1'b1;
            beat_mask[h][beat_of(kind, index)].drop[index%Half] = drop_mask;
          end
          KindReinit: begin
            reinit_mask[first] = 1'b1;
            if (flip_double[h][flip_count[h]]) reinit_mask[second] = 1'b1;
            beat_mask[h][BEAT_STATE].reinit[index] = reinit_mask;
          end
          KindDrain: begin
            drain_mask[first] = 1'b1;
            if (flip_double[h][flip_count[h]]) drain_mask[second] = 1'b1;
            beat_mask[h][BEAT_STATE].drain = drain_mask;
          end
          KindAlive: begin
            alive_mask[first] = 1'b1;
            if (flip_double[h][flip_count[h]]) alive_mask[second] = 1'b1;
            beat_mask[h][BEAT_STATE].alive = alive_mask;
          end
          default: begin
            copy_mask[first] = 1'b1;
            if (flip_double[h][flip_count[h]]) copy_mask[second] = 1'b1;
            beat_mask[h][BEAT_COPY].copy[index] = copy_mask;
          end
        endcase
        flip_count[h]++;
      end
    end
  endtask

  // What a half sends in the slot
  function automatic alive_t sent_alive(int unsigned h);
    alive_t word;
    word = '0;
    if (in_reset[h]) return word;
    word.aligned = aligned[h];
    word.init_done = init_done[h];
    word.up = state[h].up || state[h].hold;
    word.busy = busy[h];
    word.half = 1'(h);
    word.group = group[h];
    word.check = settings_check(port_en[h], mc_area[h]);
    return word;
  endfunction

  function automatic joint_decision_t sent_decision();
    joint_decision_t word;
    word = '0;
    if (in_reset[0]) return word;
    if (state[0].hold) begin
      word.kind = JOINT_LINK_UP;
      word.countdown = 2'(state[0].hold_left);
    end else if (state[0].up) begin
      word = state[0].tx_decision;
    end
    return word;
  endfunction

  function automatic joint_request_t sent_request();
    if (in_reset[1] || !state[1].up) return '0;
    return request_slot[1];
  endfunction

  // Link output of a half in the phase before each beat, against its own encoding
  task automatic check_link_out(int unsigned h, int unsigned k);
    split_link_t expected;
    logic sending;
    expected = '0;
    sending = state[h].up && !in_reset[h];
    case (k)
      0, 1: begin
        for (int unsigned r = 0; r < Half; r++) begin
          expected.mc[r] = SPLIT_MC_CODE_W'(encode(
              128'(sending ? mc_prev[h][(k == 1 ? Half : 0)+r] : '0), MC_LINK_W));
        end
      end
      2, 3: begin
        for (int unsigned r = 0; r < Half; r++) begin
          expected.drop[r] = SPLIT_DROP_CODE_W'(encode(
              128'(sending ? drop_slot[h][(k == 3 ? Half : 0)+r] : '0), DROP_RECORD_W));
        end
      end
      4: begin
        for (int unsigned r = 0; r < OWNED_ROWS; r++) begin
          expected.reinit[r] = SPLIT_REINIT_CODE_W'(encode(
              128'(sending ? reinit_slot[h][r] : '0), REINIT_RECORD_W));
        end
        expected.drain = (h == 0) ?
            SPLIT_DRAIN_CODE_W'(encode(128'(sent_decision()), DECISION_W)) :
            SPLIT_DRAIN_CODE_W'(encode(128'(sent_request()), REQUEST_W));
        expected.alive = SPLIT_ALIVE_CODE_W'(encode(128'(sent_alive(h)), ALIVE_W));
      end
      5: begin
        for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
          expected.copy[o] = SPLIT_COPY_CODE_W'(encode(
              128'(sending ? copy_slot[h][o] : '0), COPY_RECORD_W));
        end
      end
      default: ;
    endcase
    if (link_out[h] !== expected) begin
      fail($sformatf("half %0d phase %0d: link output 0x%0h, expected 0x%0h", h, k,
                     link_out[h], expected));
    end
  endtask

  // Beats of the slot, modelled once the records of phase 5 are known
  logic [15:0] own_check [2];
  link_cause_e found [2];
  logic take [2];

  task automatic model_beats();
    alive_t alive_word [2];
    logic alive_double [2];
    alive_t seen;
    logic any_double;
    joint_decision_t dword;
    int unsigned singles;
    int unsigned p;

    for (int unsigned h = 0; h < 2; h++) begin
      alive_word[h] = sent_alive(h);
      own_check[h] = settings_check(port_en[h], mc_area[h]);
      if (state[h].hold && busy[h]) state[h].hold_busy = 1'b1;
    end

    for (int unsigned h = 0; h < 2; h++) begin
      p = 1 - h;
      seen = alive_lost[h] ? '0 : alive_word[p];
      alive_double[h] = doubled(h, KindAlive, 0);

      // Causes of the slot
      any_double = state[h].copy_double || doubled(h, KindDrain, 0);
      for (int unsigned r = 0; r < OWNED_ROWS; r++) begin
        any_double |= doubled(h, KindMc, r) || doubled(h, KindDrop, r) ||
            doubled(h, KindReinit, r);
      end
      found[h] = LINK_CAUSE_NONE;
      if (alive_double[h] || !seen.aligned || !seen.init_done) found[h] = LINK_CAUSE_ALIVE;
      else if (!seen.up) found[h] = LINK_CAUSE_PARTNER;
      else if (seen.check != own_check[h]) found[h] = LINK_CAUSE_CHECK;
      else if (any_double) found[h] = LINK_CAUSE_RECORD;
      else if (seen.group != group[h] || seen.half == 1'(h)) found[h] = LINK_CAUSE_STRAP;
      else if (overdue[h]) found[h] = LINK_CAUSE_DECISION;
      take[h] = state[h].up && found[h] == LINK_CAUSE_NONE && !in_reset[h];

      // Records of the slot
      for (int unsigned r = 0; r < OWNED_ROWS; r++) begin
        exp_follower[h][r] = (state[h].up && !doubled(h, KindMc, r) && state[p].up &&
                              !in_reset[p]) ? mc_prev[p][r] : '0;
        exp_drop[h][r] = (take[h] && !doubled(h, KindDrop, r) && state[p].up && !in_reset[p]) ?
            drop_slot[p][r] : '0;
        exp_reinit[h][r] = (take[h] && !doubled(h, KindReinit, r) && state[p].up &&
                            !in_reset[p]) ? reinit_slot[p][r] : '0;
      end
      for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
        exp_copy[h][o] = (take[h] && !doubled(h, KindCopy, o) && state[p].up && !in_reset[p]) ?
            copy_slot[p][o] : '0;
      end
      exp_request[h] = (h == 0 && take[h]) ? sent_request() : '0;
      exp_down[h] = state[h].up && found[h] != LINK_CAUSE_NONE && !in_reset[h];

      singles = 0;
      for (int unsigned f = 0; f < flip_count[h]; f++) begin
        if (!flip_double[h][f] && !(flip_kind[h][f] == KindAlive && alive_lost[h])) singles++;
      end
      exp_single[h] = in_reset[h] ? 0 : singles;

      // Status from the alive word
      if (!in_reset[h]) begin
        state[h].palive = seen;
        state[h].palive_good = !alive_double[h];
        state[h].partner_alive = !alive_double[h] && seen.aligned && seen.init_done;
        if (!alive_double[h]) begin
          state[h].checks_equal = seen.check == own_check[h];
          state[h].partner_check = seen.check;
        end
      end

      // Half 1 keeps the first good copy of a decision
      if (h == 1 && !in_reset[h] && !doubled(h, KindDrain, 0) && !alive_double[h]) begin
        dword = sent_decision();
        if (dword.kind == JOINT_LINK_UP) begin
          if (!state[h].up && !state[h].hold && dword.countdown != 0) begin
            state[h].hold = 1'b1;
            state[h].hold_left = dword.countdown;
            state[h].hold_busy = 1'b0;
          end
        end else if (dword.kind != JOINT_NONE && take[h] &&
                     state[h].rx_decision.kind == JOINT_NONE && dword.countdown != 0) begin
          state[h].rx_decision = dword;
          state[h].rx_left = dword.countdown;
        end
      end
    end

  endtask

  // Slot boundary, once the decision of phase 7 is known
  task automatic model_boundary();
    logic up_next [2];
    logic decide_up;
    logic come_up [2];

    for (int unsigned h = 0; h < 2; h++) begin
      if (in_reset[h]) continue;
      come_up[h] = state[h].hold && state[h].hold_left == 1 && !state[h].hold_busy &&
          state[h].palive_good && state[h].palive.up && state[h].palive.aligned &&
          state[h].palive.init_done && state[h].palive.check == own_check[h];
      up_next[h] = state[h].up ? !exp_down[h] : come_up[h];
      if (exp_down[h]) state[h].cause_last = found[h];

      decide_up = h == 0 && !state[h].up && !state[h].hold && state[h].palive_good &&
          !state[h].palive.up && state[h].palive.aligned && state[h].palive.init_done &&
          state[h].palive.half != 1'(h) && state[h].palive.group == group[h] &&
          state[h].palive.check == own_check[h] && aligned[h] && init_done[h] && !busy[h] &&
          !state[h].palive.busy;

      // Decisions that take effect in the next slot
      exp_decision[h] = '0;
      if (h == 0) begin
        if (state[h].tx_decision.countdown == 1) begin
          exp_decision[h] = state[h].tx_decision;
          exp_decision[h].countdown = 0;
        end
        if (decision[h].kind != JOINT_NONE) begin
          state[h].tx_decision = decision[h];
          state[h].tx_decision.countdown = 2;
        end else if (state[h].tx_decision.countdown == 2) begin
          state[h].tx_decision.countdown = 1;
        end else begin
          state[h].tx_decision = '0;
        end
      end else if (state[h].rx_decision.kind != JOINT_NONE) begin
        if (state[h].rx_left == 1) begin
          exp_decision[h] = state[h].rx_decision;
          exp_decision[h].countdown = 0;
          state[h].rx_decision = '0;
        end
        state[h].rx_left--;
      end

      state[h].copy_double = 1'b0;
      for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
        if (doubled(h, KindCopy, o)) state[h].copy_double = up_next[h];
      end

      if (decide_up) begin
        state[h].hold = 1'b1;
        state[h].hold_left = 2;
        state[h].hold_busy = 1'b0;
      end else if (state[h].hold) begin
        if (state[h].hold_left == 1) state[h].hold = 1'b0;
        state[h].hold_left--;
      end
      if (!state[h].up && up_next[h]) ups[h]++;
      state[h].up = up_next[h];
    end
  endtask

  task automatic reset_state(int unsigned h);
    state[h] = '{
        up: 1'b0, hold: 1'b0, hold_left: 0, hold_busy: 1'b0, cause_last: LINK_CAUSE_NONE,
        tx_decision: '0, rx_decision: '0, rx_left: 0, copy_double: 1'b0, palive: '0,
        palive_good: 1'b0, partner_check: '0, partner_alive: 1'b0, checks_equal: 1'b0};
    exp_copy[h] = '0;
    exp_drop[h] = '0;
    exp_reinit[h] = '0;
    exp_decision[h] = '0;
    exp_single[h] = 0;
  endtask

  // Random records
  function automatic mc_link_t random_mc();
    mc_link_t record;
    record = MC_LINK_W'({$urandom(), $urandom()});
    if ($urandom_range(3) != 0) record = '0;
    return record;
  endfunction

  function automatic drop_t random_drop();
    drop_t record;
    record = DROP_RECORD_W'($urandom());
    if ($urandom_range(7) != 0) record = '0;
    return record;
  endfunction

  function automatic reinit_t random_reinit();
    reinit_t record;
    record = REINIT_RECORD_W'($urandom());
    if ($urandom_range(15) != 0) record = '0;
    return record;
  endfunction

  function automatic copy_t random_copy();
    copy_t record;
    record = COPY_RECORD_W'($urandom());
    if ($urandom_range(1) != 0) record = '0;
    return record;
  endfunction

  // Settings, straps and resets of each half, changed at slot boundaries
  int unsigned slots = 4000;
  int unsigned stretch = 0;
  string mode = "random";
  int unsigned reset_left [2];
  int unsigned align_wait [2];
  int unsigned init_wait [2];
  int unsigned disagree_left = 0;
  int unsigned strap_left = 0;
  int unsigned last_decision = 0;
  logic [NUM_PORTS-1:0] shared_en;
  logic [NUM_INPUTS-1:0][COUNT_W-1:0] shared_area;
  int unsigned reset_percent = 0;
  int unsigned overdue_percent = 0;

  task automatic boundary_stimulus(int unsigned s);
    int unsigned h;
    // Shared settings move now and then, as joint applies do on both halves at once
    if ($urandom_range(199) == 0) begin
      shared_en[$urandom_range(NUM_PORTS - 1)] ^= 1'b1;
      shared_area[$urandom_range(NUM_INPUTS - 1)] = COUNT_W'($urandom_range(MC_AREA_MAX));
    end
    for (h = 0; h < 2; h++) begin
      port_en[h] = shared_en;
      mc_area[h] = shared_area;
    end
    if (disagree_left > 0) begin
      disagree_left--;
      h = $urandom_range(1);
      port_en[h][0] = ~shared_en[0];
    end else if ($urandom_range(299) == 0) begin
      disagree_left = 3 + $urandom_range(20);
    end

    group[0] = 2'd1;
    group[1] = 2'd1;
    if (strap_left > 0) begin
      strap_left--;
      group[1] = 2'd2;
    end else if (mode == "reset" && $urandom_range(499) == 0) begin
      strap_left = 2 + $urandom_range(10);
    end

    // Resets of one half, with its alignment and init sweep after
    for (h = 0; h < 2; h++) begin
      if (reset_left[h] > 0) begin
        reset_left[h]--;
      end else if (rst_n[h] && $urandom_range(999) < reset_percent && s > 50) begin
        reset_left[h] = 1 + $urandom_range(4);
        align_wait[h] = 1 + $urandom_range(3);
        init_wait[h] = 1 + $urandom_range(6);
      end
      in_reset[h] = reset_left[h] > 0;
      rst_n[h] = !in_reset[h];
      if (in_reset[h]) begin
        aligned[h] = 1'b0;
        init_done[h] = 1'b0;
        reset_state(h);
      end else begin
        if (align_wait[h] > 0) align_wait[h]--;
        else aligned[h] = 1'b1;
        if (!aligned[h]) init_done[h] = 1'b0;
        else if (init_wait[h] > 0) init_wait[h]--;
        else init_done[h] = 1'b1;
      end
      busy[h] = ($urandom_range(19) == 0);
      overdue[h] = (h == 1) && ($urandom_range(999) < overdue_percent);
    end
  endtask

  task automatic check_phase(int unsigned s, int unsigned k);
    for (int unsigned h = 0; h < 2; h++) begin
      if (in_reset[h]) continue;
      check_link_out(h, k);
      if (k == 0) begin
        if (link_up[h] !== state[h].up) begin
          fail($sformatf("slot %0d half %0d: link up %b, expected %b", s, h, link_up[h],
                         state[h].up));
        end
        if (up_pending[h] !== state[h].hold) begin
          fail($sformatf("slot %0d half %0d: up pending %b, expected %b", s, h, up_pending[h],
                         state[h].hold));
        end
        if (cause[h] !== state[h].cause_last) begin
          fail($sformatf("slot %0d half %0d: cause %0d, expected %0d", s, h, cause[h],
                         state[h].cause_last));
        end
        if (partner_copy[h] !== exp_copy[h] || partner_drop[h] !== exp_drop[h] ||
            partner_reinit[h] !== exp_reinit[h]) begin
          fail($sformatf("slot %0d half %0d: copy, drop or reinit records differ", s, h));
        end
        if (decision_out[h] !== exp_decision[h]) begin
          fail($sformatf("slot %0d half %0d: decision 0x%0h, expected 0x%0h", s, h,
                         decision_out[h], exp_decision[h]));
        end
        if (exp_decision[h].kind != JOINT_NONE) decisions_seen[h]++;
        if (single_count[h] !== SPLIT_SINGLE_W'(exp_single[h])) begin
          fail($sformatf("slot %0d half %0d: %0d single errors, expected %0d", s, h,
                         single_count[h], exp_single[h]));
        end
        singles_seen += exp_single[h];
      end else if (decision_out[h].kind != JOINT_NONE || partner_copy[h] != '0) begin
        fail($sformatf("slot %0d half %0d phase %0d: a record of phase 0 is still valid", s, h,
                       k));
      end
      if (k >= 3 && check[h] !== settings_check(port_en[h], mc_area[h])) begin
        fail($sformatf("slot %0d half %0d: check 0x%0h, expected 0x%0h", s, h, check[h],
                       settings_check(port_en[h], mc_area[h])));
      end
      if (k == 6) begin
        if (follower[h] !== exp_follower[h]) begin
          fail($sformatf("slot %0d half %0d: follower records differ", s, h));
        end
        for (int unsigned r = 0; r < OWNED_ROWS; r++) followers_seen += exp_follower[h][r].valid;
        if (partner_request[h] !== exp_request[h]) begin
          fail($sformatf("slot %0d half %0d: request word 0x%0h, expected 0x%0h", s, h,
                         partner_request[h], exp_request[h]));
        end
      end else if (partner_request[h] != '0) begin
        fail($sformatf("slot %0d half %0d phase %0d: request word outside phase 6", s, h, k));
      end
      if (link_down[h] !== (k == 7 && exp_down[h])) begin
        fail($sformatf("slot %0d half %0d phase %0d: link down %b, expected %b", s, h, k,
                       link_down[h], k == 7 && exp_down[h]));
      end
      if (k == 7) begin
        if (partner_alive[h] !== state[h].partner_alive ||
            checks_equal[h] !== state[h].checks_equal ||
            partner_check[h] !== state[h].partner_check) begin
          fail($sformatf("slot %0d half %0d: partner status %b %b 0x%0h, expected %b %b 0x%0h",
                         s, h, partner_alive[h], checks_equal[h], partner_check[h],
                         state[h].partner_alive, state[h].checks_equal,
                         state[h].partner_check));
        end
      end
    end
  endtask

  // Drive the records of phase k; other phases get random values the link must not take
  task automatic drive_phase(int unsigned k);
    for (int unsigned h = 0; h < 2; h++) begin
      for (int unsigned r = 0; r < OWNED_ROWS; r++) begin
        mc_link[h][r] = (k == 7) ? random_mc() : MC_LINK_W'({$urandom(), $urandom()});
        drop[h][r] = (k == 0) ? random_drop() : DROP_RECORD_W'($urandom());
        reinit[h][r] = (k == 0) ? random_reinit() : REINIT_RECORD_W'($urandom());
      end
      for (int unsigned o = 0; o < NUM_OUTPUTS; o++) copy[h][o] = (k == 5) ? random_copy() : '0;
      request[h] = REQUEST_W'($urandom());
      decision[h] = DECISION_W'({$urandom(), $urandom(), $urandom()});
    end
    if (k == 7) begin
      decision[1] = '0;
      decision[0].kind = JOINT_NONE;
      if (cycles > last_decision + 40 && $urandom_range(9) == 0) begin
        decision[0].kind = joint_kind_e'(1 + $urandom_range(4));
        last_decision = cycles;
      end
    end
  endtask

  task automatic record_phase(int unsigned k);
    for (int unsigned h = 0; h < 2; h++) begin
      case (k)
        0: begin
          drop_slot[h] = drop[h];
          reinit_slot[h] = reinit[h];
        end
        1: request_slot[h] = request[h];
        5: copy_slot[h] = copy[h];
        default: ;
      endcase
    end
  endtask

  initial begin
    logic [NUM_INPUTS-1:0][COUNT_W-1:0] areas;
    int unsigned k;
    int unsigned waits;
    logic [15:0] reference;

    // The errors mode adds flipped bits in every record kind and late decisions, and the
    // reset mode adds partner resets, lost alive words and strap mismatches.
    void'($value$plusargs("slots=%d", slots));
    void'($value$plusargs("stretch=%d", stretch));
    void'($value$plusargs("mode=%s", mode));
    if (mode == "errors") begin
      error_percent = 40;
      overdue_percent = 3;
    end else if (mode == "reset") begin
      error_percent = 5;
      reset_percent = 6;
      lost_alive_percent = 1;
    end else if (mode != "random") begin
      $fatal(1, "unknown mode %s", mode);
    end

    // Known values of the check
    reference = settings_check('0, '0);
`ifdef RDG_SIZE_CHIPTEST
    if (reference != 16'h6A0A) fail($sformatf("reset check 0x%0h, expected 0x6A0A", reference));
    for (int i = 0; i < NUM_INPUTS; i++) areas[i] = COUNT_W'(8);
    reference = settings_check('1, areas);
    if (reference != 16'hA0B8) fail($sformatf("check with all enabled 0x%0h, expected 0xA0B8",
                                               reference));
`elsif RDG_SIZE_LAYOUT
`else
    if (reference != 16'hD6DA) fail($sformatf("reset check 0x%0h, expected 0xD6DA", reference));
`endif

    phase = '0;
    phase_index = 0;
    waiting = 1'b1;
    rst_n = '0;
    aligned = '0;
    init_done = '0;
    busy = '0;
    overdue = '0;
    group = {2'd1, 2'd1};
    shared_en = '0;
    shared_area = '0;
    port_en = '0;
    mc_area = '0;
    mc_link = '0;
    drop = '0;
    reinit = '0;
    copy = '0;
    request = '0;
    decision = '0;
    beat_mask = '0;
    alive_lost = '0;
    flip_count = '{0, 0};
    mc_prev = '0;
    in_reset = 2'b11;
    for (int unsigned h = 0; h < 2; h++) begin
      reset_state(h);
      reset_left[h] = 0;
      align_wait[h] = 2 + h;
      init_wait[h] = 3;
      slots_up[h] = 0;
      downs[h] = 0;
      ups[h] = 0;
      decisions_seen[h] = 0;
    end
    causes_seen = '{default: 0};
    exp_follower = '0;
    exp_request = '0;
    exp_down = '0;
    repeat (4) @(negedge clk);

    for (int unsigned s = 0; s < slots; s++) begin
      // Boundary: settings, straps, resets, flips of the slot
      boundary_stimulus(s);
      plan_flips();
      for (k = 0; k < SLOT_CYCLES; k++) begin
        phase = SLOT_CYCLES'(1) << k;
        phase_index = k;
        waiting = 1'b0;
        drive_phase(k);
        record_phase(k);
        if (k == 6) model_beats();
        #0.5;
        check_phase(s, k);
        if (k == 7) begin
          for (int unsigned h = 0; h < 2; h++) begin
            if (exp_down[h]) begin
              downs[h]++;
              causes_seen[found[h]]++;
            end
          end
        end
        if (k == 7) model_boundary();
        @(negedge clk);
      end

      for (int unsigned h = 0; h < 2; h++) if (!in_reset[h] && state[h].up) slots_up[h]++;
      mc_prev = mc_link;
      for (int unsigned h = 0; h < 2; h++) if (in_reset[h]) mc_prev[h] = '0;

      waits = 0;
      if (stretch > 0 && $urandom_range(3) == 0) waits = 1 + $urandom_range(stretch - 1);
      phase = '0;
      waiting = 1'b1;
      repeat (waits) @(negedge clk);
    end

    $display("slots up %0d %0d, link ups %0d %0d, downs %0d %0d, decisions %0d %0d",
             slots_up[0], slots_up[1], ups[0], ups[1], downs[0], downs[1], decisions_seen[0],
             decisions_seen[1]);
    $display("followers %0d, single errors %0d, causes %0d %0d %0d %0d %0d %0d", followers_seen,
             singles_seen, causes_seen[1], causes_seen[2], causes_seen[3], causes_seen[4],
             causes_seen[5], causes_seen[6]);
    if (slots_up[0] < slots / 4 || slots_up[1] < slots / 4) fail("the link was rarely up");
    if (followers_seen == 0) fail("no follower record was delivered");
    if (decisions_seen[1] == 0) fail("no decision reached half 1");
    if (mode == "errors" && (singles_seen == 0 || causes_seen[4] == 0)) begin
      fail("no corrected error or record double error was seen");
    end
    if (mode == "reset" && causes_seen[1] == 0) fail("no partner loss was seen");
    if (downs[0] + downs[1] == 0) fail("the link never went down");
    report_result();
    $finish;
  end

endmodule
