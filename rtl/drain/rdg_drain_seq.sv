// Drain sequencer steps
//
// One request runs at a time. It starts at phase 0 of the slot after it was picked
// (S0), sends its revokes in S0 and S0 + 1, waits DRAIN_TIME slots, checks its covered
// queues every slot from S1 until they are clear, applies two slots after the first good
// check and then waits until the ingress credit manager has sent every grant. The row's
// grant set waits while reinit release records of the row are still to go out. States
// change at a slot boundary, the end of an aligned phase 7 clock, and the phase 0 records
// are loaded there and shown in the next phase 0 clock, after any waiting clocks.
//
// Recalls are the exception. The queue manager offers its recall only in phase 0, so when
// the recall's turn comes we start whatever follows it in turn at the boundary as usual,
// and in the phase 0 clock a valid offer takes the slot over and hands that request back.

`include "rdg_assert.svh"

module rdg_drain_seq
  import rdg_pkg::*;
  import rdg_drain_pkg::*;
(
    input  logic                                                          clk_i,
    input  logic                                                          rst_ni,
    input  logic         [                   GROUP_W-1:0]                 group_id_i,
    input  logic         [               SLOT_CYCLES-1:0]                 phase_i,
    input  logic                                                          aligned_i,
    input  logic         [                NUM_INPUTS-1:0]                 input_enable_i,
    input  logic         [               NUM_OUTPUTS-1:0]                 output_enable_i,
    input  logic         [               NUM_OUTPUTS-1:0]                 subport_mode_i,
    input  logic         [                NUM_INPUTS-1:0][   COUNT_W-1:0] mc_area_i,
    input  logic         [rdg_icrd_pkg::DRAIN_TIME_W-1:0]                 drain_time_i,
    input  logic         [           DRAIN_TIMEOUT_W-1:0]                 drain_timeout_i,
    input  logic                                                          hw_valid_i,
    input  logic         [                   INPUT_W-1:0]                 hw_row_i,
    input  drain_req_t                                                    sw_i,
    input  recall_t                                                       recall_i,
    input  logic         [               NUM_OUTPUTS-1:0]                 share_pending_i,
    output logic                                                          pop_hw_o,
    output logic                                                          pop_sw_o,
    output logic                                                          restore_hw_o,
    output logic                                                          held_o,
    output logic                                                          recall_taken_o,
    output logic         [               NUM_OUTPUTS-1:0]                 recall_o,
    output logic         [                NUM_INPUTS-1:0]                 suppress_o,
    output logic                                                          row_cover_o,
    output logic         [                   INPUT_W-1:0]                 row_o,
    output logic                                                          column_cover_o,
    output logic                                                          column_uc_only_o,
    output logic         [                  OUTPUT_W-1:0]                 column_o,
    input  logic                                                          pass_i,
    input  logic         [               NUM_OUTPUTS-1:0][NUM_INPUTS-1:0] fence_i,
    input  logic                                                          grant_busy_i,
    input  logic         [                NUM_INPUTS-1:0]                 records_pending_i,
    output drain_scope_t                                                  revoke_o,
    output drain_scope_t                                                  grant_o,
    output drain_req_t                                                    apply_o,
    output logic         [               NUM_OUTPUTS-1:0]                 reload_o,
    output logic         [               NUM_OUTPUTS-1:0]                 clear_o,
    output logic         [               NUM_OUTPUTS-1:0]                 flush_o,
    output logic         [               NUM_OUTPUTS-1:0][NUM_INPUTS-1:0] reinit_o,
    output logic                                                          done_o,
    output logic                                                          abort_o,
    output logic                                                          busy_o,
    output logic                                                          aborted_o
);

  localparam int unsigned TimeW = rdg_icrd_pkg::DRAIN_TIME_W;

  function automatic logic [NUM_OUTPUTS-1:0] fence_column(
      input logic [NUM_OUTPUTS-1:0][NUM_INPUTS-1:0] fence, input logic [INPUT_W-1:0] row);
    for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
      fence_column[o] = fence[o][row];
    end
  endfunction

  // Slot boundary
  logic tick;
  assign tick = aligned_i && phase_i[SLOT_CYCLES-1];

  // Software request handed back by a recall. It is older than every queued one, so it
  // is the next software candidate.
  drain_req_t held_q;
  drain_req_t sw_next;

  assign sw_next = held_q.valid ? held_q : sw_i;
  assign held_o  = held_q.valid;

  // Judging the software candidate
  // Port p is row p when p < NUM_INPUTS and local output p mod NUM_OUTPUTS when its
  // upper bits name our group. We judge the oldest request in every clock and register
  // the result, so that the slot-end decision starts from registers. A request that
  // reaches the queue in phase 7 therefore starts a slot later.
  logic                       sw_row_hit;
  logic                       sw_owned;
  logic        [ INPUT_W-1:0] sw_row;
  logic        [OUTPUT_W-1:0] sw_column;
  logic                       sw_port_enabled;
  logic                       sw_disable;
  drain_kind_e                sw_kind;
  logic                       sw_cover_row;
  logic                       sw_cover_column;

  assign sw_row_hit = 32'(sw_next.port) < NUM_INPUTS;
  assign sw_owned = GROUP_W'(sw_next.port >> OUTPUT_W) == group_id_i;
  assign sw_row = INPUT_W'(sw_next.port);
  assign sw_column = OUTPUT_W'(sw_next.port);
  assign sw_port_enabled = (sw_row_hit && input_enable_i[sw_row]) ||
      (sw_owned && output_enable_i[sw_column]);
  assign sw_disable = !sw_next.value[0];

  always_comb begin
    sw_kind = KIND_NOOP;
    sw_cover_row = 1'b0;
    sw_cover_column = 1'b0;
    unique case (sw_next.op)
      DRAIN_MODE: begin
        if (sw_owned && (sw_next.value[0] != subport_mode_i[sw_column] ||
                         share_pending_i[sw_column])) begin
          sw_kind = output_enable_i[sw_column] ? KIND_DRAIN : KIND_DIRECT;
          sw_cover_column = output_enable_i[sw_column];
        end
      end
      DRAIN_RESIZE: begin
        if (sw_row_hit && COUNT_W'(sw_next.value) != mc_area_i[sw_row]) begin
          sw_kind = input_enable_i[sw_row] ? KIND_DRAIN : KIND_DIRECT;
          sw_cover_row = input_enable_i[sw_row];
        end
      end
      DRAIN_ENABLE: begin
        if (sw_disable && sw_port_enabled) begin
          sw_kind = KIND_DRAIN;
          sw_cover_row = sw_row_hit;
          sw_cover_column = sw_owned;
        end else if (!sw_disable && !sw_port_enabled) begin
          sw_kind = KIND_DIRECT;
        end
      end
      DRAIN_RESYNC: begin
        if (sw_row_hit || sw_owned) begin
          sw_kind = KIND_DRAIN;
          sw_cover_row = sw_row_hit;
          sw_cover_column = sw_owned;
        end
      end
      default: sw_kind = KIND_NOOP;
    endcase
  end

  drain_req_t  sw_q;
  drain_kind_e sw_kind_q;
  logic        sw_cover_row_q;
  logic        sw_cover_column_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sw_q              <= '0;
      sw_kind_q         <= KIND_NOOP;
      sw_cover_row_q    <= 1'b0;
      sw_cover_column_q <= 1'b0;
    end else begin
      sw_q              <= sw_next;
      sw_kind_q         <= sw_kind;
      sw_cover_row_q    <= sw_cover_row;
      sw_cover_column_q <= sw_cover_column;
    end
  end

  // Request registers
  drain_state_e                       state_q;
  drain_state_e                       state_d;
  drain_op_e                          op_q;
  logic         [         PORT_W-1:0] port_q;
  logic         [                7:0] value_q;
  logic         [        INPUT_W-1:0] row_q;
  logic         [       OUTPUT_W-1:0] column_q;
  logic                               cover_row_q;
  logic                               cover_column_q;
  logic                               hardware_q;
  logic                               recall_q;
  logic         [      SUBPORT_W-1:0] subport_q;
  drain_turn_e                        last_q;
  logic                               aborting_q;
  logic                               second_grant_q;
  logic         [          TimeW-1:0] wait_q;
  logic         [DRAIN_TIMEOUT_W-1:0] timeout_q;
  logic                               timeout_zero_q;

  // Counter ends and decrements, registered so that no compare or carry chain reaches the
  // slot-end decision. The counters change only at a boundary, at least eight clocks apart,
  // so a one-clock lag is harmless.
  logic                               wait_last_q;
  logic                               timeout_last_q;
  logic         [          TimeW-1:0] wait_less_q;
  logic         [DRAIN_TIMEOUT_W-1:0] timeout_less_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_last_q    <= 1'b0;
      timeout_last_q <= 1'b0;
      wait_less_q    <= '0;
      timeout_less_q <= '0;
    end else begin
      wait_last_q    <= wait_q <= TimeW'(1);
      timeout_last_q <= timeout_q == DRAIN_TIMEOUT_W'(1);
      wait_less_q    <= wait_q - 1'b1;
      timeout_less_q <= timeout_q - 1'b1;
    end
  end

  // Slot-end decisions
  // A request finishes at the boundary that finds no grant outstanding.
  // Nothing is live after a disable, so it finishes in slot A and its output grant, which
  // only ends the hold of the revoke, goes out in the next slot on its own.
  logic finishing;
  logic free;
  logic start_hw;
  logic start_sw;
  logic start;

  logic row_hold_q;

  always_comb begin
    unique case (state_q)
      ST_FINISH: finishing = 1'b1;
      ST_APPLY:  finishing = (!second_grant_q || op_q == DRAIN_ENABLE) && !grant_busy_i &&
          !row_hold_q;
      ST_ABORT:  finishing = !second_grant_q && !grant_busy_i && !row_hold_q;
      ST_GRANT:  finishing = !grant_busy_i && !row_hold_q && !second_grant_q;
      default:   finishing = 1'b0;
    endcase
  end

  // Turns go queued request, hardware resync, recall, from the kind served last, and a
  // kind with nothing waiting passes its turn on. So CRC errors that keep coming can never
  // hold back the queue. A recall's turn that comes before the kind we start is offered to
  // the recall in the next phase 0 clock.
  logic hw_first;
  logic offer;

  always_comb begin
    unique case (last_q)
      TURN_HARDWARE: begin
        hw_first = hw_valid_i && !sw_q.valid;
        offer    = 1'b1;
      end
      TURN_RECALL: begin
        hw_first = hw_valid_i && !sw_q.valid;
        offer    = !hw_valid_i && !sw_q.valid;
      end
      default: begin
        hw_first = hw_valid_i;
        offer    = !hw_valid_i;
      end
    endcase
  end

  assign free = state_q == ST_IDLE || finishing;
  assign start_hw = tick && free && hw_first;
  assign start_sw = tick && free && !hw_first && sw_q.valid;
  assign start = start_hw || start_sw;
  assign pop_hw_o = start_hw;
  assign pop_sw_o = start_sw && !held_q.valid;

  // Recall offer, open from the boundary to the next phase 0 clock
  logic offer_q;
  logic offer_hw_q;
  logic offer_sw_q;
  logic recall_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_q    <= 1'b0;
      offer_hw_q <= 1'b0;
      offer_sw_q <= 1'b0;
    end else if (tick) begin
      offer_q    <= free && offer;
      offer_hw_q <= free && offer && start_hw;
      offer_sw_q <= free && offer && start_sw;
    end else if (phase_i[0]) begin
      offer_q    <= 1'b0;
      offer_hw_q <= 1'b0;
      offer_sw_q <= 1'b0;
    end
  end

  assign recall_start = offer_q && aligned_i && phase_i[0] && recall_i.valid;
  assign restore_hw_o = recall_start && offer_hw_q;
  assign recall_taken_o = recall_start;

  always_comb begin
    recall_o = '0;
    if (recall_start) begin
      recall_o[recall_i.output_index] = 1'b1;
    end
  end

  // The request handed back keeps its place: a software one in held_q, a resync in the
  // pending set of the queue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else if (recall_start && offer_sw_q) begin
      held_q.valid <= 1'b1;
      held_q.op    <= op_q;
      held_q.port  <= port_q;
      held_q.value <= value_q;
    end else if (start_sw) begin
      held_q <= '0;
    end
  end

  // The hardware candidate is always a resync of an existing row, and of the row alone
  drain_op_e                start_op;
  logic        [PORT_W-1:0] start_port;
  logic        [       7:0] start_value;
  drain_kind_e              start_kind;
  logic                     start_cover_row;
  logic                     start_cover_column;

  always_comb begin
    if (hw_first) begin
      start_op = DRAIN_RESYNC;
      start_port = PORT_W'(hw_row_i);
      start_value = '0;
      start_kind = KIND_DRAIN;
      start_cover_row = 1'b1;
      start_cover_column = 1'b0;
    end else begin
      start_op = sw_q.op;
      start_port = sw_q.port;
      start_value = sw_q.value;
      start_kind = sw_kind_q;
      start_cover_row = sw_cover_row_q;
      start_cover_column = sw_cover_column_q;
    end
  end

  // Step changes. A DRAIN_TIME of 0 acts as 1, so that S1 never falls in S0 and no
  // record of a new request depends on more than its revoke. Both times are taken at the
  // start, so a write in the boundary clock of the start applies to the next request.
  logic reach_s1;
  logic check_fail;
  logic enter_apply;
  logic enter_abort;
  logic enter_check;

  assign reach_s1 = tick && state_q == ST_WAIT && wait_last_q;
  assign check_fail = !pass_i && timeout_last_q;
  assign enter_apply = (reach_s1 && op_q == DRAIN_RESYNC) || (tick && state_q == ST_HOLD);
  assign enter_abort = (reach_s1 && op_q != DRAIN_RESYNC && timeout_zero_q) ||
      (tick && state_q == ST_CHECK && check_fail);
  assign enter_check = reach_s1 && op_q != DRAIN_RESYNC && !timeout_zero_q;

  always_comb begin
    state_d = state_q;
    if (recall_start) begin
      state_d = ST_WAIT;
    end else if (start) begin
      state_d = (start_kind == KIND_DRAIN) ? ST_WAIT : ST_FINISH;
    end else if (tick && free) begin
      state_d = ST_IDLE;
    end else if (enter_apply) begin
      state_d = ST_APPLY;
    end else if (enter_abort) begin
      state_d = ST_ABORT;
    end else if (enter_check) begin
      state_d = ST_CHECK;
    end else if (tick && state_q == ST_CHECK && pass_i) begin
      state_d = ST_HOLD;
    end else if (tick && (state_q == ST_APPLY || state_q == ST_ABORT)) begin
      state_d = ST_GRANT;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= ST_IDLE;
      op_q           <= DRAIN_NONE;
      port_q         <= '0;
      value_q        <= '0;
      row_q          <= '0;
      column_q       <= '0;
      cover_row_q    <= 1'b0;
      cover_column_q <= 1'b0;
      hardware_q     <= 1'b0;
      recall_q       <= 1'b0;
      subport_q      <= '0;
      last_q         <= TURN_QUEUED;
      wait_q         <= '0;
      timeout_q      <= '0;
      timeout_zero_q <= 1'b0;
    end else begin
      state_q <= state_d;
      // A recall keeps the DRAIN_TIME sampled at the boundary before it and runs as a
      // resync of one domain, so it has no empty check and no time-out.
      if (recall_start) begin
        op_q           <= DRAIN_RESYNC;
        row_q          <= recall_i.row;
        column_q       <= recall_i.output_index;
        subport_q      <= recall_i.subport;
        cover_row_q    <= 1'b0;
        cover_column_q <= 1'b0;
        hardware_q     <= 1'b0;
        recall_q       <= 1'b1;
        last_q         <= TURN_RECALL;
      end else if (start) begin
        op_q           <= start_op;
        port_q         <= start_port;
        value_q        <= start_value;
        row_q          <= INPUT_W'(start_port);
        column_q       <= OUTPUT_W'(start_port);
        cover_row_q    <= start_cover_row;
        cover_column_q <= start_cover_column;
        hardware_q     <= start_hw;
        recall_q       <= 1'b0;
        subport_q      <= '0;
        last_q         <= start_hw ? TURN_HARDWARE : TURN_QUEUED;
        wait_q         <= drain_time_i;
        timeout_q      <= drain_timeout_i;
        timeout_zero_q <= drain_timeout_i == '0;
      end else if (tick && free) begin
        wait_q <= drain_time_i;
      end else if (tick && state_q == ST_WAIT) begin
        wait_q <= wait_less_q;
      end else if (tick && state_q == ST_CHECK) begin
        timeout_q <= timeout_less_q;
      end
    end
  end

  // Revokes: row in S0, output in S0 + 1, or the output alone in S0
  drain_scope_t revoke_q;
  logic         revoke_second_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      revoke_q        <= '0;
      revoke_second_q <= 1'b0;
    end else if (tick) begin
      revoke_q.valid <= (start && start_kind == KIND_DRAIN) || revoke_second_q;
      revoke_q.scope <= (start && start_cover_row) ? SCOPE_INPUT : SCOPE_OUTPUT;
      revoke_q.row <= start ? INPUT_W'(start_port) : row_q;
      revoke_q.output_index <= start ? OUTPUT_W'(start_port) : column_q;
      revoke_second_q <= start && start_kind == KIND_DRAIN && start_cover_row && start_cover_column;
    end else if (phase_i[0]) begin
      revoke_q <= '0;
      if (recall_start) begin
        revoke_second_q <= 1'b0;
      end
    end
  end

  drain_scope_t recall_scope;

  always_comb begin
    recall_scope              = '0;
    recall_scope.valid        = 1'b1;
    recall_scope.scope        = SCOPE_DOMAIN;
    recall_scope.row          = recall_i.row;
    recall_scope.output_index = recall_i.output_index;
    recall_scope.subport      = recall_i.subport;
  end

  // Phase 0 records wait in their registers through the waiting clocks
  assign revoke_o = !phase_i[0] ? '0 : recall_start ? recall_scope : revoke_q;

  // Apply, reload, grants and abort at phase 0
  // Slot A (or the abort slot) grants the row, or the output alone. A request that covers
  // both grants the output in the next slot, since one record names one scope.
  drain_req_t                     apply_q;
  drain_scope_t                   grant_q;
  logic         [NUM_OUTPUTS-1:0] reload_q;
  logic         [NUM_OUTPUTS-1:0] clear_q;
  logic                           abort_q;
  logic                           apply_setting;
  logic                           apply_direct;
  logic                           direct_clear;
  logic                           drained_clear;

  assign apply_setting = tick && state_q == ST_HOLD;
  assign apply_direct = start_sw && sw_kind_q == KIND_DIRECT;

  // A mode or enable change of an own output clears the arbiter contexts of that output
  assign direct_clear = apply_direct && (sw_q.op == DRAIN_MODE || sw_q.op == DRAIN_ENABLE) &&
      GROUP_W'(sw_q.port >> OUTPUT_W) == group_id_i;
  assign drained_clear = apply_setting && (op_q == DRAIN_MODE || op_q == DRAIN_ENABLE) &&
      cover_column_q;

  // Row grant hold
  // Reinit release records of the row that go out after its grant would give the interface
  // credits for addresses that the grant already counted free, above a smaller new area.
  // So the row's set waits until no record of the row is pending. The reinit of slot A
  // shows in records_pending_i only from phase 4 of slot A + 1, so when it covers a fenced
  // crosspoint of the row, the first look is at the end of slot A + 1. A disable that
  // applies leaves nothing live and never waits.
  logic row_fenced;
  logic grant_due;
  logic row_hold;
  logic row_release;
  logic row_grant;
  logic row_floor_q;

  assign row_fenced = |fence_column(fence_i, row_q);
  assign grant_due = enter_apply || enter_abort;
  assign row_hold = grant_due && cover_row_q && !(enter_apply && op_q == DRAIN_ENABLE) &&
      (records_pending_i[row_q] || (enter_apply && row_fenced));
  assign row_release = tick && row_hold_q && !row_floor_q && !records_pending_i[row_q];
  assign row_grant = (grant_due && cover_row_q && !row_hold) || row_release;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_hold_q  <= 1'b0;
      row_floor_q <= 1'b0;
    end else if (tick) begin
      if (start) begin
        row_hold_q  <= 1'b0;
        row_floor_q <= 1'b0;
      end else if (row_hold) begin
        row_hold_q  <= 1'b1;
        row_floor_q <= enter_apply && row_fenced;
      end else begin
        row_floor_q <= 1'b0;
        if (row_release) begin
          row_hold_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apply_q        <= '0;
      grant_q        <= '0;
      reload_q       <= '0;
      clear_q        <= '0;
      abort_q        <= 1'b0;
      second_grant_q <= 1'b0;
      aborting_q     <= 1'b0;
    end else if (tick) begin
      apply_q.valid <= apply_direct || apply_setting;
      apply_q.op <= apply_setting ? op_q : sw_q.op;
      apply_q.port <= apply_setting ? port_q : sw_q.port;
      apply_q.value <= apply_setting ? value_q : sw_q.value;
      grant_q.valid <= (grant_due && !row_hold) || row_release || second_grant_q;
      grant_q.scope <= recall_q ? SCOPE_DOMAIN : row_grant ? SCOPE_INPUT : SCOPE_OUTPUT;
      grant_q.row <= row_q;
      grant_q.output_index <= column_q;
      grant_q.subport <= subport_q;
      second_grant_q <= row_grant && cover_column_q;
      reload_q <= '0;
      if (apply_setting && op_q == DRAIN_MODE) begin
        reload_q[column_q] <= 1'b1;
      end
      clear_q <= '0;
      if (direct_clear) begin
        clear_q[OUTPUT_W'(sw_q.port)] <= 1'b1;
      end
      if (drained_clear) begin
        clear_q[column_q] <= 1'b1;
      end
      abort_q <= enter_abort;
      if (start) begin
        aborting_q <= 1'b0;
      end else if (enter_abort) begin
        aborting_q <= 1'b1;
      end
    end else if (phase_i[0]) begin
      apply_q  <= '0;
      grant_q  <= '0;
      reload_q <= '0;
      clear_q  <= '0;
      abort_q  <= 1'b0;
    end
  end

  // A direct setting of a request that a recall hands back is not applied
  assign apply_o  = (phase_i[0] && !recall_start) ? apply_q : '0;
  assign grant_o  = phase_i[0] ? grant_q : '0;
  assign reload_o = phase_i[0] ? reload_q : '0;
  assign clear_o  = (phase_i[0] && !recall_start) ? clear_q : '0;
  assign abort_o  = phase_i[0] && abort_q;

  // Flush of a disabled output from S1 until the end of the slot before A or the abort
  logic [NUM_OUTPUTS-1:0] flush_q;
  logic                   flushing;

  assign flushing = op_q == DRAIN_ENABLE && cover_column_q &&
      (enter_check || (state_q == ST_CHECK && !check_fail));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q <= '0;
    end else if (tick) begin
      flush_q <= '0;
      if (flushing) begin
        flush_q[column_q] <= 1'b1;
      end
    end
  end

  assign flush_o = flush_q;

  // Reinit at phase 7 of slot A
  // A resize and a disable clear every covered crosspoint, a mode change and a resync
  // only the fenced ones, as the fence stands at phase 6. Phase 7 always follows phase 6.
  logic [NUM_OUTPUTS-1:0][NUM_INPUTS-1:0] reinit_q;
  logic                                   reinit_all;
  logic                                   reinit_now;

  assign reinit_all = op_q == DRAIN_RESIZE || op_q == DRAIN_ENABLE;
  assign reinit_now = phase_i[SLOT_CYCLES-2] && state_q == ST_APPLY;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reinit_q <= '0;
    end else if (reinit_now) begin
      for (int unsigned o = 0; o < NUM_OUTPUTS; o++) begin
        for (int unsigned i = 0; i < NUM_INPUTS; i++) begin
          reinit_q[o][i] <= ((cover_row_q && row_q == INPUT_W'(i)) ||
                             (cover_column_q && column_q == OUTPUT_W'(o))) &&
              (reinit_all || fence_i[o][i]);
        end
      end
    end else begin
      reinit_q <= '0;
    end
  end

  assign reinit_o = reinit_q;

  // Status
  logic aborted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aborted_q <= 1'b0;
    end else if (tick && finishing && !recall_q) begin
      aborted_q <= aborting_q;
    end
  end

  // A recall is no request: it keeps busy set but finishes without done
  assign done_o = tick && finishing && !recall_q;
  assign busy_o = state_q != ST_IDLE || recall_start;
  assign aborted_o = aborted_q;

  // Sets for the empty check, and the guard against raising a hardware resync twice
  assign row_cover_o = cover_row_q;
  assign row_o = row_q;
  assign column_cover_o = cover_column_q;
  assign column_uc_only_o = op_q == DRAIN_MODE;
  assign column_o = column_q;

  // The guard is registered a clock late to keep it off the start path. Header CRC
  // errors come in phase 7 only, so the clock after a boundary never sees one.
  logic [NUM_INPUTS-1:0] suppress_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      suppress_q <= '0;
    end else begin
      suppress_q <= '0;
      if (state_q != ST_IDLE && hardware_q) begin
        suppress_q[row_q] <= 1'b1;
      end
    end
  end

  assign suppress_o = suppress_q;

  // Assertions
  `RDG_ASSERT(a_revoke_in_phase0, revoke_o.valid |-> phase_i[0], clk_i, rst_ni)
  `RDG_ASSERT(a_grant_in_phase0, grant_o.valid |-> phase_i[0], clk_i, rst_ni)
  `RDG_ASSERT(a_apply_in_phase0, apply_o.valid |-> phase_i[0], clk_i, rst_ni)
  `RDG_ASSERT(a_reload_in_phase0, |reload_o |-> phase_i[0], clk_i, rst_ni)
  `RDG_ASSERT(a_clear_in_phase0, |clear_o |-> phase_i[0], clk_i, rst_ni)
  `RDG_ASSERT(a_abort_in_phase0, abort_o |-> phase_i[0], clk_i, rst_ni)
  `RDG_ASSERT(a_records_aligned,
              (revoke_o.valid || grant_o.valid || apply_o.valid || |reload_o || |clear_o ||
               abort_o) |-> aligned_i, clk_i, rst_ni)
  `RDG_ASSERT(a_reinit_in_phase7, |reinit_o |-> phase_i[SLOT_CYCLES-1], clk_i, rst_ni)
  `RDG_ASSERT(a_reinit_in_apply, |reinit_o |-> state_q == ST_APPLY, clk_i, rst_ni)
  `RDG_ASSERT(a_one_flush, $onehot0(flush_o), clk_i, rst_ni)
  `RDG_ASSERT(a_flush_at_boundary, !$past(tick) |-> $stable(flush_o), clk_i, rst_ni)
  `RDG_ASSERT(a_one_grant_per_slot, !(second_grant_q && tick && (grant_due || row_release)),
              clk_i, rst_ni)
  `RDG_ASSERT(a_hold_after_grant_due, row_hold_q |-> state_q inside {ST_APPLY, ST_ABORT, ST_GRANT},
              clk_i, rst_ni)
  `RDG_ASSERT(a_start_when_free, start |-> free, clk_i, rst_ni)
  `RDG_ASSERT(a_done_when_busy, done_o |-> busy_o, clk_i, rst_ni)
  `RDG_ASSERT(a_one_held, recall_start && offer_sw_q |-> !held_q.valid, clk_i, rst_ni)
  `RDG_ASSERT(a_timeout_nonzero, state_q == ST_CHECK |-> timeout_q != '0, clk_i, rst_ni)
  `RDG_ASSERT_KNOWN(a_state_known, state_q, clk_i, rst_ni)
  `RDG_ASSERT_KNOWN(a_outputs_known, {revoke_o.valid, grant_o.valid, apply_o.valid, reload_o,
                                      flush_o, reinit_o, done_o, abort_o}, clk_i, rst_ni)
  `RDG_ASSERT_INIT(a_ports_by_group, NUM_PORTS == NUM_GROUPS * (1 << OUTPUT_W))

endmodule
